bgt_next_canceller.sv
