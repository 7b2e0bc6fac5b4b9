[tasks]
rows4

[options]
mode prove

[engines]
abc pdr

[script]
rows4: read_slang -DSYNTHESIS -G HDR_ROWS=4 -I rtl/include -f rtl/lgs_common.f rtl/deparse/lgs_deparse_pkg.sv rtl/deparse/lgs_deparse_beat.sv rtl/deparse/lgs_deparse_lane.sv lgs_deparse_credit_sva.sv lgs_formal_start.sv lgs_deparse_credit_prop.sv --top lgs_deparse_credit_prop
prep -top lgs_deparse_credit_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_deparse_credit_sva.sv
lgs_deparse_credit_prop.sv
