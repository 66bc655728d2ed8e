[tasks]
mapping
order

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
mapping: read_slang -F rtl/common/bgt_common.f -F rtl/dfe/bgt_dfe.f bgt_deskew_formal.sv --top bgt_deskew_formal
order: read_slang -F rtl/common/bgt_common.f -F rtl/dfe/bgt_dfe.f bgt_deskew_formal.sv --top bgt_deskew_formal -G LABELLED=1
prep -top bgt_deskew_formal

[files]
rtl ../../rtl
bgt_deskew_formal.sv
