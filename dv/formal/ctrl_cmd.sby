[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/include -f rtl/lgs_ctrl.f lgs_ctrl_cmd_sva.sv lgs_formal_start.sv lgs_ctrl_cmd_prop.sv --top lgs_ctrl_cmd_prop
prep -top lgs_ctrl_cmd_prop
# case tables become ROMs and the argument buffer registers
memory_map

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_ctrl_cmd_sva.sv
lgs_ctrl_cmd_prop.sv
