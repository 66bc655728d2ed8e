bgt_cancel_bank_checker.sv
bgt_cancel_filter_checker.sv
bgt_cancel_checker.sv
