# Bourget-DSP build

SHELL := /bin/bash

BUILD_DIR ?= build
BUILD_ABS := $(abspath $(BUILD_DIR))

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
OPENROAD ?= openroad

LINT_WAIVERS := rtl/bgt_lint.vlt
COMMON_LIST := rtl/common/bgt_common.f
TOP_LIST := rtl/top/bgt_top.f
TOP := bgt_top

# Lint builds: file lists and top module of each
LINT_BUILDS := top common txhist echo next ffe dfe deskew phase seq regs timing agc

lint_lists_top := $(TOP_LIST)
lint_lists_common := $(COMMON_LIST)
lint_lists_txhist := $(COMMON_LIST) rtl/txhist/bgt_txhist.f
lint_lists_echo := $(COMMON_LIST) rtl/echo/bgt_cancel.f rtl/echo/bgt_echo.f
lint_lists_next := $(COMMON_LIST) rtl/echo/bgt_cancel.f rtl/next/bgt_next.f
lint_lists_ffe := $(COMMON_LIST) rtl/ffe/bgt_ffe.f
lint_lists_dfe := $(COMMON_LIST) rtl/dfe/bgt_dfe.f
lint_lists_deskew := $(COMMON_LIST) rtl/dfe/bgt_dfe.f
lint_lists_phase := $(COMMON_LIST) rtl/seq/bgt_seq.f
lint_lists_seq := $(COMMON_LIST) rtl/seq/bgt_seq.f
lint_lists_regs := $(COMMON_LIST) rtl/regs/bgt_regs.f
lint_lists_timing := $(COMMON_LIST) rtl/timing/bgt_timing.f
lint_lists_agc := $(COMMON_LIST) rtl/agc/bgt_agc.f

lint_top_top := $(TOP)
lint_top_common := bgt_reset_sync
lint_top_txhist := bgt_tx_history
lint_top_echo := bgt_echo_canceller
lint_top_next := bgt_next_canceller
lint_top_ffe := bgt_ffe
lint_top_dfe := bgt_dfe_slicer
lint_top_deskew := bgt_deskew
lint_top_phase := bgt_phase_input
lint_top_seq := bgt_seq
lint_top_regs := bgt_apb_regs
lint_top_timing := bgt_timing
lint_top_agc := bgt_agc

# Synthesis
SYN_WORK := $(BUILD_ABS)/syn
SYN_CONFIG := $(abspath syn/config.mk)
SYN_BLOCKS := bgt_top bgt_pair bgt_echo_canceller bgt_next_canceller bgt_ffe bgt_dfe_slicer
SYN_JOBS ?= 6
syn_netlist = $(SYN_WORK)/$(1)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
SYN_NETLISTS = $(foreach block,$(SYN_BLOCKS),$(call syn_netlist,$(block)))
SYN_SLOW_LIB = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_LEFS = $(addprefix $(FLOW_HOME)/platforms/ihp-sg13g2/lef/,sg13g2_tech.lef sg13g2_stdcell.lef)

.PHONY: all lint elab test coverage formal mutants mutants_unit mutants_top synth pnr gate_netlists gate_sim gate_reset clean

all: lint elab test

# Run one check, log it and count the result
run_check = if $(2) > $(3) 2>&1; then \
  echo "PASS  $(1)"; passed=$$((passed + 1)); \
else \
  echo "FAIL  $(1) (log $(3))"; sed -n '1,40s/^/      /p' $(3); failed=$$((failed + 1)); \
fi;

verilator_lint = $(VERILATOR) --lint-only -Wall --top-module $(lint_top_$(1)) \
  $(LINT_WAIVERS) $(addprefix -F ,$(lint_lists_$(1)))
slang_lint = $(SLANG) -q -Werror --top $(lint_top_$(1)) $(addprefix -F ,$(lint_lists_$(1)))

lint:
	@mkdir -p $(BUILD_ABS)/lint
	@echo "lint: Verilator -Wall and slang on $(words $(LINT_BUILDS)) builds"
	@passed=0; failed=0; \
	$(foreach build,$(LINT_BUILDS), \
	  $(call run_check,verilator $(build) ($(lint_top_$(build))),$(call verilator_lint,$(build)),$(BUILD_ABS)/lint/$(build).verilator.log) \
	  $(call run_check,slang $(build) ($(lint_top_$(build))),$(call slang_lint,$(build)),$(BUILD_ABS)/lint/$(build).slang.log)) \
	echo "lint: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

elab:
	@mkdir -p $(BUILD_ABS)/elab
	@echo "elab: Yosys read_slang on $(TOP_LIST), top $(TOP)"
	@rm -f $(BUILD_ABS)/elab/summary.txt
	@status=0; \
	BGT_ELAB_LIST=$(abspath $(TOP_LIST)) BGT_ELAB_TOP=$(TOP) \
	BGT_ELAB_SUMMARY=$(BUILD_ABS)/elab/summary.txt \
	  $(YOSYS) -q -l $(BUILD_ABS)/elab/yosys.log -c syn/bgt_elab.tcl || status=$$?; \
	if [ $$status -ne 0 ]; then \
	  echo "FAIL  yosys exited with status $$status (log $(BUILD_ABS)/elab/yosys.log)"; \
	fi; \
	if ! grep -qE '^elab: [0-9]+ passed, 0 failed$$' $(BUILD_ABS)/elab/summary.txt 2>/dev/null; then \
	  echo "elab: no passing summary"; status=1; \
	fi; \
	test $$status -eq 0

# Test suites: folder and build folder of each
TEST_SUITES := model unit_dfe unit_timing top
test_dir_model := dv/model
test_dir_unit_dfe := dv/unit/dfe
test_dir_unit_timing := dv/unit/timing
test_dir_top := dv

# Run every suite, even after a failure, and add up their closing counts
test:
	@mkdir -p $(BUILD_ABS)/test
	@rm -rf $(COVERAGE_TOP_DIR) $(COVERAGE_UNIT_DATA)
	@passed=0; failed=0; \
	for suite in $(TEST_SUITES); do \
	  case $$suite in \
	    model) dir=$(test_dir_model) ;; \
	    unit_dfe) dir=$(test_dir_unit_dfe) ;; \
	    unit_timing) dir=$(test_dir_unit_timing) ;; \
	    top) dir=$(test_dir_top) ;; \
	  esac; \
	  log=$(BUILD_ABS)/test/$$suite.log; \
	  echo "test: suite $$suite in $$dir"; \
	  $(MAKE) --no-print-directory -C $$dir test BUILD_DIR=$(BUILD_ABS)/$$suite 2>&1 | tee $$log; \
	  status=$${PIPESTATUS[0]}; \
	  counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
	  if [ -z "$$counts" ]; then \
	    echo "test: suite $$suite printed no closing count, counted as one failure"; \
	    failed=$$((failed + 1)); continue; \
	  fi; \
	  suite_passed=$$(echo "$$counts" | awk '{print $$1}'); \
	  suite_failed=$$(echo "$$counts" | awk '{print $$3}'); \
	  if [ $$status -ne 0 ] && [ $$suite_failed -eq 0 ]; then suite_failed=1; fi; \
	  passed=$$((passed + suite_passed)); failed=$$((failed + suite_failed)); \
	done; \
	echo "test: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Coverage of the last make test, merged and checked against the target
COVERAGE_TOP_DIR := $(BUILD_ABS)/top/coverage
COVERAGE_UNIT_DATA := $(BUILD_ABS)/unit_dfe/coverage.dat $(BUILD_ABS)/unit_timing/coverage.dat
COVERAGE_TARGET := 90

coverage:
	@if [ ! -f $(COVERAGE_TOP_DIR)/tests.txt ]; then \
	  echo "coverage: no data of an earlier make test, running it first"; \
	  $(MAKE) --no-print-directory test || echo "coverage: make test failed, reporting the data it left"; \
	fi
	@python3 dv/scripts/bgt_coverage.py --tests-dir $(COVERAGE_TOP_DIR) \
	  $(addprefix --unit-data ,$(COVERAGE_UNIT_DATA)) --exclusions dv/coverage/exclusions.txt \
	  --cover-dir dv/cover --out $(BUILD_ABS)/coverage --target $(COVERAGE_TARGET)

# SymbiYosys proofs of dv/formal, two at a time
FORMAL_JOBS ?= 2

formal:
	@python3 dv/scripts/bgt_formal.py --build $(BUILD_ABS)/formal --jobs $(FORMAL_JOBS)

# Mutants: every row, the rows of the unit testbenches or the top-level rows
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS ?=
MUTANT_RUN := COVERAGE=0 python3 dv/scripts/bgt_mutants.py run --table $(MUTANT_TABLE) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# Rows of one testbench share one build, each selected at run time
# The mutant copies are built without coverage, which only slows them.
# The top-level copy is compiled at -O0, because its killing tests run for seconds and the build
# dominates.
MUTANT_SHARED := --shared --verilator-flags '' --channel-build $(BUILD_ABS)/top \
  --model-makeflags 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'

mutants:
	@$(MUTANT_RUN) $(MUTANT_SHARED) --build-dir $(BUILD_ABS)/mutants

mutants_unit:
	@$(MUTANT_RUN) $(MUTANT_SHARED) --unit-only --build-dir $(BUILD_ABS)/mutants_unit

mutants_top:
	@$(MUTANT_RUN) $(MUTANT_SHARED) --top-only --build-dir $(BUILD_ABS)/mutants_top

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: no flow Makefile in $(FLOW_HOME)"; exit 1; }
	@command -v $(OPENROAD) > /dev/null || { echo "synth: $(OPENROAD) not on PATH"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "synth: mapping $(SYN_BLOCKS) in $(SYN_WORK), $(SYN_JOBS) at a time"
	@$(MAKE) --no-print-directory -j$(SYN_JOBS) $(addprefix $(SYN_WORK)/,$(addsuffix .done,$(SYN_BLOCKS)))
	@echo "synth: slow-corner timing of the joined netlists"
	cd $(SYN_WORK) && BGT_NETLISTS="$(SYN_NETLISTS)" BGT_SDC=$(abspath syn/constraint.sdc) \
	  BGT_LIBERTY=$(SYN_SLOW_LIB) BGT_TOP=$(TOP) BGT_TIMING_REPORT=$(SYN_WORK)/timing_slow.rpt \
	  BGT_LEFS="$(SYN_LEFS)" BGT_MAX_FANOUT=16 \
	  $(OPENROAD) -no_init -exit $(abspath syn/bgt_timing.tcl)

# Map one synthesis block with the OpenROAD flow
# The flow stops at the Yosys netlist, because its database step wants a
# LEF view of every black box.
$(SYN_WORK)/%.done: $(shell find rtl syn -type f)
	@mkdir -p $(SYN_WORK)/$*
	@echo "synth: $* started, log $(SYN_WORK)/$*.log"
	@cd $(SYN_WORK)/$* && env -u MAKEFLAGS -u MAKELEVEL TMPDIR=/tmp BGT_BLOCK=$* \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) results/ihp-sg13g2/$*/base/1_2_yosys.v \
	  > $(SYN_WORK)/$*.log 2>&1 \
	  || { echo "synth: $* failed"; tail -20 $(SYN_WORK)/$*.log; exit 1; }
	@test -s $(call syn_netlist,$*) || { echo "synth: $* wrote no netlist"; exit 1; }
	@echo "synth: $* done"
	@touch $@

# Gate-level checks of the make synth netlists in Icarus
GATE_WORK := $(BUILD_ABS)/gate
GATE_TEST ?= smoke
GATE_SEED ?= 1
GATE_DV_BUILD ?= $(GATE_WORK)/dv
GATE_CHANNEL_DIR ?= $(GATE_DV_BUILD)/channels
GATE_BUILD_JOBS ?= 2
GATE_TRACE := $(GATE_WORK)/$(GATE_TEST).trace
GATE_CELLS := $(addprefix $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/,sg13g2_stdcell.v sg13g2_udp.v)
GATE_TIME := /usr/bin/time -f '%e s, peak %M kB'
GATE_MEMORY_GB ?= 20
IVERILOG ?= iverilog
VVP ?= vvp

# Compile a testbench of dv/gate with the joined netlists
# The cell models' specify blocks are left out, so the netlist runs with zero delay.
# Compile and run are capped at GATE_MEMORY_GB of virtual memory, so an
# allocation failure stops the run instead of the machine. The compile of the
# whole design peaks near 17 GB.
gate_compile = echo "gate: compiling $(1) with the $(words $(SYN_NETLISTS)) netlists of $(SYN_WORK), limit $(GATE_MEMORY_GB) GB"; \
  (ulimit -v $$(($(GATE_MEMORY_GB) * 1048576)); \
   $(GATE_TIME) -o $(GATE_WORK)/$(1).compile.time $(IVERILOG) -g2012 -gno-specify -I dv/gate -s $(1) \
     -o $(GATE_WORK)/$(1).vvp dv/gate/$(1).v $(GATE_CELLS) $(SYN_NETLISTS) \
     > $(GATE_WORK)/$(1).compile.log 2>&1) \
  || { grep -v 'sorry: ifnone' $(GATE_WORK)/$(1).compile.log | tail -n 20; \
       echo "gate: compile of $(1) failed after $$(tail -n 1 $(GATE_WORK)/$(1).compile.time)"; exit 1; }; \
  echo "gate: compiled $(1) in $$(tail -n 1 $(GATE_WORK)/$(1).compile.time)"

# Run a compiled testbench and look for its PASSED line
gate_run = echo "gate: running $(1), log $(GATE_WORK)/$(1).log"; \
  (ulimit -v $$(($(GATE_MEMORY_GB) * 1048576)); \
   $(GATE_TIME) -o $(GATE_WORK)/$(1).run.time $(VVP) -n $(GATE_WORK)/$(1).vvp $(2) 2>&1) \
    | tee $(GATE_WORK)/$(1).log; \
  echo "gate: $(1) ran in $$(tail -n 1 $(GATE_WORK)/$(1).run.time)"; \
  grep -q '^$(3): PASSED' $(GATE_WORK)/$(1).log || { echo "gate: $(1) FAILED"; exit 1; }; \
  echo "gate: $(1) PASSED"

gate_netlists:
	@for file in $(SYN_NETLISTS) $(GATE_CELLS); do \
	  test -s $$file || { echo "gate: $$file is missing (run make synth for the netlists)"; exit 1; }; \
	done
	@mkdir -p $(GATE_WORK)

# Record one RTL test with the model's expected outputs, then replay it into the netlists
gate_sim: gate_netlists
	@$(MAKE) --no-print-directory -C dv build BUILD_DIR=$(GATE_DV_BUILD) BUILD_JOBS=$(GATE_BUILD_JOBS) COVERAGE=0
	@$(MAKE) --no-print-directory -C dv channels BUILD_DIR=$(GATE_DV_BUILD)
	@echo "gate: recording $(GATE_TEST) seed $(GATE_SEED) into $(GATE_TRACE)"
	@rm -f $(GATE_TRACE)
	@$(GATE_DV_BUILD)/obj/Vbgt_tb_top +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) +verilator+seed+$(GATE_SEED) \
	  +verilator+rand+reset+2 +CHANNEL_DIR=$(GATE_CHANNEL_DIR) +PORT_RECORD=$(GATE_TRACE) \
	  > $(GATE_WORK)/record.log 2>&1; \
	grep -q 'TEST $(GATE_TEST) PASSED' $(GATE_WORK)/record.log \
	  || { tail -n 20 $(GATE_WORK)/record.log; echo "gate: the RTL run of $(GATE_TEST) failed, so there is no trace"; exit 1; }
	@echo "gate: $$(tail -n 1 $(GATE_TRACE) | awk '{print $$2}') cycles recorded"
	@$(call gate_compile,bgt_gate_replay)
	@$(call gate_run,bgt_gate_replay,+TRACE=$(GATE_TRACE),replay)

# Reset the netlists from an all-X start and check every output
gate_reset: gate_netlists
	@$(call gate_compile,bgt_gate_reset)
	@$(call gate_run,bgt_gate_reset,,reset)

# Layout of one unit at a time
# The whole design is about two million cells, so every unit is laid out on
# its own, and the cancellers, the FFE and the DFE at fewer taps.
PNR_WORK ?= $(BUILD_ABS)/pnr
PNR_CONFIG := $(abspath syn/pnr.mk)
# The longest runs start first, so the last job slots are not left waiting on one of them.
PNR_UNITS ?= bgt_next_canceller bgt_echo_canceller bgt_dfe_slicer bgt_ffe bgt_timing bgt_agc \
  bgt_apb_regs bgt_seq_average bgt_tx_history bgt_deskew
PNR_JOBS ?= 2
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))

# Reduced sizes
# These are the smallest sizes that each unit accepts. The canceller filter
# needs more than 16 terms for its two tree stages, taken in whole update
# groups of four taps, the DFE needs five taps and the FFE a tap on each
# side of the cursor.
PNR_PARAMS_bgt_dfe_slicer ?= TAPS 5
PNR_PARAMS_bgt_echo_canceller ?= TAPS 20
PNR_PARAMS_bgt_next_canceller ?= TAPS 8
PNR_PARAMS_bgt_ffe ?= TAPS 3 CURSOR 1
pnr_report = logs/ihp-sg13g2/$(1)/base/6_report.log
pnr_space := $(subst ,, )
pnr_unit_args = $(foreach unit,$(PNR_UNITS),$(unit)$(if $(PNR_PARAMS_$(unit)),=$(subst $(pnr_space),:,$(strip $(PNR_PARAMS_$(unit))))))

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: no flow Makefile in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@echo "pnr: laying out $(PNR_UNITS) in $(PNR_WORK), $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix $(PNR_WORK)/,$(addsuffix .done,$(PNR_UNITS))) || true
	@python3 syn/bgt_pnr_report.py --work $(PNR_WORK) $(pnr_unit_args)

# Lay out one unit from a clean folder
$(PNR_WORK)/%.done: $(shell find rtl syn -type f)
	@rm -rf $(PNR_WORK)/$* $@
	@mkdir -p $(PNR_WORK)/$*
	@echo "pnr: $* started$(if $(PNR_PARAMS_$*), with $(PNR_PARAMS_$*)), log $(PNR_WORK)/$*.log"
	@cd $(PNR_WORK)/$* && env -u MAKEFLAGS -u MAKELEVEL TMPDIR=/tmp \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) BGT_UNIT=$* \
	  BGT_UNIT_PARAMS="$(PNR_PARAMS_$*)" NUM_CORES=$(PNR_CORES) \
	  $(call pnr_report,$*) > $(PNR_WORK)/$*.log 2>&1 \
	  || { echo "pnr: $* failed"; tail -20 $(PNR_WORK)/$*.log; exit 1; }
	@echo "pnr: $* done"
	@touch $@

clean:
	rm -rf $(BUILD_ABS)
