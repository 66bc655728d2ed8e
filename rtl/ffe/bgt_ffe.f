bgt_ffe_coef_bank.sv
bgt_ffe.sv
