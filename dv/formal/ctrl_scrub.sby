[tasks]
prove
interval
cover

[options]
prove: mode prove
interval: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
interval: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/lgs_pkg.sv rtl/ctrl/lgs_ctrl_pkg.sv rtl/ctrl/lgs_ctrl_scrub.sv lgs_ctrl_scrub_sva.sv lgs_formal_start.sv lgs_ctrl_scrub_prop.sv --top lgs_ctrl_scrub_prop
prep -top lgs_ctrl_scrub_prop
# the scrub interval of a steady run in a task of its own
prove: chformal -assert -remove lgs_ctrl_scrub_prop/u_sva.ScrubInterval_A lgs_ctrl_scrub_prop/u_sva.ScrubFirst_A
interval: chformal -assert -remove lgs_ctrl_scrub_prop/u_sva.ScrubCmd* lgs_ctrl_scrub_prop/u_sva.ScrubAfterCmd_A lgs_ctrl_scrub_prop/u_sva.ScrubOneWaiting_A lgs_ctrl_scrub_prop/u_sva.ScrubIndex* lgs_ctrl_scrub_prop/u_sva.ScrubReqHeld_A

[files]
lgs_formal_start.sv
rtl ../../rtl
lgs_ctrl_scrub_sva.sv
lgs_ctrl_scrub_prop.sv
