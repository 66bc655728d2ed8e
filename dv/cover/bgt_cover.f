bgt_cover_pkg.sv
bgt_cover_exit.cpp
bgt_seq_cover.sv
bgt_regs_cover.sv
bgt_timing_cover.sv
bgt_pair_cover.sv
bgt_ffe_cover.sv
bgt_dfe_cover.sv
bgt_bank_cover.sv
