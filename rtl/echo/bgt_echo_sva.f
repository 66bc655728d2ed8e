bgt_echo_checker.sv
