`include "lgs_assert.svh"

module lgs_cntmtr
  import lgs_pkg::*;
  import lgs_cntmtr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 req_valid_i,
    input  logic                 cnt_en_i,
    input  logic [CntIndexW-1:0] cnt_index_i,
    input  logic [CntBytesW-1:0] bytes_i,
    input  logic                 mtr_en_i,
    input  logic [MtrIndexW-1:0] mtr_index_i,
    input  logic [          1:0] color_in_i,
    input  logic [    TimeW-1:0] time_i,
    output logic                 color_valid_o,
    output logic [          1:0] color_o,

    input  logic                           ctl_valid_i,
    input  lgs_ctrl_op_e                   ctl_op_i,
    // indices wrap at each ram depth
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [           15:0] ctl_index_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           ctl_clear_i,
    input  logic         [    MtrCfgW-1:0] ctl_wdata_i,
    output logic                           ctl_rvalid_o,
    output logic         [CtrlResultW-1:0] ctl_rdata_o,
    output lgs_status_e                    ctl_status_o,

    output lgs_ecc_evt_t cnt_ecc_evt_o,
    output lgs_ecc_evt_t mtr_ecc_evt_o,
    output logic         init_done_o
);

  localparam int unsigned CntDelay = CntMtrLatency - 3;

  // initialization sweep over both rams
  logic                 init_done_q;
  logic [CntIndexW-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q   <= 1'b0;
      sweep_index_q <= '0;
    end else if (!init_done_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == CntIndexW'(NumCounters - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // request decode
  logic        ctl_scrub;
  logic        cnt_valid;
  lgs_cnt_op_e cnt_op;
  logic        mtr_valid;
  lgs_mtr_op_e mtr_op;

  assign ctl_scrub = ctl_valid_i && (ctl_op_i == CtrlScrub);

  always_comb begin
    cnt_valid = req_valid_i && cnt_en_i;
    cnt_op    = CntOpPkt;
    mtr_valid = req_valid_i && mtr_en_i;
    mtr_op    = MtrOpPkt;
    if (ctl_valid_i) begin
      cnt_valid = ctl_scrub || (ctl_op_i == CtrlCntRead);
      cnt_op    = ctl_scrub ? CntOpScrub : CntOpRead;
      mtr_valid = ctl_scrub || (ctl_op_i == CtrlMeterCfg) || (ctl_op_i == CtrlMeterRead);
      case (ctl_op_i)
        CtrlMeterCfg:  mtr_op = MtrOpCfg;
        CtrlMeterRead: mtr_op = MtrOpRead;
        default:       mtr_op = MtrOpScrub;
      endcase
    end
  end

  // counters
  logic          cnt_res_valid;
  lgs_cnt_pair_t cnt_res_pair;
  logic          cnt_res_dbe;
  lgs_ecc_evt_t  cnt_evt;

  lgs_cntmtr_cnt u_cnt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sweep_i      (!init_done_q),
      .sweep_index_i(sweep_index_q),
      .op_valid_i   (cnt_valid),
      .op_i         (cnt_op),
      .index_i      (ctl_valid_i ? ctl_index_i[CntIndexW-1:0] : cnt_index_i),
      .bytes_i      (bytes_i),
      .clear_i      (ctl_clear_i),
      .res_valid_o  (cnt_res_valid),
      .res_pair_o   (cnt_res_pair),
      .res_dbe_o    (cnt_res_dbe),
      .evt_o        (cnt_evt)
  );

  // meters
  logic                     mtr_res_valid;
  lgs_mtr_op_e              mtr_res_op;
  lgs_color_e               mtr_res_color;
  logic         [1:0][31:0] mtr_res_levels;
  logic                     mtr_res_dbe;
  lgs_ecc_evt_t             mtr_evt;

  lgs_cntmtr_mtr u_mtr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sweep_i      (!init_done_q),
      .sweep_index_i(sweep_index_q[MtrIndexW-1:0]),
      .op_valid_i   (mtr_valid),
      .op_i         (mtr_op),
      .index_i      (ctl_valid_i ? ctl_index_i[MtrIndexW-1:0] : mtr_index_i),
      .bytes_i      (bytes_i),
      .color_in_i   (color_in_i),
      .time_i       (time_i),
      .cfg_i        (ctl_wdata_i),
      .res_valid_o  (mtr_res_valid),
      .res_op_o     (mtr_res_op),
      .res_color_o  (mtr_res_color),
      .res_levels_o (mtr_res_levels),
      .res_dbe_o    (mtr_res_dbe),
      .evt_o        (mtr_evt)
  );

  // counter results wait for the meter
  lgs_cnt_pair_t [     CntDelay-1:0] cnt_pair_q;
  logic          [     CntDelay-1:0] cnt_dbe_q;
  logic          [CntMtrLatency-1:0] ctl_valid_q;
  lgs_ctrl_op_e  [CntMtrLatency-1:0] ctl_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_pair_q  <= '0;
      cnt_dbe_q   <= '0;
      ctl_valid_q <= '0;
      ctl_op_q    <= '{default: CtrlNop};
    end else begin
      cnt_pair_q  <= {cnt_pair_q[CntDelay-2:0], cnt_res_valid ? cnt_res_pair : '0};
      cnt_dbe_q   <= {cnt_dbe_q[CntDelay-2:0], cnt_res_valid && cnt_res_dbe};
      ctl_valid_q <= {ctl_valid_q[CntMtrLatency-2:0], ctl_valid_i};
      ctl_op_q    <= {ctl_op_q[CntMtrLatency-2:0], ctl_op_i};
    end
  end

  // results
  lgs_cnt_pair_t cnt_pair;
  logic          ctl_dbe;

  assign cnt_pair = cnt_pair_q[CntDelay-1];

  always_comb begin
    ctl_rdata_o = '0;
    ctl_dbe     = 1'b0;
    case (ctl_op_q[CntMtrLatency-1])
      CtrlCntRead: begin
        ctl_rdata_o = {cnt_pair.hi.bytes, cnt_pair.lo.bytes, cnt_pair.hi.pkts, cnt_pair.lo.pkts};
        ctl_dbe     = cnt_dbe_q[CntDelay-1];
      end
      CtrlMeterRead: begin
        ctl_rdata_o = mtr_res_dbe ? '0 : CtrlResultW'(mtr_res_levels);
        ctl_dbe     = mtr_res_dbe;
      end
      CtrlMeterCfg: ctl_dbe = mtr_res_dbe;
      default:      ctl_dbe = mtr_res_dbe || cnt_dbe_q[CntDelay-1];
    endcase
  end

  assign ctl_rvalid_o  = ctl_valid_q[CntMtrLatency-1];
  assign ctl_status_o  = ctl_dbe ? StEccError : StOk;
  assign color_valid_o = mtr_res_valid && (mtr_res_op == MtrOpPkt);
  assign color_o       = (mtr_res_valid && mtr_res_dbe) ? ColorRed : mtr_res_color;

  // each ram reports on its own port
  assign cnt_ecc_evt_o = cnt_evt;
  assign mtr_ecc_evt_o = mtr_evt;

  // assertions
`ifndef SYNTHESIS
  logic [CntMtrLatency-1:0] mtr_hist_q;
  logic [CntMtrLatency-1:0] ctl_hist_q;
  logic [              2:0] cnt_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtr_hist_q <= '0;
      ctl_hist_q <= '0;
      cnt_hist_q <= '0;
    end else begin
      mtr_hist_q <= {mtr_hist_q[CntMtrLatency-2:0], req_valid_i && mtr_en_i};
      ctl_hist_q <= {ctl_hist_q[CntMtrLatency-2:0], ctl_valid_i};
      cnt_hist_q <= {cnt_hist_q[1:0], cnt_valid};
    end
  end
`endif

  `LGS_ASSERT_NEVER(ReqCtlExclusive_A, req_valid_i && ctl_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ReqBeforeInit_A, (req_valid_i || ctl_valid_i) && !init_done_q, clk_i, !rst_ni)
  `LGS_ASSERT(CtlOpKnown_A,
              ctl_valid_i |-> ctl_op_i inside {CtrlCntRead, CtrlMeterCfg, CtrlMeterRead, CtrlScrub},
              clk_i, !rst_ni)
  `LGS_ASSERT(ColorLatency_A, color_valid_o == mtr_hist_q[CntMtrLatency-1], clk_i, !rst_ni)
  `LGS_ASSERT(CtlLatency_A, ctl_rvalid_o == ctl_hist_q[CntMtrLatency-1], clk_i, !rst_ni)
  `LGS_ASSERT(CntResultAligned_A, cnt_res_valid == cnt_hist_q[2], clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(ColorValidKnown_A, color_valid_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(CtlValidKnown_A, ctl_rvalid_o, clk_i, !rst_ni)

endmodule
