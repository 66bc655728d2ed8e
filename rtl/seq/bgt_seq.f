bgt_phase_input.sv
