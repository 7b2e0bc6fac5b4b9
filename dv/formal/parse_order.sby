[tasks]
d2 prove
d4 prove
d64 prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
d2: read_slang -DSYNTHESIS -G DEPTH=2 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_order.sv lgs_parse_order_sva.sv lgs_formal_start.sv lgs_parse_order_prop.sv --top lgs_parse_order_prop
d4: read_slang -DSYNTHESIS -G DEPTH=4 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_order.sv lgs_parse_order_sva.sv lgs_formal_start.sv lgs_parse_order_prop.sv --top lgs_parse_order_prop
d64: read_slang -DSYNTHESIS -G DEPTH=64 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_order.sv lgs_parse_order_sva.sv lgs_formal_start.sv lgs_parse_order_prop.sv --top lgs_parse_order_prop
cover: read_slang -DSYNTHESIS -G DEPTH=4 -I rtl/include -f rtl/lgs_common.f rtl/parse/lgs_parse_pkg.sv rtl/parse/lgs_parse_order.sv lgs_parse_order_sva.sv lgs_formal_start.sv lgs_parse_order_prop.sv --top lgs_parse_order_prop
prep -top lgs_parse_order_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_parse_order_sva.sv
lgs_parse_order_prop.sv
