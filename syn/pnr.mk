# Bourget-DSP unit layout

BGT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Unit and size
# BGT_UNIT names the module laid out by this run. BGT_UNIT_PARAMS gives its
# top parameters as name and value pairs (TAPS 8), and BGT_RUN_NAME keeps
# runs of one unit at different sizes apart.
BGT_UNIT ?= bgt_agc
BGT_UNIT_PARAMS ?=
BGT_RUN_NAME ?= $(BGT_UNIT)

export DESIGN_NAME = $(BGT_UNIT)
export DESIGN_NICKNAME = $(BGT_RUN_NAME)
export PLATFORM = ihp-sg13g2
export VERILOG_TOP_PARAMS = $(BGT_UNIT_PARAMS)
export SDC_FILE = $(BGT_ROOT)/syn/pnr.sdc

# Expand the top file list
# slang prints every source relative to the folder it runs in, so it runs
# in / and the paths are made absolute again.
export VERILOG_FILES := $(addprefix /,$(shell cd / && slang -q --parse-only \
  -F $(BGT_ROOT)/rtl/top/bgt_top.f --Mmodule -))
ifeq ($(strip $(VERILOG_FILES)),)
  $(error rtl/top/bgt_top.f could not be expanded)
endif

# Synthesis
# Skip ABC in the generic pass, because it turns the wide adders into slow
# ripple chains, and map against the slow corner where setup is signed off.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export LIB_FILES = $(SLOW_LIB_FILES)

# Corners
# Setup is signed off at the slow corner (1.08 V, 125 C) and hold at the
# fast corner (1.32 V, -40 C). The 0.2 ns hold margin covers the skew that
# the estimates before routing miss.
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Floorplan
# The power ring sits in a 20 um margin around the core. Every unit laid
# out here gives a core of more than 100 um at 40 percent utilization.
export CORE_UTILIZATION = 40
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.55

# Repair
# Let the timing repair after the clock tree and after global routing add
# hold buffers beyond its default limit, and keep the unbuffered reset out
# of the floorplan's setup repair (see pnr_repair.tcl).
export PRE_FLOORPLAN_TCL = $(BGT_ROOT)/syn/pnr_repair.tcl
export PRE_CTS_TCL = $(BGT_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BGT_ROOT)/syn/pnr_repair.tcl

# Final report
# Skip the IR-drop analysis, which sign-off does not read, and write the
# per-corner slack and routing counts that bgt_pnr_report.py parses.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
export POST_FINAL_REPORT_TCL = $(BGT_ROOT)/syn/pnr_signoff.tcl

export NUM_CORES ?= 2
