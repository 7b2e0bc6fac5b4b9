[tasks]
d1
d2
d3
d4
d16

[options]
mode prove

[engines]
abc pdr

[script]
d1: read_slang -DSYNTHESIS -G DEPTH=1 -I rtl/include rtl/common/lgs_fifo.sv lgs_fifo_sva.sv lgs_formal_start.sv lgs_fifo_prop.sv --top lgs_fifo_prop
d2: read_slang -DSYNTHESIS -G DEPTH=2 -I rtl/include rtl/common/lgs_fifo.sv lgs_fifo_sva.sv lgs_formal_start.sv lgs_fifo_prop.sv --top lgs_fifo_prop
d3: read_slang -DSYNTHESIS -G DEPTH=3 -I rtl/include rtl/common/lgs_fifo.sv lgs_fifo_sva.sv lgs_formal_start.sv lgs_fifo_prop.sv --top lgs_fifo_prop
d4: read_slang -DSYNTHESIS -G DEPTH=4 -I rtl/include rtl/common/lgs_fifo.sv lgs_fifo_sva.sv lgs_formal_start.sv lgs_fifo_prop.sv --top lgs_fifo_prop
d16: read_slang -DSYNTHESIS -G DEPTH=16 -I rtl/include rtl/common/lgs_fifo.sv lgs_fifo_sva.sv lgs_formal_start.sv lgs_fifo_prop.sv --top lgs_fifo_prop
prep -top lgs_fifo_prop
# the storage array as registers, which the counterexample writer can name
memory_map

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_fifo_sva.sv
lgs_fifo_prop.sv
