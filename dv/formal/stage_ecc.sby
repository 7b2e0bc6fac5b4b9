[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/lgs_pkg.sv rtl/stage/lgs_stage_pkg.sv rtl/stage/lgs_stage_ecc.sv lgs_formal_start.sv lgs_stage_ecc_prop.sv --top lgs_stage_ecc_prop
prep -top lgs_stage_ecc_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_stage_ecc_prop.sv
