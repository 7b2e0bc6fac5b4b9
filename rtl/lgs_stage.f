-f rtl/lgs_common.f
rtl/stage/lgs_stage_pkg.sv
rtl/stage/lgs_exact_pkg.sv
rtl/stage/lgs_exact_hash.sv
rtl/stage/lgs_exact_seed.sv
rtl/stage/lgs_exact_stash.sv
rtl/stage/lgs_exact_lookup.sv
rtl/stage/lgs_exact_path.sv
rtl/stage/lgs_exact_read.sv
rtl/stage/lgs_exact_drain.sv
rtl/stage/lgs_exact_write.sv
rtl/stage/lgs_exact_engine.sv
rtl/stage/lgs_exact_fix.sv
rtl/stage/lgs_exact.sv
rtl/stage/lgs_salu_pkg.sv
rtl/stage/lgs_salu_alu.sv
rtl/stage/lgs_salu.sv
rtl/stage/lgs_cntmtr_pkg.sv
rtl/stage/lgs_cntmtr_mul.sv
rtl/stage/lgs_cntmtr_bucket.sv
rtl/stage/lgs_cntmtr_cnt.sv
rtl/stage/lgs_cntmtr_mtr.sv
rtl/stage/lgs_cntmtr.sv
rtl/stage/lgs_xbar_slice.sv
rtl/stage/lgs_xbar_crc.sv
rtl/stage/lgs_xbar_hash.sv
rtl/stage/lgs_tcam.sv
rtl/stage/lgs_action_pkg.sv
rtl/stage/lgs_action_copy.sv
rtl/stage/lgs_action_mem.sv
rtl/stage/lgs_action_pick.sv
rtl/stage/lgs_action_slot.sv
rtl/stage/lgs_action_group.sv
rtl/stage/lgs_action_merge.sv
rtl/stage/lgs_action_alu.sv
rtl/stage/lgs_action.sv
rtl/stage/lgs_stage_ecc.sv
rtl/stage/lgs_stage_out_slice.sv
rtl/stage/lgs_stage_out.sv
rtl/stage/lgs_stage.sv
