[tasks]
w64
w169
w256
w257

[options]
mode prove

[engines]
abc pdr

[script]
w64: read_slang -DSYNTHESIS -I rtl/include -G DATA_W=64 rtl/pkg/lgs_pkg.sv rtl/common/lgs_secded_enc.sv rtl/common/lgs_secded_dec.sv lgs_secded_sva.sv lgs_formal_start.sv lgs_secded_prop.sv --top lgs_secded_prop
w169: read_slang -DSYNTHESIS -I rtl/include -G DATA_W=169 rtl/pkg/lgs_pkg.sv rtl/common/lgs_secded_enc.sv rtl/common/lgs_secded_dec.sv lgs_secded_sva.sv lgs_formal_start.sv lgs_secded_prop.sv --top lgs_secded_prop
w256: read_slang -DSYNTHESIS -I rtl/include -G DATA_W=256 rtl/pkg/lgs_pkg.sv rtl/common/lgs_secded_enc.sv rtl/common/lgs_secded_dec.sv lgs_secded_sva.sv lgs_formal_start.sv lgs_secded_prop.sv --top lgs_secded_prop
w257: read_slang -DSYNTHESIS -I rtl/include -G DATA_W=257 rtl/pkg/lgs_pkg.sv rtl/common/lgs_secded_enc.sv rtl/common/lgs_secded_dec.sv lgs_secded_sva.sv lgs_formal_start.sv lgs_secded_prop.sv --top lgs_secded_prop
prep -top lgs_secded_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_secded_sva.sv
lgs_secded_prop.sv
