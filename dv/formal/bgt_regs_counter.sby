[tasks]
lanes
single

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
lanes: read_slang -F rtl/common/bgt_common.f -F rtl/regs/bgt_regs.f bgt_regs_counter_formal.sv --top bgt_regs_counter_formal -G EVENTS=2
single: read_slang -F rtl/common/bgt_common.f -F rtl/regs/bgt_regs.f bgt_regs_counter_formal.sv --top bgt_regs_counter_formal -G EVENTS=1
prep -top bgt_regs_counter_formal

[files]
rtl ../../rtl
bgt_regs_counter_formal.sv
