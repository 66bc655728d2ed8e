../echo/bgt_cancel_bank.sv
../echo/bgt_cancel_filter.sv
bgt_next_canceller.sv
