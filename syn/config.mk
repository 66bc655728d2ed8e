# Bourget-DSP flow configuration

BGT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME = bgt_top
export DESIGN_NICKNAME = bgt_top
export PLATFORM = ihp-sg13g2

# Expand the top file list
# slang resolves the nested -F lists and prints every source relative to the
# folder it runs in, so it runs in / and the paths are made absolute again.
export VERILOG_FILES := $(addprefix /,$(shell cd / && slang -q --parse-only \
  -F $(BGT_ROOT)/rtl/top/bgt_top.f --Mmodule -))
ifeq ($(strip $(VERILOG_FILES)),)
  $(error rtl/top/bgt_top.f could not be expanded)
endif

export SDC_FILE = $(BGT_ROOT)/syn/constraint.sdc

# Synthesis
# Skip ABC in the generic synthesis pass, because it turns the wide adders
# into slow ripple chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Map each unit instance on its own
# ABC on the flat netlist ran for over an hour without finishing, while one
# instance of the largest canceller filter maps in a few minutes.
export SYNTH_HIERARCHICAL = 1

# Corners
# Time at the slow corner (1.08 V, 125 C) for setup and at the fast corner
# (1.32 V, -40 C) for hold. The 0.2 ns hold margin covers the skew that the
# estimates before routing miss.
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Floorplan and placement
# Leave 60 percent of the core for buffers and hold cells, because the
# cancellers are wide adder trees with a high pin density.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

export NUM_CORES ?= $(shell nproc)
