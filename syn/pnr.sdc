# Bourget-DSP unit constraints

set clk_period 16.0
create_clock -name clk -period $clk_period [get_ports clk]

# Allow 0.4 ns of setup uncertainty for PLL jitter and for the skew that
# the ideal clock does not show before the clock tree is built.
set_clock_uncertainty -setup 0.4 [get_clocks clk]

# Sort the ports
# APB4 and the reset readiness come from the block ports, every other pin
# from a register of the same block. That includes rst_n, the output of the
# reset synchronizer.
set apb_pattern {^(psel|penable|pwrite|paddr|pwdata|pstrb|pprot|rst_ready_n|prdata|pready|pslverr)}
set unit_inputs {}
set unit_outputs {}
set apb_inputs {}
set apb_outputs {}
foreach port [all_inputs -no_clocks] {
  if {[regexp $apb_pattern [get_full_name $port]]} {
    lappend apb_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
# The next slicer mode of the register block is the one output of a laid-out
# unit that is not a register. It is decoded from the APB write of the same
# cycle and feeds the top's slicer-set flops through one gate, so it is timed
# as an APB output, with 30 percent of the cycle left to that receiver,
# instead of the three quarters that a registered output leaves to the
# receiving unit.
set combinational_pattern {^reg_top_slicer_mode_next}
foreach port [all_outputs] {
  if {[regexp $apb_pattern [get_full_name $port]]
      || [regexp $combinational_pattern [get_full_name $port]]} {
    lappend apb_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# Unit boundary
# Every other output of a laid-out unit is a register, so a path between
# units is the source register, a net across the block and the logic of the
# receiving unit. The sequencer's same-cycle controls get
# the same input delay, which leaves out the sequencer's own logic. Those
# paths are timed only by make synth, in the whole design.
# The net gets a quarter of the cycle, charged at both ends, so an input
# arrives 4 ns after the edge and an output must leave the unit within 4 ns
# of it. The full-design timing of make synth buffers the slicer error net
# of several hundred pins in about that time.
#
# The synchronized reset (rst_n) is launched by the synchronizer flop on the
# same clock and crosses the block like any other input, so its release is
# checked for recovery and removal at every reset flop of the unit.
#
# The delays are referenced to the clock pin of a register of the unit,
# because the neighbouring units sit on the same clock tree. Referenced to
# the clock port, every input would miss hold by the insertion delay of the
# tree. An input changes no earlier than 0.3 ns after that edge (a fast
# clock-to-output of about 0.1 ns and the net), and an output needs to hold
# only past its own edge.
set reference_pin [lindex [all_registers -clock_pins] 0]
if {[llength $unit_inputs] > 0} {
  set_input_delay -max [expr {0.25 * $clk_period}] -clock clk \
    -reference_pin $reference_pin $unit_inputs
  set_input_delay -min 0.3 -clock clk -reference_pin $reference_pin $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max [expr {0.75 * $clk_period}] -clock clk \
    -reference_pin $reference_pin $unit_outputs
  set_output_delay -min 0.0 -clock clk -reference_pin $reference_pin $unit_outputs
}

# APB4
# These are block ports, timed as at the block boundary with 30 percent on
# each side, so a zero-wait read through the slave keeps 40 percent of the
# cycle. An input changes no earlier than 0.4 ns after the edge and an
# output holds for 0.3 ns.
if {[llength $apb_inputs] > 0} {
  set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $apb_inputs
  set_input_delay -min 0.4 -clock clk $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $apb_outputs
  set_output_delay -min -0.3 -clock clk $apb_outputs
}

# Port loads
# Inputs are driven by a two-times buffer, and each output drives 20 fF.
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $unit_inputs $apb_inputs]
set_load 0.02 [all_outputs]
