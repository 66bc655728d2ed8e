-F ../txhist/bgt_txhist_sva.f
-F ../echo/bgt_cancel_sva.f
-F ../echo/bgt_echo_sva.f
-F ../next/bgt_next_sva.f
-F ../ffe/bgt_ffe_sva.f
-F ../dfe/bgt_dfe_sva.f
-F ../seq/bgt_seq_sva.f
-F ../timing/bgt_timing_sva.f
-F ../agc/bgt_agc_sva.f
-F ../regs/bgt_regs_sva.f
bgt_top_checker.sv
bgt_pair_checker.sv
