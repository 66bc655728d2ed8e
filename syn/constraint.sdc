# Bourget-DSP timing constraints

current_design bgt_top

# Clock
set clk_period 16.0
create_clock -name clk -period $clk_period [get_ports clk]

# Allow 0.4 ns of setup uncertainty for PLL jitter and for the skew that
# the ideal clock does not show before the clock tree is built.
set_clock_uncertainty -setup 0.4 [get_clocks clk]

# Minimum delays shared by every port
# An input changes no earlier than 0.4 ns after the edge, the shortest
# clock-to-output of a neighboring register at the fast corner plus a short
# wire. An output must hold for 0.3 ns after the edge, the hold time of a
# neighboring register plus the clock skew between the blocks.
set input_min 0.4
set output_min -0.3

# Port groups
set afe_inputs [get_ports adc_dsp_sample*]
set afe_outputs [get_ports {dsp_dac_word* dsp_afe_phase* dsp_afe_gain*}]
set pcs_inputs [get_ports {pcs_dsp_tx_code* ctl_dsp_role ctl_dsp_phase*}]
set pcs_outputs [get_ports {dsp_dec_soft* dsp_dec_symbol* dsp_dec_valid dsp_ctl_loc_rcvr_status}]
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set apb_outputs [get_ports {prdata* pready pslverr}]
set reset_input [get_ports rst_n]

# AFE interface
# The ADC and DAC registers sit next to the block, so a quarter of the cycle
# covers their clock-to-output or setup time and the wire across the analog
# boundary.
set_input_delay -max [expr {0.25 * $clk_period}] -clock clk $afe_inputs
set_input_delay -min $input_min -clock clk $afe_inputs
set_output_delay -max [expr {0.25 * $clk_period}] -clock clk $afe_outputs
set_output_delay -min $output_min -clock clk $afe_outputs

# PCS and PHY control
# These blocks launch from and capture into registers but may sit across the
# PHY, so the wire gets 30 percent of the cycle.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $pcs_inputs
set_input_delay -min $input_min -clock clk $pcs_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $pcs_outputs
set_output_delay -min $output_min -clock clk $pcs_outputs

# APB4
# The bridge decodes psel from its address register and muxes prdata before
# its own register. With 30 percent on each side, a zero-wait read path
# through the slave keeps 40 percent of the cycle.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $apb_inputs
set_input_delay -min $input_min -clock clk $apb_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $apb_outputs
set_output_delay -min $output_min -clock clk $apb_outputs

# Reset
# rst_n reaches only the asynchronous pins of the reset synchronizer, so its
# paths are false. The delays are set all the same to leave no port
# unconstrained. The synchronized reset is launched by a flop on clk, so its
# release is timed for recovery and removal like any register output.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $reset_input
set_input_delay -min $input_min -clock clk $reset_input
set_false_path -from $reset_input

# Port loads
# Inputs are driven by a two-times buffer, and each output drives 20 fF,
# about four gate inputs and a short wire.
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
