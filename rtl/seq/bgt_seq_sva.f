bgt_seq_checker.sv
