bgt_echo_canceller.sv
