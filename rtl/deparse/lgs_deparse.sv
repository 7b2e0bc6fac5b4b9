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

  logic                [ImageBytes-1:0][HdrIdW-1:0] hdr_id;
  lgs_deparse_global_t                              global_cfg;
  logic                                             entry_valid;
  logic                [     PortW-1:0]             entry_lane;
  lgs_lane_entry_t                                  entry;
  logic                                             row_valid;
  logic                [     PortW-1:0]             row_lane;
  logic                [   HdrRowW-1:0]             row;

  lgs_deparse_cfg u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .commit_busy_o(commit_busy_o),
      .epoch_i      (slot_i.meta.epoch),
      .hdr_id_o     (hdr_id),
      .global_o     (global_cfg)
  );

  lgs_deparse_build u_build (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot_i),
      .hdr_id_i      (hdr_id),
      .global_i      (global_cfg),
      .entry_valid_o (entry_valid),
      .entry_lane_o  (entry_lane),
      .entry_o       (entry),
      .row_valid_o   (row_valid),
      .row_lane_o    (row_lane),
      .row_o         (row),
      .retire_valid_o(retire_valid_o),
      .retire_bank_o (retire_bank_o),
      .ctrl_rsp_o    (ctrl_rsp_o)
  );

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

endmodule
