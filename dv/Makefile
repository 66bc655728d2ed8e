# Bourget-DSP top-level verification

SHELL := /bin/bash

BUILD_DIR ?= ../build/dv
BUILD_ABS := $(abspath $(BUILD_DIR))

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)

RTL_DIR ?= ../rtl
RTL_LIST := $(RTL_DIR)/top/bgt_top.f
SVA_LIST := $(RTL_DIR)/top/bgt_top_sva.f
TB_LIST := tb/bgt_tb.f
LINT_WAIVERS := $(wildcard $(RTL_DIR)/bgt_lint.vlt model/bgt_model_lint.vlt)

OBJ_DIR := $(BUILD_ABS)/obj
BINARY := $(OBJ_DIR)/Vbgt_tb_top
CHANNEL_DIR := $(BUILD_ABS)/channels
LONG_CHANNEL_DIR := $(BUILD_ABS)/channels_long
CHANNEL_JOBS ?= 4

# Cycles of DATA in the LMS model runs, longer under make long
LMS_DATA_CYCLES ?= 65536
LONG_LMS_DATA_CYCLES := 131072

# Cycles of TRAINING before the partner of a leader starts to send
LEADER_PARTNER_START := 2048
SOURCES := $(wildcard $(RTL_DIR)/*/*.sv $(RTL_DIR)/*/*.f model/*.sv model/*.svh tb/*.sv tb/*.svh tb/*.f tests/*.sv tests/*.svh \
  cover/* coverage/*.vlt)

# Line coverage and cover points in the one testbench build, off with COVERAGE=0 (mutant copies)
COVERAGE ?= 1
COVERAGE_STAMP := $(BUILD_ABS)/coverage_$(COVERAGE).stamp
ifeq ($(COVERAGE),1)
COVERAGE_BUILD := --coverage-line --coverage-user coverage/bgt_coverage.vlt -F cover/bgt_cover.f
COVERAGE_RUN = --coverage-dir $(1)
endif

# Build parallelism, extra Verilator options and make variables of the C++ build
BUILD_JOBS ?= 0
EXTRA_VERILATOR_FLAGS ?=
MODEL_MAKEFLAGS ?=

# Compile speed
# Verilator otherwise inlines the test tasks into one initial-block coroutine of
# about 114,000 lines, and the object that holds it took over 30 minutes to
# compile with 2 jobs. Without eager inlining the coroutine has about 34,000
# lines, and one object per generated file lets it compile beside the others.
SPEED_FLAGS := -fno-inline-funcs-eager --output-groups 0 -MAKEFLAGS OPT_FAST=-O1

VERILATOR_FLAGS := --binary --build -j $(BUILD_JOBS) --timing --assert \
  --x-initial unique --x-assign unique --timescale 1ns/1ps \
  --top-module bgt_tb_top -Wno-fatal -Mdir $(OBJ_DIR) $(SPEED_FLAGS) \
  $(EXTRA_VERILATOR_FLAGS) $(addprefix -MAKEFLAGS ,$(MODEL_MAKEFLAGS))

CHANNELS := 0m 50m 100m edge ser
DESIGNS := 0m 50m 100m 0m_leader 50m_leader 100m_leader 0m_fs edge ser
CHANNEL_FILES := $(foreach tag,$(CHANNELS),$(CHANNEL_DIR)/channel_$(tag).txt)
DESIGN_FILES := $(foreach tag,$(DESIGNS),$(CHANNEL_DIR)/coef_$(tag).txt)

# Model SER at 100 m at each programmed leader phase, and at the model's own best phase
PHASE_CODES := 0 16 32 48 64 80 96 112
SER_SYMBOLS := 1000000
DESIGN_FILES += $(foreach code,$(PHASE_CODES),$(CHANNEL_DIR)/coef_100m_phase$(code).txt) \
  $(CHANNEL_DIR)/coef_100m_best.txt
REGS_TABLE := $(CHANNEL_DIR)/bgt_regs_table.txt

# Symbol-spaced line channels of the reported start-ups: length, ADC LSB per
# level, arrival phase of each pair at interpolator code 0, echo and seed.
# Phases and levels that the reports do not give were drawn from the seed,
# skipping phases whose two largest pulse samples are as close as those of the
# reported closed-eye pairs (the smaller at least 0.55 of the larger at 0 m,
# 0.85 at 50 m).
LINE_CHANNELS := line_sign_50m line_sign_50m_minus line_leader_50m line_leader_50m_afe2 \
  line_restart_0m line_restart_0m_leader line_follower_50m line_windup_0m line_sparse_rail_0m
LINE_ARGS_line_sign_50m := --length 50 --level-lsb 79.1 --pair-phases=0.12,0.81,0.35,0.25 --seed 521
LINE_ARGS_line_sign_50m_minus := --length 50 --level-lsb 81.5 --pair-phases=0.01,0.66,0.99,0.73 --seed 522
LINE_ARGS_line_leader_50m := --length 50 --level-lsb 85.3 --pair-phases=0.78,0.25,-0.08,0.05 --seed 523
LINE_ARGS_line_leader_50m_afe2 := --length 50 --level-lsb 71.5 --pair-phases=0.00,0.79,-0.06,-0.13 --seed 524
LINE_ARGS_line_restart_0m := --length 0 --level-lsb 79.2 --pair-phases=0.12,0.03,0.25,0.19 --seed 525
LINE_ARGS_line_restart_0m_leader := --length 0 --level-lsb 72.1 --pair-phases=0.34,0.51,0.42,0.05 --seed 526
LINE_ARGS_line_follower_50m := --length 50 --level-lsb 87.5 --pair-phases=0.74,0.51,0.47,0.71 --seed 527
LINE_ARGS_line_windup_0m := --length 0 --level-lsb 194 --pair-phases=0.42,1.00,0.69,0.26 --seed 528
LINE_ARGS_line_sparse_rail_0m := --length 0 --level-lsb 209.8 --pair-phases=0.12,0.37,0.96,0.26 \
  --echo-rms 0.74,0.97,0.94,1.35 --seed 529
LINE_FILES := $(foreach tag,$(LINE_CHANNELS),$(CHANNEL_DIR)/channel_$(tag).txt)
LINE_DESIGNS := $(foreach tag,$(LINE_CHANNELS),$(CHANNEL_DIR)/coef_$(tag).txt)
DESIGN_FILES += $(LINE_DESIGNS)

# Line channels of the weak-echo cancellation tests: echo size and seed. The
# level is drawn from 70 to 90 LSB per level and lowered where echo plus NEXT
# could pass 500 LSB. The coefficients are the exact responses rounded to the
# used values, with the shifts chosen down to -4. cancel_floor holds echo plus
# NEXT at 0.225 level rms on the line, 0.30 at the FFE output, the weakest
# level at which every draw of the sweep stayed 45 dB below.
CANCEL_CHANNELS := cancel_weak_1 cancel_weak_2 cancel_strong_1 cancel_strong_2 cancel_floor cancel_adapt
CANCEL_ARGS_cancel_weak_1 := --echo-range 0.2,0.3 --seed 531
CANCEL_ARGS_cancel_weak_2 := --echo-range 0.2,0.3 --seed 532
CANCEL_ARGS_cancel_strong_1 := --seed 533
CANCEL_ARGS_cancel_strong_2 := --seed 534
CANCEL_ARGS_cancel_floor := --echo-next-rms 0.225 --seed 535
CANCEL_ARGS_cancel_adapt := --echo-rms 0.4875,0.4875,0.4875,0.4875 --seed 536
CANCEL_FILES := $(foreach tag,$(CANCEL_CHANNELS),$(CHANNEL_DIR)/channel_$(tag).txt)
CANCEL_DESIGNS := $(foreach tag,$(CANCEL_CHANNELS),$(CHANNEL_DIR)/coef_$(tag).txt)
DESIGN_FILES += $(CANCEL_DESIGNS)

TEST_TIMES := tests/bgt_test_times.txt
LONG_LIST := tests/bgt_test_list_long.txt
RUN_TESTS = $(PYTHON) scripts/bgt_run_tests.py --binary $(BINARY) --list tests/bgt_test_list.txt \
  --known tests/known_failures.txt --jobs $(JOBS)

.PHONY: all build channels test long study clean
.SECONDARY: $(CHANNEL_FILES) $(LINE_FILES) $(CANCEL_FILES)

all: test

build: $(BINARY)

# Rebuild when COVERAGE changes
$(COVERAGE_STAMP):
	@mkdir -p $(BUILD_ABS)
	@rm -f $(BUILD_ABS)/coverage_*.stamp
	@touch $@

$(BINARY): $(SOURCES) $(COVERAGE_STAMP)
	@mkdir -p $(OBJ_DIR)
	@echo "build: Verilator build of bgt_tb_top in $(OBJ_DIR)$(if $(COVERAGE_BUILD), with coverage)"
	@$(VERILATOR) $(VERILATOR_FLAGS) $(LINT_WAIVERS) -F $(RTL_LIST) -F $(SVA_LIST) -F $(TB_LIST) $(COVERAGE_BUILD) \
	  > $(BUILD_ABS)/build.log 2>&1 || { tail -n 60 $(BUILD_ABS)/build.log; echo "build: failed"; exit 1; }
	@echo "build: done, $$(grep -c '^%Warning' $(BUILD_ABS)/build.log) warnings (log $(BUILD_ABS)/build.log)"

channels:
	@mkdir -p $(CHANNEL_DIR)
	@$(MAKE) --no-print-directory -s -j $(CHANNEL_JOBS) $(DESIGN_FILES) $(REGS_TABLE)

$(REGS_TABLE): ../include/bgt_regs.h tests/bgt_regs_table.py
	@$(PYTHON) tests/bgt_regs_table.py --header ../include/bgt_regs.h --out $@

$(CHANNEL_DIR)/channel_%m.txt: scripts/bgt_channel.py
	@$(PYTHON) scripts/bgt_channel.py --length $* --seed 1 --out $@

$(CHANNEL_DIR)/channel_edge.txt: scripts/bgt_channel.py
	@$(PYTHON) scripts/bgt_channel.py --length 0 --echo-edge 124 --seed 2 --out $@

# Noise for a PAM5 symbol error rate of about 4e-4 at 100 m
$(CHANNEL_DIR)/channel_ser.txt: scripts/bgt_channel.py
	@$(PYTHON) scripts/bgt_channel.py --length 100 --noise-level 0.015 --seed 1 --out $@

MODEL_SCRIPTS := scripts/bgt_double_model.py scripts/bgt_lms_model.py

# Static rules, so that no pattern rule of the cable channels takes these names
$(LINE_FILES): $(CHANNEL_DIR)/channel_%.txt: scripts/bgt_channel.py
	@$(PYTHON) scripts/bgt_channel.py --kind line $(LINE_ARGS_$*) --out $@

# Designed at AFE phase 0, where the interpolator starts
$(LINE_DESIGNS): $(CHANNEL_DIR)/coef_%.txt: $(CHANNEL_DIR)/channel_%.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --phase 0 --out $@

$(CANCEL_FILES): $(CHANNEL_DIR)/channel_%.txt: scripts/bgt_channel.py
	@$(PYTHON) scripts/bgt_channel.py --kind line --length 0 --level-range 70,90 $(CANCEL_ARGS_$*) --out $@

$(CANCEL_DESIGNS): $(CHANNEL_DIR)/coef_%.txt: $(CHANNEL_DIR)/channel_%.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --cancel-only --lowest-shift -4 --out $@

$(CHANNEL_DIR)/coef_0m_fs.txt: $(CHANNEL_DIR)/channel_0m.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --full-scale --out $@

$(CHANNEL_DIR)/coef_ser.txt: $(CHANNEL_DIR)/channel_ser.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --ser-symbols 1000000 --out $@

$(CHANNEL_DIR)/coef_100m_phase%.txt: $(CHANNEL_DIR)/channel_100m.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --phase $* --ser-symbols $(SER_SYMBOLS) --out $@

$(CHANNEL_DIR)/coef_100m_best.txt: $(CHANNEL_DIR)/channel_100m.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --ser-symbols $(SER_SYMBOLS) --out $@

$(CHANNEL_DIR)/coef_%m.txt: $(CHANNEL_DIR)/channel_%m.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --lms follower --data-cycles $(LMS_DATA_CYCLES) --out $@

# Leader start-up of the LMS model, partner silent for its first cycles as in startup_snr
$(CHANNEL_DIR)/coef_%m_leader.txt: $(CHANNEL_DIR)/channel_%m.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --lms leader --partner-start $(LEADER_PARTNER_START) \
	  --data-cycles $(LMS_DATA_CYCLES) --out $@

$(CHANNEL_DIR)/coef_%.txt: $(CHANNEL_DIR)/channel_%.txt $(MODEL_SCRIPTS)
	@$(PYTHON) scripts/bgt_double_model.py --channel $< --out $@

# Make the channel and model files while the testbench builds, then run the longest tests first
test:
	@mkdir -p $(BUILD_ABS)
	@echo "test: channel and model files in the background, log $(BUILD_ABS)/channels.log"
	@$(MAKE) --no-print-directory channels > $(BUILD_ABS)/channels.log 2>&1 & channels_pid=$$!; \
	build_status=0; $(MAKE) --no-print-directory build || build_status=$$?; \
	channels_status=0; wait $$channels_pid || channels_status=$$?; \
	cat $(BUILD_ABS)/channels.log; \
	if [ $$channels_status -ne 0 ]; then echo "test: channel and model files failed"; fi; \
	test $$build_status -eq 0 && test $$channels_status -eq 0
	@$(RUN_TESTS) --log-dir $(BUILD_ABS)/logs --timeout 900 --times $(TEST_TIMES) \
	  $(call COVERAGE_RUN,$(BUILD_ABS)/coverage) +CHANNEL_DIR=$(CHANNEL_DIR)

long: build
	@$(MAKE) --no-print-directory channels CHANNEL_DIR=$(LONG_CHANNEL_DIR) LMS_DATA_CYCLES=$(LONG_LMS_DATA_CYCLES)
	@$(RUN_TESTS) --list $(LONG_LIST) --log-dir $(BUILD_ABS)/logs_long --timeout 7200 \
	  $(call COVERAGE_RUN,$(BUILD_ABS)/coverage_long) \
	  +CHANNEL_DIR=$(LONG_CHANNEL_DIR) +LONG \
	  +WATCHDOG=20000000

# Start-up study in the double-precision cycle model, outside CI
STUDY_DIR := $(BUILD_ABS)/study
STUDY_LENGTHS := 0 50 100
STUDY_SEEDS := 1 2 3
STUDY_JOBS ?= 3
STUDY_ARGS ?=

define study_channel
$(STUDY_DIR)/channel_$(1)m_s$(2).txt: scripts/bgt_channel.py
	@mkdir -p $(STUDY_DIR)
	@$(PYTHON) scripts/bgt_channel.py --length $(1) --seed $(2) --out $$@
$(STUDY_DIR)/coef_$(1)m_s$(2).txt: $(STUDY_DIR)/channel_$(1)m_s$(2).txt scripts/bgt_double_model.py
	@$(PYTHON) scripts/bgt_double_model.py --channel $$< --out $$@ > $$@.log
endef
$(foreach length,$(STUDY_LENGTHS),$(foreach seed,$(STUDY_SEEDS),$(eval $(call study_channel,$(length),$(seed)))))
STUDY_FILES := $(foreach length,$(STUDY_LENGTHS),$(foreach seed,$(STUDY_SEEDS),$(STUDY_DIR)/coef_$(length)m_s$(seed).txt))

study:
	@$(MAKE) --no-print-directory -s -j $(STUDY_JOBS) $(STUDY_FILES)
	@OMP_NUM_THREADS=1 $(PYTHON) scripts/bgt_lms_model.py --channel-dir $(STUDY_DIR) --jobs $(STUDY_JOBS) \
	  --out $(STUDY_DIR)/records.txt $(STUDY_ARGS)

clean:
	rm -rf $(BUILD_ABS)
