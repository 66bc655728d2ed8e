../echo/bgt_cancel_bank_checker.sv
../echo/bgt_cancel_filter_checker.sv
bgt_next_checker.sv
