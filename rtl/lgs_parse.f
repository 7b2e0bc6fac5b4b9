-f rtl/lgs_common.f
rtl/parse/lgs_parse_pkg.sv
rtl/parse/lgs_parse_store.sv
rtl/parse/lgs_parse_policy.sv
rtl/parse/lgs_parse_tcam.sv
rtl/parse/lgs_parse_dispatch.sv
rtl/parse/lgs_parse_fetch.sv
rtl/parse/lgs_parse_shift.sv
rtl/parse/lgs_parse_key.sv
rtl/parse/lgs_parse_hit.sv
rtl/parse/lgs_parse_step.sv
rtl/parse/lgs_parse_place.sv
rtl/parse/lgs_parse_ctx_ctrl.sv
rtl/parse/lgs_parse_ctx_window.sv
rtl/parse/lgs_parse_ctx_phv.sv
rtl/parse/lgs_parse_ctx.sv
rtl/parse/lgs_parse_window.sv
rtl/parse/lgs_parse_run.sv
rtl/parse/lgs_parse_extract.sv
rtl/parse/lgs_parse_finish_offer.sv
rtl/parse/lgs_parse_finish_slice.sv
rtl/parse/lgs_parse_finish.sv
rtl/parse/lgs_parse_engine.sv
rtl/parse/lgs_parse_order.sv
rtl/parse/lgs_parse_reorder_slice.sv
rtl/parse/lgs_parse_reorder.sv
rtl/parse/lgs_parse_arbiter_meta.sv
rtl/parse/lgs_parse_arbiter_slice.sv
rtl/parse/lgs_parse_arbiter.sv
rtl/parse/lgs_parse_region.sv
rtl/parse/lgs_parse_csum_sent.sv
rtl/parse/lgs_parse_csum_meta.sv
rtl/parse/lgs_parse_csum_slice.sv
rtl/parse/lgs_parse_csum.sv
rtl/parse/lgs_parse.sv
