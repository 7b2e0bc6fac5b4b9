`include "lgs_assert.svh"

module lgs_tb
  import lgs_pkg::*;
#(
    parameter int unsigned NUM_STAGES   = NumStagesDefault,
    parameter int unsigned EXACT_DEPTH  = ExactDepthDefault,
    parameter int unsigned TCAM_ENTRIES = TcamEntriesDefault,
    parameter int unsigned SALU_DEPTH   = SaluDepthDefault
) (
    input logic clk,
    // the reset rules below sample rst_n on the clock as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic [AxisDataW-1:0] s0_axis_tdata,
    input  logic [AxisKeepW-1:0] s0_axis_tkeep,
    input  logic                 s0_axis_tlast,
    input  logic [          1:0] s0_axis_tuser,
    input  logic                 s0_axis_tvalid,
    output logic                 s0_axis_tready,

    input  logic [AxisDataW-1:0] s1_axis_tdata,
    input  logic [AxisKeepW-1:0] s1_axis_tkeep,
    input  logic                 s1_axis_tlast,
    input  logic [          1:0] s1_axis_tuser,
    input  logic                 s1_axis_tvalid,
    output logic                 s1_axis_tready,

    input  logic [AxisDataW-1:0] s2_axis_tdata,
    input  logic [AxisKeepW-1:0] s2_axis_tkeep,
    input  logic                 s2_axis_tlast,
    input  logic [          1:0] s2_axis_tuser,
    input  logic                 s2_axis_tvalid,
    output logic                 s2_axis_tready,

    input  logic [AxisDataW-1:0] s3_axis_tdata,
    input  logic [AxisKeepW-1:0] s3_axis_tkeep,
    input  logic                 s3_axis_tlast,
    input  logic [          1:0] s3_axis_tuser,
    input  logic                 s3_axis_tvalid,
    output logic                 s3_axis_tready,

    output logic [AxisDataW-1:0] m0_axis_tdata,
    output logic [AxisKeepW-1:0] m0_axis_tkeep,
    output logic                 m0_axis_tlast,
    output logic [  TxUserW-1:0] m0_axis_tuser,
    output logic                 m0_axis_tvalid,
    input  logic                 m0_axis_tready,

    output logic [AxisDataW-1:0] m1_axis_tdata,
    output logic [AxisKeepW-1:0] m1_axis_tkeep,
    output logic                 m1_axis_tlast,
    output logic [  TxUserW-1:0] m1_axis_tuser,
    output logic                 m1_axis_tvalid,
    input  logic                 m1_axis_tready,

    output logic [AxisDataW-1:0] m2_axis_tdata,
    output logic [AxisKeepW-1:0] m2_axis_tkeep,
    output logic                 m2_axis_tlast,
    output logic [  TxUserW-1:0] m2_axis_tuser,
    output logic                 m2_axis_tvalid,
    input  logic                 m2_axis_tready,

    output logic [AxisDataW-1:0] m3_axis_tdata,
    output logic [AxisKeepW-1:0] m3_axis_tkeep,
    output logic                 m3_axis_tlast,
    output logic [  TxUserW-1:0] m3_axis_tuser,
    output logic                 m3_axis_tvalid,
    input  logic                 m3_axis_tready,

    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic irq,

    // parser output, for the pipeline-order monitor
    output logic [          2:0] mon_kind,
    output logic [    PortW-1:0] mon_port,
    output logic                 mon_epoch,
    output logic [FrameLenW-1:0] mon_frame_len,
    output logic [    TimeW-1:0] mon_ts_pipe,
    output logic [    TimeW-1:0] mon_ts_ingress,
    output logic [   StageW-1:0] mon_ctrl_stage,
    output logic [          3:0] mon_ctrl_op,
    output logic [         15:0] mon_ctrl_index
);

  logic         [NumPorts-1:0][AxisDataW-1:0] rx_tdata;
  logic         [NumPorts-1:0][AxisKeepW-1:0] rx_tkeep;
  logic         [NumPorts-1:0]                rx_tlast;
  lgs_rx_user_t [NumPorts-1:0]                rx_tuser;
  logic         [NumPorts-1:0]                rx_tvalid;
  logic         [NumPorts-1:0]                rx_tready;
  logic         [NumPorts-1:0][AxisDataW-1:0] tx_tdata;
  logic         [NumPorts-1:0][AxisKeepW-1:0] tx_tkeep;
  logic         [NumPorts-1:0]                tx_tlast;
  lgs_tx_user_t [NumPorts-1:0]                tx_tuser;
  logic         [NumPorts-1:0]                tx_tvalid;
  logic         [NumPorts-1:0]                tx_tready;

  // per-port break-out
  assign rx_tdata[0] = s0_axis_tdata;
  assign rx_tkeep[0] = s0_axis_tkeep;
  assign rx_tlast[0] = s0_axis_tlast;
  assign rx_tuser[0] = s0_axis_tuser;
  assign rx_tvalid[0] = s0_axis_tvalid;
  assign s0_axis_tready = rx_tready[0];
  assign m0_axis_tdata = tx_tdata[0];
  assign m0_axis_tkeep = tx_tkeep[0];
  assign m0_axis_tlast = tx_tlast[0];
  assign m0_axis_tuser = tx_tuser[0];
  assign m0_axis_tvalid = tx_tvalid[0];
  assign tx_tready[0] = m0_axis_tready;

  assign rx_tdata[1] = s1_axis_tdata;
  assign rx_tkeep[1] = s1_axis_tkeep;
  assign rx_tlast[1] = s1_axis_tlast;
  assign rx_tuser[1] = s1_axis_tuser;
  assign rx_tvalid[1] = s1_axis_tvalid;
  assign s1_axis_tready = rx_tready[1];
  assign m1_axis_tdata = tx_tdata[1];
  assign m1_axis_tkeep = tx_tkeep[1];
  assign m1_axis_tlast = tx_tlast[1];
  assign m1_axis_tuser = tx_tuser[1];
  assign m1_axis_tvalid = tx_tvalid[1];
  assign tx_tready[1] = m1_axis_tready;

  assign rx_tdata[2] = s2_axis_tdata;
  assign rx_tkeep[2] = s2_axis_tkeep;
  assign rx_tlast[2] = s2_axis_tlast;
  assign rx_tuser[2] = s2_axis_tuser;
  assign rx_tvalid[2] = s2_axis_tvalid;
  assign s2_axis_tready = rx_tready[2];
  assign m2_axis_tdata = tx_tdata[2];
  assign m2_axis_tkeep = tx_tkeep[2];
  assign m2_axis_tlast = tx_tlast[2];
  assign m2_axis_tuser = tx_tuser[2];
  assign m2_axis_tvalid = tx_tvalid[2];
  assign tx_tready[2] = m2_axis_tready;

  assign rx_tdata[3] = s3_axis_tdata;
  assign rx_tkeep[3] = s3_axis_tkeep;
  assign rx_tlast[3] = s3_axis_tlast;
  assign rx_tuser[3] = s3_axis_tuser;
  assign rx_tvalid[3] = s3_axis_tvalid;
  assign s3_axis_tready = rx_tready[3];
  assign m3_axis_tdata = tx_tdata[3];
  assign m3_axis_tkeep = tx_tkeep[3];
  assign m3_axis_tlast = tx_tlast[3];
  assign m3_axis_tuser = tx_tuser[3];
  assign m3_axis_tvalid = tx_tvalid[3];
  assign tx_tready[3] = m3_axis_tready;
  lgs_top #(
      .NUM_STAGES  (NUM_STAGES),
      .EXACT_DEPTH (EXACT_DEPTH),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_top (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rx_tdata_i      (rx_tdata),
      .rx_tkeep_i      (rx_tkeep),
      .rx_tlast_i      (rx_tlast),
      .rx_tuser_i      (rx_tuser),
      .rx_tvalid_i     (rx_tvalid),
      .rx_tready_o     (rx_tready),
      .tx_tdata_o      (tx_tdata),
      .tx_tkeep_o      (tx_tkeep),
      .tx_tlast_o      (tx_tlast),
      .tx_tuser_o      (tx_tuser),
      .tx_tvalid_o     (tx_tvalid),
      .tx_tready_i     (tx_tready),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_awprot_i (s_axil_awprot),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_arprot_i (s_axil_arprot),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .irq_o           (irq)
  );

  // parser output taps

  assign mon_kind       = u_top.parse_slot.meta.kind;
  assign mon_port       = u_top.parse_slot.meta.port;
  assign mon_epoch      = u_top.parse_slot.meta.epoch;
  assign mon_frame_len  = u_top.parse_slot.meta.frame_len;
  assign mon_ts_pipe    = u_top.parse_slot.meta.ts_pipe;
  assign mon_ts_ingress = u_top.parse_slot.meta.ts_ingress;
  assign mon_ctrl_stage = u_top.parse_slot.meta.ctrl.stage;
  assign mon_ctrl_op    = u_top.parse_slot.meta.ctrl.op;
  assign mon_ctrl_index = u_top.parse_slot.meta.ctrl.index;

  // egress stream rules
  logic [NumPorts-1:0] tx_open_q;
  lgs_tx_user_t [NumPorts-1:0] tx_user_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_tx_check
    logic accept;
    logic keep_contiguous;

    assign accept = tx_tvalid[p] && tx_tready[p];
    assign keep_contiguous = (tx_tkeep[p] != '0) && ((tx_tkeep[p] & (tx_tkeep[p] + 1'b1)) == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_open_q[p] <= 1'b0;
        tx_user_q[p] <= '0;
      end else if (accept) begin
        tx_open_q[p] <= !tx_tlast[p];
        if (!tx_open_q[p]) tx_user_q[p] <= tx_tuser[p];
      end
    end

    `LGS_ASSERT_KNOWN(TxValidKnown_A, tx_tvalid[p], clk, !rst_n)
    `LGS_ASSERT(TxPayloadKnown_A,
                tx_tvalid[p] |-> !$isunknown({tx_tdata[p], tx_tkeep[p], tx_tlast[p], tx_tuser[p]}),
                clk, !rst_n)
    `LGS_ASSERT(TxValidHeld_A, tx_tvalid[p] && !tx_tready[p] |=> tx_tvalid[p], clk, !rst_n)
    `LGS_ASSERT(TxPayloadStable_A,
                tx_tvalid[p] && !tx_tready[p] |=> $stable(
                    tx_tdata[p]
                ) && $stable(
                    tx_tkeep[p]
                ) && $stable(
                    tx_tlast[p]
                ) && $stable(
                    tx_tuser[p]
                ),
                clk, !rst_n)
    `LGS_ASSERT(TxKeepFull_A, tx_tvalid[p] && !tx_tlast[p] |-> tx_tkeep[p] == '1, clk, !rst_n)
    `LGS_ASSERT(TxKeepLast_A, tx_tvalid[p] && tx_tlast[p] |-> keep_contiguous, clk, !rst_n)
    `LGS_ASSERT(TxSofFirst_A, tx_tvalid[p] && !tx_open_q[p] |-> tx_tuser[p].sof, clk, !rst_n)
    `LGS_ASSERT(TxSofOnlyFirst_A, tx_tvalid[p] && tx_open_q[p] |-> !tx_tuser[p].sof, clk, !rst_n)
    `LGS_ASSERT(
        TxUserConstant_A,
        tx_tvalid[p] && tx_open_q[p] |-> tx_tuser[p][TxUserW-1:1] == tx_user_q[p][TxUserW-1:1], clk,
        !rst_n)
    `LGS_ASSERT(TxReservedZero_A, tx_tvalid[p] |-> tx_tuser[p].reserved == '0, clk, !rst_n)
    `LGS_ASSERT(TxLaneMatch_A, tx_tvalid[p] |-> tx_tuser[p].ingress_port == PortW'(p), clk, !rst_n)
    `LGS_ASSERT(TxDropNeedsMirror_A, tx_tvalid[p] && tx_tuser[p].drop |-> tx_tuser[p].mirror, clk,
                !rst_n)
  end

  // axi4-lite slave rules
  `LGS_ASSERT_KNOWN(AxilValidKnown_A, {s_axil_awready, s_axil_wready, s_axil_arready,
                                       s_axil_bvalid, s_axil_rvalid}, clk, !rst_n)
  `LGS_ASSERT(AxilBHeld_A, s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable
                           (s_axil_bresp), clk, !rst_n)
  `LGS_ASSERT(AxilRHeld_A, s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable
                           (s_axil_rdata) && $stable(s_axil_rresp), clk, !rst_n)
  `LGS_ASSERT(AxilRespKnown_A, (s_axil_bvalid |-> !$isunknown(s_axil_bresp)
                               ) and(s_axil_rvalid |-> !$isunknown({s_axil_rdata, s_axil_rresp})),
              clk, !rst_n)

  // nothing is accepted while the block is held in reset
  `LGS_ASSERT(ResetNoReady_A,
              !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && rx_tready == '0,
              clk, 1'b0)
  `LGS_ASSERT(ResetNoResponse_A, !rst_n |-> !s_axil_bvalid && !s_axil_rvalid && tx_tvalid == '0,
              clk, 1'b0)

endmodule
