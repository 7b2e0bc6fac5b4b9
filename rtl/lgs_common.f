rtl/pkg/lgs_pkg.sv
rtl/common/lgs_ram_sp.sv
rtl/common/lgs_ram_1r1w.sv
rtl/common/lgs_ram_dp.sv
rtl/common/lgs_fifo.sv
rtl/common/lgs_secded_enc.sv
rtl/common/lgs_secded_dec.sv
rtl/common/lgs_onehot_mux.sv
rtl/common/lgs_crc32.sv
rtl/common/lgs_csum_region.sv
rtl/common/lgs_rr_arb.sv
rtl/common/lgs_rst_sync.sv
rtl/common/lgs_rst_stage.sv
