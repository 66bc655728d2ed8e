# Bourget-DSP timing recovery unit testbench

REPO := $(abspath ../../..)
BUILD_DIR ?= /tmp/bgt_timing_unit
BUILD_ABS := $(abspath $(BUILD_DIR))
SEED ?= 1
VERILATOR ?= verilator

TOP := bgt_timing_tb
BINARY := $(BUILD_ABS)/$(TOP)
LOG := $(BUILD_ABS)/$(TOP).log

WAIVERS := $(REPO)/rtl/bgt_lint.vlt $(REPO)/dv/unit/timing/bgt_timing_tb_lint.vlt
SOURCES := $(REPO)/rtl/common/bgt_pkg.sv \
  -F $(REPO)/rtl/timing/bgt_timing.f -F $(REPO)/rtl/timing/bgt_timing_sva.f \
  +incdir+$(REPO)/dv/unit/timing $(REPO)/dv/unit/timing/bgt_timing_tb.sv
DEPENDS := $(wildcard $(REPO)/rtl/common/bgt_pkg.sv $(REPO)/rtl/timing/*.sv $(REPO)/rtl/timing/*.f \
  $(REPO)/dv/unit/timing/*.sv $(REPO)/dv/unit/timing/*.svh $(REPO)/dv/unit/timing/*.vlt \
  $(REPO)/dv/cover/* $(REPO)/dv/coverage/*.vlt)

# Line coverage and cover points, off with COVERAGE=0 (mutant copies)
COVERAGE ?= 1
COVERAGE_DATA := $(BUILD_ABS)/coverage.dat
COVERAGE_STAMP := $(BUILD_ABS)/coverage_$(COVERAGE).stamp
ifeq ($(COVERAGE),1)
COVERAGE_BUILD := --coverage-line --coverage-user $(REPO)/dv/coverage/bgt_coverage.vlt \
  -F $(REPO)/dv/cover/bgt_cover_timing.f
COVERAGE_RUN := +verilator+coverage+file+$(COVERAGE_DATA)
endif

# Compile speed, see dv/Makefile
SPEED_FLAGS := -fno-inline-funcs-eager --output-groups 0 -MAKEFLAGS OPT_FAST=-O0

# Random initial state at build and run, assertions on
BUILD_FLAGS := --binary --timing --timescale 1ns/1ps --assert --x-initial unique --x-assign unique \
  -j 2 -Wno-fatal --top-module $(TOP) --Mdir $(BUILD_ABS)/obj -o $(BINARY) $(SPEED_FLAGS)
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) $(COVERAGE_RUN)
RUN_PLUSARGS ?=

.PHONY: test build lint clean

test: $(BINARY)
	@echo "bgt_timing_tb: run with initial-state seed $(SEED), log $(LOG)"
	@rm -f $(COVERAGE_DATA)
	@status=0; $(BINARY) $(RUN_FLAGS) $(RUN_PLUSARGS) > $(LOG) 2>&1 || status=$$?; \
	grep -E '^(test |PASS|FAIL|  ERROR|  cycles|  slips|  first|  weights|  pipeline|  windup|        mode|        first|        FFE|        I |%Error|%Warning|\[)' $(LOG) | head -250; \
	if grep -qE '^[0-9]+ passed, [0-9]+ failed$$' $(LOG); then \
	  tail_line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(LOG) | tail -1); \
	  if [ $$status -ne 0 ]; then \
	    echo "bgt_timing_tb: simulator exited with status $$status"; \
	    echo "$$tail_line" | awk '{print $$1 " passed, " $$3 + 1 " failed"}'; exit 1; \
	  fi; \
	  echo "$$tail_line"; echo "$$tail_line" | grep -q ' 0 failed$$'; \
	else \
	  echo "bgt_timing_tb: no closing line, the run stopped early (status $$status)"; \
	  tail -20 $(LOG); echo "0 passed, 1 failed"; exit 1; \
	fi

build: $(BINARY)

# Rebuild when COVERAGE changes
$(COVERAGE_STAMP):
	@mkdir -p $(BUILD_ABS)
	@rm -f $(BUILD_ABS)/coverage_*.stamp
	@touch $@

$(BINARY): $(DEPENDS) $(COVERAGE_STAMP)
	@mkdir -p $(BUILD_ABS)
	@echo "bgt_timing_tb: Verilator build in $(BUILD_ABS)"
	@$(VERILATOR) $(BUILD_FLAGS) $(WAIVERS) $(SOURCES) $(COVERAGE_BUILD) > $(BUILD_ABS)/build.log 2>&1 || \
	  { grep -E '^%(Error|Warning)' $(BUILD_ABS)/build.log | head -40; \
	    echo "bgt_timing_tb: build failed (log $(BUILD_ABS)/build.log)"; echo "0 passed, 1 failed"; exit 1; }

lint:
	@echo "bgt_timing_tb: Verilator -Wall lint"
	@$(VERILATOR) --lint-only -Wall --timing --timescale 1ns/1ps --top-module $(TOP) $(WAIVERS) $(SOURCES)

clean:
	rm -rf $(BUILD_ABS)
