bgt_ffe_checker.sv
