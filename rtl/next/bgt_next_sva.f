bgt_next_checker.sv
