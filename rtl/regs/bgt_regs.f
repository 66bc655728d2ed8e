bgt_regs_counter.sv
bgt_regs_coef_access.sv
bgt_apb_regs.sv
