[gold]
read_slang -DSYNTHESIS -I {gold}/include -f {gold}/lgs_stage.list {proofs}/lgs_salu_masked.sv --top lgs_salu_masked -G DEPTH=256

[gate]
read_slang -DSYNTHESIS -I {gate}/include -f {gate}/lgs_stage.list {proofs}/lgs_salu_masked.sv --top lgs_salu_masked -G DEPTH=256

[script]
prep -flatten -top lgs_salu_masked
memory_map
# every signal but the output value and its register becomes an output, so the whole state
# except that register is compared at every step
expose w:* w:*out_value* %d

[match *]
gold-nomatch u_salu.out_value_q
gold-nomatch u_salu.out_value_o
gold-nomatch out_value

[partition *]
merge *

[strategy sat]
use sat
depth 2
