bgt_cancel_bank.sv
bgt_cancel_filter.sv
bgt_cancel_lms.sv
