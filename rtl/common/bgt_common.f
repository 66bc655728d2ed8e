bgt_pkg.sv
bgt_reset_sync.sv
