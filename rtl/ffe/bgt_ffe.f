bgt_ffe_coef_bank.sv
bgt_ffe_lms.sv
bgt_ffe.sv
