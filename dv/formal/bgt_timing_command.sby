[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -F rtl/common/bgt_common.f -F rtl/timing/bgt_timing.f bgt_timing_command_formal.sv --top bgt_timing_command_formal
prep -top bgt_timing_command_formal
# Free the loop phase so that the command is proved for any phase sequence.
cutpoint w:u_timing.tr_reg_phase

[files]
rtl ../../rtl
bgt_timing_command_formal.sv
