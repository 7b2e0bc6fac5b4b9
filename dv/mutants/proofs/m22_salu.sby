[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS drops the RTL's own concurrent assertions, whose implications
# the proof front end does not take
read_slang -DSYNTHESIS -I rtl/include -f rtl/lgs_stage.f mutant/lgs_salu.sv lgs_salu_miter.sv --top lgs_salu_miter
prep -top lgs_salu_miter
# case tables become ROMs, whose contents the induction step would leave free
memory_map -rom-only

[files]
rtl
mutant
lgs_salu_miter.sv
