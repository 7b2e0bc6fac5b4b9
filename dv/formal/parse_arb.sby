[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_arbiter.sv lgs_parse_arbiter_sva.sv lgs_formal_start.sv lgs_parse_arbiter_prop.sv --top lgs_parse_arbiter_prop
prep -top lgs_parse_arbiter_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_parse_arbiter_sva.sv
lgs_parse_arbiter_prop.sv
