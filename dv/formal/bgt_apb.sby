[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -F rtl/common/bgt_common.f -F rtl/regs/bgt_regs.f bgt_apb_formal.sv --top bgt_apb_formal
prep -top bgt_apb_formal

[files]
rtl ../../rtl
bgt_apb_formal.sv
