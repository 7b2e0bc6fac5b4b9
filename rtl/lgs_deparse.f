-f rtl/lgs_common.f
rtl/deparse/lgs_deparse_pkg.sv
rtl/deparse/lgs_deparse_cfg.sv
rtl/deparse/lgs_deparse_emit.sv
rtl/deparse/lgs_deparse_ipv4.sv
rtl/deparse/lgs_deparse_l4.sv
rtl/deparse/lgs_deparse_region.sv
rtl/deparse/lgs_deparse_ipsum.sv
rtl/deparse/lgs_deparse_csum.sv
rtl/deparse/lgs_deparse_gap.sv
rtl/deparse/lgs_deparse_compact.sv
rtl/deparse/lgs_deparse_pack_low.sv
rtl/deparse/lgs_deparse_pack_high.sv
rtl/deparse/lgs_deparse_build.sv
rtl/deparse/lgs_deparse_beat.sv
rtl/deparse/lgs_deparse_lane.sv
rtl/deparse/lgs_deparse.sv
