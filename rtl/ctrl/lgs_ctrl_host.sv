`include "lgs_assert.svh"

module lgs_ctrl_host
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

    output logic                      cmd_push_o,
    output logic [         DescW-1:0] cmd_desc_o,
    input  logic                      cmd_full_i,
    input  logic [$clog2(CmdDepth):0] cmd_count_i,

    input  logic           rsp_push_i,
    input  lgs_rsp_entry_t rsp_entry_i,
    output logic           rsp_full_o,

    input logic [EpochW-1:0]                epoch_i,
    input logic                             commit_active_i,
    input logic                             engine_busy_i,
    input logic [       1:0][InflightW-1:0] inflight_i,

    output logic [ScrubIntervalW-1:0] scrub_interval_o,
    output logic                      scrub_restart_o,
    input  logic [   ScrubIndexW-1:0] scrub_index_i,

    input lgs_rx_drop_evt_t [  NumPorts-1:0] rx_drop_evt_i,
    input lgs_perr_evt_t                     perr_evt_i,
    input lgs_tx_drop_evt_t [  NumPorts-1:0] tx_drop_evt_i,
    input lgs_ecc_sum_t     [NUM_STAGES-1:0] ecc_sum_i
);

  logic                                ready_q;

  logic                                wr_valid;
  logic           [     AxilAddrW-1:0] wr_addr;
  logic           [     AxilDataW-1:0] wr_data;
  lgs_axi_resp_e                       wr_resp;
  logic                                rd_valid;
  logic           [     AxilAddrW-1:0] rd_addr;
  logic                                rd_data_valid;
  logic           [     AxilDataW-1:0] rd_data;
  lgs_axi_resp_e                       rd_resp;

  logic                                rsp_empty;
  logic                                rsp_pop;
  lgs_rsp_entry_t                      rsp_head;
  logic           [$clog2(RspDepth):0] rsp_count;

  logic                                stats_wr_hit;
  logic                                stats_clear;
  logic                                stats_rd_hit;
  logic           [     AxilDataW-1:0] stats_rd_data;
  logic                                dbe_evt;

  // protection and byte strobes carry no meaning here
  logic                                unused_axil;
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
      .cmd_push_o      (cmd_push_o),
      .cmd_desc_o      (cmd_desc_o),
      .cmd_full_i      (cmd_full_i),
      .cmd_count_i     (cmd_count_i),
      .rsp_pop_o       (rsp_pop),
      .rsp_head_i      (rsp_head),
      .rsp_empty_i     (rsp_empty),
      .rsp_count_i     (rsp_count),
      .epoch_i         (epoch_i),
      .commit_active_i (commit_active_i),
      .engine_busy_i   (engine_busy_i),
      .inflight_i      (inflight_i),
      .scrub_interval_o(scrub_interval_o),
      .scrub_restart_o (scrub_restart_o),
      .scrub_index_i   (scrub_index_i),
      .stats_wr_hit_i  (stats_wr_hit),
      .stats_clear_o   (stats_clear),
      .stats_rd_hit_i  (stats_rd_hit),
      .stats_rd_data_i (stats_rd_data),
      .dbe_evt_i       (dbe_evt),
      .irq_o           (irq_o)
  );

  // response fifo
  lgs_fifo #(
      .WIDTH(RspEntryW),
      .DEPTH(RspDepth)
  ) u_rsp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_push_i),
      .wdata_i(rsp_entry_i),
      .full_o (rsp_full_o),
      .pop_i  (rsp_pop),
      .rdata_o(rsp_head),
      .empty_o(rsp_empty),
      .count_o(rsp_count)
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

  `LGS_ASSERT_KNOWN(IrqKnown_A, irq_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(ReadyKnown_A, ready_o, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(RspPushFull_A, rsp_push_i && rsp_full_o, clk_i, !rst_ni)

endmodule
