bgt_timing.sv
