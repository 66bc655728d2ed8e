bgt_txhist_checker.sv
