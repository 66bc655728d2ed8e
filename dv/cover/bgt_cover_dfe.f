bgt_cover_pkg.sv
bgt_cover_exit.cpp
bgt_dfe_cover.sv
bgt_bank_cover.sv
