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

  logic ready_q;

  logic wr_valid;
  logic [AxilAddrW-1:0] wr_addr;
  logic [AxilDataW-1:0] wr_data;
  lgs_axi_resp_e wr_resp;
  logic rd_valid;
  logic [AxilAddrW-1:0] rd_addr;
  logic rd_data_valid;
  logic [AxilDataW-1:0] rd_data;
  lgs_axi_resp_e rd_resp;

  logic cmd_push;
  logic [DescW-1:0] cmd_wdata;
  logic cmd_full;
  logic cmd_empty;
  logic cmd_pop;
  logic [DescW-1:0] cmd_rdata;
  logic [$clog2(CmdDepth):0] cmd_count;

  logic rsp_push;
  lgs_rsp_entry_t rsp_wdata;
  logic rsp_full;
  logic rsp_empty;
  logic rsp_pop;
  lgs_rsp_entry_t rsp_head;
  logic [$clog2(RspDepth):0] rsp_count;

  logic engine_busy;
  logic commit_start;
  logic commit_done;
  logic commit_active;
  logic [EpochW-1:0] epoch;
  logic [1:0][InflightW-1:0] inflight;

  logic slot_valid;
  lgs_ctrl_req_t slot_req;
  logic slot_ready;

  logic [ScrubIntervalW-1:0] scrub_interval;
  logic scrub_restart;
  logic [ScrubIndexW-1:0] scrub_index;

  logic stats_wr_hit;
  logic stats_clear;
  logic stats_rd_hit;
  logic [AxilDataW-1:0] stats_rd_data;
  logic dbe_evt;

  // protection and byte strobes carry no meaning here
  logic unused_axil;
  assign unused_axil = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_wstrb_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= init_done_i;
    end
  end

  assign ready_o = ready_q;

  // register access
  lgs_ctrl_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (ready_q),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_resp_i       (wr_resp),
      .rd_valid_o      (rd_valid),
      .rd_addr_o       (rd_addr),
      .rd_valid_i      (rd_data_valid),
      .rd_data_i       (rd_data),
      .rd_resp_i       (rd_resp)
  );

  lgs_ctrl_regs #(
      .NUM_STAGES  (NUM_STAGES),
      .EXACT_DEPTH (EXACT_DEPTH),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (ready_q),
      .wr_valid_i      (wr_valid),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .wr_resp_o       (wr_resp),
      .rd_valid_i      (rd_valid),
      .rd_addr_i       (rd_addr),
      .rd_valid_o      (rd_data_valid),
      .rd_data_o       (rd_data),
      .rd_resp_o       (rd_resp),
      .cmd_push_o      (cmd_push),
      .cmd_desc_o      (cmd_wdata),
      .cmd_full_i      (cmd_full),
      .cmd_count_i     (cmd_count),
      .rsp_pop_o       (rsp_pop),
      .rsp_head_i      (rsp_head),
      .rsp_empty_i     (rsp_empty),
      .rsp_count_i     (rsp_count),
      .epoch_i         (epoch),
      .commit_active_i (commit_active),
      .engine_busy_i   (engine_busy),
      .inflight_i      (inflight),
      .scrub_interval_o(scrub_interval),
      .scrub_restart_o (scrub_restart),
      .scrub_index_i   (scrub_index),
      .stats_wr_hit_i  (stats_wr_hit),
      .stats_clear_o   (stats_clear),
      .stats_rd_hit_i  (stats_rd_hit),
      .stats_rd_data_i (stats_rd_data),
      .dbe_evt_i       (dbe_evt),
      .irq_o           (irq_o)
  );

  // command and response fifos
  lgs_fifo #(
      .WIDTH(DescW),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cmd_push),
      .wdata_i(cmd_wdata),
      .full_o (cmd_full),
      .pop_i  (cmd_pop),
      .rdata_o(cmd_rdata),
      .empty_o(cmd_empty),
      .count_o(cmd_count)
  );

  lgs_fifo #(
      .WIDTH(RspEntryW),
      .DEPTH(RspDepth)
  ) u_rsp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_push),
      .wdata_i(rsp_wdata),
      .full_o (rsp_full),
      .pop_i  (rsp_pop),
      .rdata_o(rsp_head),
      .empty_o(rsp_empty),
      .count_o(rsp_count)
  );

  // command engine
  lgs_ctrl_cmd #(
      .NUM_STAGES  (NUM_STAGES),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (!cmd_empty),
      .cmd_desc_i     (cmd_rdata),
      .cmd_pop_o      (cmd_pop),
      .rsp_full_i     (rsp_full),
      .rsp_push_o     (rsp_push),
      .rsp_entry_o    (rsp_wdata),
      .busy_o         (engine_busy),
      .cfg_o          (cfg_o),
      .commit_start_o (commit_start),
      .commit_done_i  (commit_done),
      .commit_active_i(commit_active),
      .epoch_i        (epoch),
      .slot_valid_o   (slot_valid),
      .slot_req_o     (slot_req),
      .slot_ready_i   (slot_ready),
      .ctrl_rsp_i     (ctrl_rsp_i),
      .tbl_req_valid_o(tbl_req_valid_o),
      .tbl_req_o      (tbl_req_o),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  lgs_ctrl_commit u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (commit_start),
      .done_o        (commit_done),
      .epoch_o       (epoch),
      .active_o      (commit_active),
      .commit_o      (commit_o),
      .commit_busy_i (commit_busy_i),
      .epoch_bank_o  (epoch_bank_o),
      .admit_valid_i (admit_valid_i),
      .admit_bank_i  (admit_bank_i),
      .retire_valid_i(retire_valid_i),
      .retire_bank_i (retire_bank_i),
      .inflight_o    (inflight)
  );

  // control and scrub slots
  lgs_ctrl_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interval_i      (scrub_interval),
      .restart_i       (scrub_restart),
      .index_o         (scrub_index),
      .cmd_valid_i     (slot_valid),
      .cmd_req_i       (slot_req),
      .cmd_ready_o     (slot_ready),
      .ctrl_req_valid_o(ctrl_req_valid_o),
      .ctrl_req_o      (ctrl_req_o),
      .ctrl_req_ready_i(ctrl_req_ready_i)
  );

  // counters
  lgs_ctrl_stats #(
      .NUM_STAGES(NUM_STAGES)
  ) u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rx_drop_evt_i(rx_drop_evt_i),
      .perr_evt_i   (perr_evt_i),
      .tx_drop_evt_i(tx_drop_evt_i),
      .ecc_sum_i    (ecc_sum_i),
      .wr_addr_i    (wr_addr),
      .wr_hit_o     (stats_wr_hit),
      .clear_i      (stats_clear),
      .rd_valid_i   (rd_valid),
      .rd_addr_i    (rd_addr),
      .rd_hit_o     (stats_rd_hit),
      .rd_data_o    (stats_rd_data),
      .dbe_evt_o    (dbe_evt)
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
  `LGS_ASSERT_NEVER(TableBeforeReady_A, |tbl_req_valid_o && !ready_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(SlotBeforeReady_A, ctrl_req_valid_o && !ready_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(CfgBeforeReady_A, cfg_o.valid && !ready_q, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(IrqKnown_A, irq_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(ReadyKnown_A, ready_o, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(StageRange_A, NUM_STAGES >= 1 && NUM_STAGES <= MaxStages)
  `LGS_ASSERT_INIT(ScrubIndexCoversArrays_A, (1 << ScrubIndexW) >= SALU_DEPTH)

endmodule
