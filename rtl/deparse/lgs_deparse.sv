`include "lgs_assert.svh"

module lgs_deparse
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  lgs_slot_t   slot_i,
    input  lgs_cfg_wr_t cfg_i,
    input  lgs_commit_t commit_i,
    output logic        commit_busy_o,

    output logic [NumPorts-1:0]               pay_req_o,
    output logic [NumPorts-1:0][BufAddrW-1:0] pay_addr_o,
    input  logic [NumPorts-1:0][BufBanks-1:0] pay_allow_i,
    input  logic [NumPorts-1:0]               pay_rvalid_i,
    input  logic [NumPorts-1:0][BufWordW-1:0] pay_rdata_i,
    output logic [NumPorts-1:0]               free_valid_o,
    output logic [NumPorts-1:0][  BufAddrW:0] free_blocks_o,
    output logic [NumPorts-1:0]               credit_return_o,

    output logic         [NumPorts-1:0][AxisDataW-1:0] tx_tdata_o,
    output logic         [NumPorts-1:0][AxisKeepW-1:0] tx_tkeep_o,
    output logic         [NumPorts-1:0]                tx_tlast_o,
    output lgs_tx_user_t [NumPorts-1:0]                tx_tuser_o,
    output logic         [NumPorts-1:0]                tx_tvalid_o,
    input  logic         [NumPorts-1:0]                tx_tready_i,

    output logic                            retire_valid_o,
    output logic                            retire_bank_o,
    output lgs_ctrl_rsp_t                   ctrl_rsp_o,
    output lgs_tx_drop_evt_t [NumPorts-1:0] drop_evt_o
);

  logic                [  CfgBanks-1:0][ImageBytes-1:0][HdrIdW-1:0] hdr_id;
  lgs_deparse_global_t [  CfgBanks-1:0]                             global_cfg;

  logic                                                             entry_valid;
  logic                [     PortW-1:0]                             entry_lane;
  lgs_lane_entry_t                                                  entry;

  logic                                                             frame_valid;
  logic                [     PortW-1:0]                             frame_lane;
  logic                [ImageBytes-1:0]                             frame_emit;
  logic                                                             ip_valid;
  lgs_csum_info_t                                                   ip_csum;
  logic                [CsumLevels-1:0][ImageBytes-1:0]             ip_mask;
  lgs_image_t                                                       ip_image;
  logic                                                             inner_valid;
  lgs_csum_info_t                                                   inner_csum;
  lgs_image_t                                                       inner_image;
  logic                                                             outer_valid;
  lgs_csum_info_t                                                   outer_csum;
  lgs_image_t                                                       outer_image;
  lgs_image_t                                                       done_image;
  lgs_csum_patch_t     [CsumLevels-1:0]                             ip_patch;
  logic                [CsumLevels-1:0][ImageBytes-1:0]             level_emit;
  lgs_region_req_t                                                  inner_region;
  lgs_l4_part_t                                                     inner_part;
  logic                                                             inner_sum_valid;
  logic                [          15:0]                             inner_sum;
  lgs_region_req_t                                                  outer_region;
  lgs_l4_part_t                                                     outer_part;
  logic                                                             outer_sum_valid;
  logic                [          15:0]                             outer_sum;

  logic                                                             gap_valid;
  logic                [     PortW-1:0]                             gap_lane;
  logic                [ImageBytes-1:0]                             gap_emit;
  logic                [ImageBytes-1:0][           7:0]             gap_shift;
  logic                                                             half_valid;
  logic                [     PortW-1:0]                             half_lane;
  logic                [ImageBytes-1:0]                             half_emit;
  lgs_image_t                                                       half_image;
  logic                [ImageBytes-1:0][           7:0]             half_shift;

  logic                                                             row_valid;
  logic                [     PortW-1:0]                             row_lane;
  logic                [   HdrRowW-1:0]                             row;

  // configuration banks
  lgs_deparse_cfg u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .commit_busy_o(commit_busy_o),
      .hdr_id_o     (hdr_id),
      .global_o     (global_cfg)
  );

  // slot decode and lane entries
  lgs_deparse_emit u_emit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kind_i     (slot_i.meta.kind),
      .epoch_i    (slot_i.meta.epoch),
      .hdr_valid_i(slot_i.meta.hdr_valid),
      .hdr_id_i   (hdr_id),
      .emit_o     (frame_emit)
  );

  lgs_deparse_build u_build (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot_i),
      .emit_i        (frame_emit),
      .global_i      (global_cfg),
      .entry_valid_o (entry_valid),
      .entry_lane_o  (entry_lane),
      .entry_o       (entry),
      .frame_valid_o (frame_valid),
      .frame_lane_o  (frame_lane),
      .csum_valid_o  (ip_valid),
      .csum_o        (ip_csum),
      .ip_mask_o     (ip_mask),
      .image_o       (ip_image),
      .retire_valid_o(retire_valid_o),
      .retire_bank_o (retire_bank_o),
      .ctrl_rsp_o    (ctrl_rsp_o)
  );

  // checksums: ipv4 headers, inner l4, outer l4
  lgs_deparse_ipv4 u_ipv4 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (ip_valid),
      .csum_i   (ip_csum),
      .ip_mask_i(ip_mask),
      .emit_i   (frame_emit),
      .image_i  (ip_image),
      .patch_o  (ip_patch)
  );

  lgs_deparse_ipsum u_ipsum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ip_valid),
      .csum_i (ip_csum),
      .image_i(ip_image),
      .emit_i (frame_emit),
      .patch_i(ip_patch),
      .valid_o(inner_valid),
      .csum_o (inner_csum),
      .image_o(inner_image),
      .emit_o (level_emit)
  );

  lgs_deparse_l4 u_inner_l4 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (inner_valid),
      .level_i (inner_csum[CsumInner]),
      .image_i (inner_image),
      .region_o(inner_region),
      .part_o  (inner_part)
  );

  lgs_deparse_region u_inner_region (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (inner_region),
      .image_i(inner_image),
      .emit_i (level_emit[CsumInner]),
      .valid_o(inner_sum_valid),
      .sum_o  (inner_sum)
  );

  lgs_deparse_csum #(
      .LEVEL(CsumInner)
  ) u_inner (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (inner_valid),
      .csum_i        (inner_csum),
      .image_i       (inner_image),
      .part_i        (inner_part),
      .region_valid_i(inner_sum_valid),
      .region_sum_i  (inner_sum),
      .valid_o       (outer_valid),
      .csum_o        (outer_csum),
      .image_o       (outer_image)
  );

  lgs_deparse_l4 u_outer_l4 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (outer_valid),
      .level_i (outer_csum[CsumOuter]),
      .image_i (outer_image),
      .region_o(outer_region),
      .part_o  (outer_part)
  );

  lgs_deparse_region u_outer_region (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (outer_region),
      .image_i(outer_image),
      .emit_i (level_emit[CsumOuter]),
      .valid_o(outer_sum_valid),
      .sum_o  (outer_sum)
  );

  lgs_deparse_csum #(
      .LEVEL(CsumOuter)
  ) u_outer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (outer_valid),
      .csum_i        (outer_csum),
      .image_i       (outer_image),
      .part_i        (outer_part),
      .region_valid_i(outer_sum_valid),
      .region_sum_i  (outer_sum),
      // the outer step ends the chain, so nothing reads its record
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o       (),
      .csum_o        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .image_o       (done_image)
  );

  // compaction into the header row
  lgs_deparse_gap u_gap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(frame_valid),
      .lane_i (frame_lane),
      .emit_i (frame_emit),
      .valid_o(gap_valid),
      .lane_o (gap_lane),
      .emit_o (gap_emit),
      .shift_o(gap_shift)
  );

  lgs_deparse_pack_low u_pack_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(gap_valid),
      .lane_i (gap_lane),
      .emit_i (gap_emit),
      .image_i(done_image),
      .shift_i(gap_shift),
      .valid_o(half_valid),
      .lane_o (half_lane),
      .emit_o (half_emit),
      .image_o(half_image),
      .shift_o(half_shift)
  );

  lgs_deparse_pack_high u_pack_high (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (half_valid),
      .lane_i     (half_lane),
      .emit_i     (half_emit),
      .image_i    (half_image),
      .shift_i    (half_shift),
      .row_valid_o(row_valid),
      .row_lane_o (row_lane),
      .row_o      (row)
  );

  // egress lanes
  for (genvar p = 0; p < NumPorts; p++) begin : g_lane
    lgs_deparse_lane #(
        .LANE    (p),
        .HDR_ROWS(lgs_lane_credits(NUM_STAGES))
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .entry_valid_i  (entry_valid && (entry_lane == PortW'(p))),
        .entry_i        (entry),
        .row_valid_i    (row_valid && (row_lane == PortW'(p))),
        .row_i          (row),
        .pay_req_o      (pay_req_o[p]),
        .pay_addr_o     (pay_addr_o[p]),
        .pay_allow_i    (pay_allow_i[p]),
        .pay_rvalid_i   (pay_rvalid_i[p]),
        .pay_rdata_i    (pay_rdata_i[p]),
        .free_valid_o   (free_valid_o[p]),
        .free_blocks_o  (free_blocks_o[p]),
        .credit_return_o(credit_return_o[p]),
        .tx_tdata_o     (tx_tdata_o[p]),
        .tx_tkeep_o     (tx_tkeep_o[p]),
        .tx_tlast_o     (tx_tlast_o[p]),
        .tx_tuser_o     (tx_tuser_o[p]),
        .tx_tvalid_o    (tx_tvalid_o[p]),
        .tx_tready_i    (tx_tready_i[p]),
        .drop_evt_o     (drop_evt_o[p])
    );
  end

  `LGS_ASSERT_KNOWN(SlotKindKnown_A, slot_i.meta.kind, clk_i, !rst_ni)
  `LGS_ASSERT(CtrlRspOne_A, (slot_i.meta.kind == SlotCtrl) |=> ctrl_rsp_o.valid, clk_i, !rst_ni)
  `LGS_ASSERT(EntryBeforeRow_A, entry_valid |-> ##(RowStage-EntryStage) row_valid, clk_i, !rst_ni)
  `LGS_ASSERT(ImageWithRow_A, outer_valid |-> ##(RowStage-CsumOuterStage+1) row_valid, clk_i,
              !rst_ni)

endmodule
