-f rtl/lgs_port_in.f
-f rtl/lgs_parse.f
-f rtl/lgs_stage.f
-f rtl/lgs_deparse.f
-f rtl/lgs_ctrl.f
rtl/top/lgs_top.sv
