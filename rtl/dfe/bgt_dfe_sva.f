bgt_dfe_checker.sv
bgt_deskew_checker.sv
