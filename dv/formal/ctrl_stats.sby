[tasks]
s1
s2
s12

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
s1: read_slang -DSYNTHESIS -G NUM_STAGES=1 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/ctrl/lgs_ctrl_pkg.sv rtl/ctrl/lgs_ctrl_stats.sv lgs_ctrl_stats_sva.sv lgs_formal_start.sv lgs_ctrl_stats_prop.sv --top lgs_ctrl_stats_prop
s2: read_slang -DSYNTHESIS -G NUM_STAGES=2 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/ctrl/lgs_ctrl_pkg.sv rtl/ctrl/lgs_ctrl_stats.sv lgs_ctrl_stats_sva.sv lgs_formal_start.sv lgs_ctrl_stats_prop.sv --top lgs_ctrl_stats_prop
s12: read_slang -DSYNTHESIS -G NUM_STAGES=12 -I rtl/include rtl/pkg/lgs_pkg.sv rtl/ctrl/lgs_ctrl_pkg.sv rtl/ctrl/lgs_ctrl_stats.sv lgs_ctrl_stats_sva.sv lgs_formal_start.sv lgs_ctrl_stats_prop.sv --top lgs_ctrl_stats_prop
prep -top lgs_ctrl_stats_prop

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_ctrl_stats_sva.sv
lgs_ctrl_stats_prop.sv
