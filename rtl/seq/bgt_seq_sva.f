bgt_phase_input_checker.sv
bgt_seq_checker.sv
bgt_seq_collapse_checker.sv
