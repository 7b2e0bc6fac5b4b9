-f rtl/lgs_common.f
rtl/ctrl/lgs_ctrl_pkg.sv
rtl/ctrl/lgs_ctrl_axil.sv
rtl/ctrl/lgs_ctrl_regs.sv
rtl/ctrl/lgs_ctrl_stats.sv
rtl/ctrl/lgs_ctrl_commit.sv
rtl/ctrl/lgs_ctrl_scrub.sv
rtl/ctrl/lgs_ctrl_cmd.sv
rtl/ctrl/lgs_ctrl_host.sv
rtl/ctrl/lgs_ctrl_engine.sv
rtl/ctrl/lgs_ctrl.sv
