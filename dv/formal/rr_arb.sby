[tasks]
n2
n3
n4

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang -DSYNTHESIS -G N=2 -I rtl/include rtl/common/lgs_rr_arb.sv lgs_rr_arb_sva.sv lgs_formal_start.sv lgs_rr_arb_prop.sv --top lgs_rr_arb_prop
n3: read_slang -DSYNTHESIS -G N=3 -I rtl/include rtl/common/lgs_rr_arb.sv lgs_rr_arb_sva.sv lgs_formal_start.sv lgs_rr_arb_prop.sv --top lgs_rr_arb_prop
n4: read_slang -DSYNTHESIS -G N=4 -I rtl/include rtl/common/lgs_rr_arb.sv lgs_rr_arb_sva.sv lgs_formal_start.sv lgs_rr_arb_prop.sv --top lgs_rr_arb_prop
prep -top lgs_rr_arb_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_rr_arb_sva.sv
lgs_rr_arb_prop.sv
