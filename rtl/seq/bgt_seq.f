bgt_phase_input.sv
bgt_seq_average.sv
bgt_seq_polarity.sv
bgt_seq_run.sv
bgt_seq_overload.sv
bgt_seq_schedule.sv
bgt_seq_status.sv
bgt_seq_collapse.sv
bgt_seq.sv
