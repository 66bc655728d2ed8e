# Bourget-DSP flow configuration

BGT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Synthesis block
# make synth maps the design as six blocks in parallel and times them
# together. BGT_BLOCK names the module mapped by this run, and the blocks
# below it are left as black boxes.
BGT_BLOCK ?= bgt_top
bgt_blackboxes_bgt_top := bgt_pair
bgt_blackboxes_bgt_pair := bgt_echo_canceller bgt_next_canceller bgt_ffe bgt_dfe_slicer

export DESIGN_NAME = $(BGT_BLOCK)
export DESIGN_NICKNAME = $(BGT_BLOCK)
export PLATFORM = ihp-sg13g2
export SYNTH_BLACKBOXES = $(bgt_blackboxes_$(BGT_BLOCK))
export SYNTH_CANONICALIZE_TCL = $(BGT_ROOT)/syn/bgt_canonicalize.tcl

# Expand the top file list
# slang resolves the nested -F lists and prints every source relative to the
# folder it runs in, so it runs in / and the paths are made absolute again.
export VERILOG_FILES := $(addprefix /,$(shell cd / && slang -q --parse-only \
  -F $(BGT_ROOT)/rtl/top/bgt_top.f --Mmodule -))
ifeq ($(strip $(VERILOG_FILES)),)
  $(error rtl/top/bgt_top.f could not be expanded)
endif

# Constraints
# Only the top block is mapped against the port constraints. The others
# need the clock period alone, and the whole design is timed after the
# blocks are joined.
ifeq ($(BGT_BLOCK),bgt_top)
  export SDC_FILE = $(BGT_ROOT)/syn/constraint.sdc
else
  export SDC_FILE = $(BGT_ROOT)/syn/block.sdc
endif

# Synthesis
# Skip ABC in the generic synthesis pass, because it turns the wide adders
# into slow ripple chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Map each unit instance on its own
# ABC on the flat netlist ran for over an hour without finishing, while one
# instance of the largest canceller filter maps in a few minutes.
export SYNTH_HIERARCHICAL = 1

# Map against the slow corner
# The platform maps against the typical library by default, so ABC sized
# paths that meet 16 ns there and miss it at the slow corner, where setup is
# signed off.
export LIB_FILES = $(SLOW_LIB_FILES)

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
