[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -G DEPTH=2 -I rtl/include -f rtl/lgs_common.f rtl/stage/lgs_salu_pkg.sv rtl/stage/lgs_salu_alu.sv rtl/stage/lgs_salu.sv lgs_salu_sva.sv lgs_formal_start.sv lgs_salu_prop.sv --top lgs_salu_prop
prep -top lgs_salu_prop
# the stateful ram as registers, whose words the strengthening names
memory_map

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_salu_sva.sv
lgs_salu_prop.sv
