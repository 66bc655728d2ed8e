[tasks]
lookahead
range

[options]
mode prove
lookahead: depth 6
range: depth 2

[engines]
lookahead: smtbmc bitwuzla
range: smtbmc yices

[script]
lookahead: read_slang -F rtl/common/bgt_common.f -F rtl/dfe/bgt_dfe.f bgt_dfe_formal.sv --top bgt_dfe_formal
range: read_slang -F rtl/common/bgt_common.f -F rtl/dfe/bgt_dfe.f bgt_dfe_formal.sv --top bgt_dfe_formal -G CHECK_RANGE=1
prep -top bgt_dfe_formal
# Free the used taps, which the harness keeps in the range that the range task proves.
lookahead: cutpoint w:u_dfe.bank_dfe_coef_used

[files]
rtl ../../rtl
bgt_dfe_formal.sv
