bgt_cover_pkg.sv
bgt_cover_exit.cpp
bgt_timing_cover.sv
