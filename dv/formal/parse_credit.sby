[tasks]
s8
s12

[options]
mode prove

[engines]
abc pdr

[script]
s8: read_slang -DSYNTHESIS -G NUM_STAGES=8 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_dispatch.sv lgs_parse_credit_sva.sv lgs_formal_start.sv lgs_parse_credit_prop.sv --top lgs_parse_credit_prop
s12: read_slang -DSYNTHESIS -G NUM_STAGES=12 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_dispatch.sv lgs_parse_credit_sva.sv lgs_formal_start.sv lgs_parse_credit_prop.sv --top lgs_parse_credit_prop
prep -top lgs_parse_credit_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_parse_credit_sva.sv
lgs_parse_credit_prop.sv
