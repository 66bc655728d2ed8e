# Bourget-DSP clock of a synthesis block

set clk_period 16.0
create_clock -name clk -period $clk_period [get_ports clk]
