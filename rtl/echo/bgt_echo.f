bgt_cancel_bank.sv
bgt_cancel_filter.sv
bgt_echo_canceller.sv
