`include "lgs_assert.svh"

module lgs_ctrl
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES   = NumStagesDefault,
    parameter int unsigned EXACT_DEPTH  = ExactDepthDefault,
    parameter int unsigned TCAM_ENTRIES = TcamEntriesDefault,
    parameter int unsigned SALU_DEPTH   = SaluDepthDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [  AxilDataW-1:0] s_axil_wdata_i,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    output logic [            1:0] s_axil_bresp_o,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    input  logic [  AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    output logic [  AxilDataW-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,

    output logic irq_o,

    input  logic init_done_i,
    output logic ready_o,

    output lgs_cfg_wr_t cfg_o,
    output lgs_commit_t commit_o,
    input  logic        commit_busy_i,
    output logic        epoch_bank_o,
    input  logic        admit_valid_i,
    input  logic        admit_bank_i,
    input  logic        retire_valid_i,
    input  logic        retire_bank_i,

    output logic          ctrl_req_valid_o,
    output lgs_ctrl_req_t ctrl_req_o,
    input  logic          ctrl_req_ready_i,
    input  lgs_ctrl_rsp_t ctrl_rsp_i,

    output logic         [NUM_STAGES-1:0] tbl_req_valid_o,
    output lgs_tbl_req_t                  tbl_req_o,
    input  logic         [NUM_STAGES-1:0] tbl_req_ready_i,
    input  lgs_tbl_rsp_t [NUM_STAGES-1:0] tbl_rsp_i,

    input lgs_rx_drop_evt_t [  NumPorts-1:0] rx_drop_evt_i,
    input lgs_perr_evt_t                     perr_evt_i,
    input lgs_tx_drop_evt_t [  NumPorts-1:0] tx_drop_evt_i,
    input lgs_ecc_sum_t     [NUM_STAGES-1:0] ecc_sum_i
);

  logic                                               cmd_push;
  logic           [         DescW-1:0]                cmd_desc;
  logic                                               cmd_full;
  logic           [$clog2(CmdDepth):0]                cmd_count;

  logic                                               rsp_push;
  lgs_rsp_entry_t                                     rsp_entry;
  logic                                               rsp_full;

  logic                                               engine_busy;
  logic                                               commit_active;
  logic           [        EpochW-1:0]                epoch;
  logic           [               1:0][InflightW-1:0] inflight;

  logic           [ScrubIntervalW-1:0]                scrub_interval;
  logic                                               scrub_restart;
  logic           [   ScrubIndexW-1:0]                scrub_index;

  // registers, response fifo and counters
  lgs_ctrl_host #(
      .NUM_STAGES  (NUM_STAGES),
      .EXACT_DEPTH (EXACT_DEPTH),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_host (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .irq_o           (irq_o),
      .init_done_i     (init_done_i),
      .ready_o         (ready_o),
      .cmd_push_o      (cmd_push),
      .cmd_desc_o      (cmd_desc),
      .cmd_full_i      (cmd_full),
      .cmd_count_i     (cmd_count),
      .rsp_push_i      (rsp_push),
      .rsp_entry_i     (rsp_entry),
      .rsp_full_o      (rsp_full),
      .epoch_i         (epoch),
      .commit_active_i (commit_active),
      .engine_busy_i   (engine_busy),
      .inflight_i      (inflight),
      .scrub_interval_o(scrub_interval),
      .scrub_restart_o (scrub_restart),
      .scrub_index_i   (scrub_index),
      .rx_drop_evt_i   (rx_drop_evt_i),
      .perr_evt_i      (perr_evt_i),
      .tx_drop_evt_i   (tx_drop_evt_i),
      .ecc_sum_i       (ecc_sum_i)
  );

  // command fifo and engine, commit and slots
  lgs_ctrl_engine #(
      .NUM_STAGES  (NUM_STAGES),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_push_i      (cmd_push),
      .cmd_desc_i      (cmd_desc),
      .cmd_full_o      (cmd_full),
      .cmd_count_o     (cmd_count),
      .rsp_full_i      (rsp_full),
      .rsp_push_o      (rsp_push),
      .rsp_entry_o     (rsp_entry),
      .busy_o          (engine_busy),
      .epoch_o         (epoch),
      .commit_active_o (commit_active),
      .inflight_o      (inflight),
      .scrub_interval_i(scrub_interval),
      .scrub_restart_i (scrub_restart),
      .scrub_index_o   (scrub_index),
      .cfg_o           (cfg_o),
      .commit_o        (commit_o),
      .commit_busy_i   (commit_busy_i),
      .epoch_bank_o    (epoch_bank_o),
      .admit_valid_i   (admit_valid_i),
      .admit_bank_i    (admit_bank_i),
      .retire_valid_i  (retire_valid_i),
      .retire_bank_i   (retire_bank_i),
      .ctrl_req_valid_o(ctrl_req_valid_o),
      .ctrl_req_o      (ctrl_req_o),
      .ctrl_req_ready_i(ctrl_req_ready_i),
      .ctrl_rsp_i      (ctrl_rsp_i),
      .tbl_req_valid_o (tbl_req_valid_o),
      .tbl_req_o       (tbl_req_o),
      .tbl_req_ready_i (tbl_req_ready_i),
      .tbl_rsp_i       (tbl_rsp_i)
  );

`ifndef SYNTHESIS
  // one command control slot in flight, counted from handshake to response
  logic ctrl_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_outstanding_q <= 1'b0;
    end else if (ctrl_req_valid_o && ctrl_req_ready_i && !ctrl_req_o.scrub) begin
      ctrl_outstanding_q <= 1'b1;
    end else if (ctrl_rsp_i.valid) begin
      ctrl_outstanding_q <= 1'b0;
    end
  end

  `LGS_ASSERT_NEVER(SecondCtrlSlot_A,
                    ctrl_outstanding_q && ctrl_req_valid_o && ctrl_req_ready_i && !ctrl_req_o.scrub,
                    clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(CtrlRspUnasked_A, ctrl_rsp_i.valid && !ctrl_outstanding_q, clk_i, !rst_ni)
`endif
  `LGS_ASSERT_NEVER(TableBeforeReady_A, |tbl_req_valid_o && !ready_o, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(SlotBeforeReady_A, ctrl_req_valid_o && !ready_o, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(CfgBeforeReady_A, cfg_o.valid && !ready_o, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(StageRange_A, NUM_STAGES >= 1 && NUM_STAGES <= MaxStages)
  `LGS_ASSERT_INIT(ScrubIndexCoversArrays_A, (1 << ScrubIndexW) >= SALU_DEPTH)

endmodule
