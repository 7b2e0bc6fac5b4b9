`include "lgs_assert.svh"

module lgs_parse_ctx
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       alloc_i,
    input  lgs_parse_admit_t                           admit_i,
    input  logic                                       win_ann_i,
    input  logic                                       win_we_i,
    input  logic                [   WordIdxW-1:0]      win_word_i,
    input  logic                [   BufWordW-1:0]      win_data_i,
    input  logic                                       apply_i,
    input  logic                                       last_i,
    input  lgs_parse_update_t                          apply_data_i,
    input  lgs_parse_write_t                           write_i,
    input  logic                                       free_i,
    output logic                                       active_o,
    output logic                                       done_o,
    output lgs_parse_ctx_view_t                        view_o,
    output logic                [WindowBytes-1:0][7:0] window_o,
    output logic                [      PortW-1:0]      port_o,
    output logic                [       SeqW-1:0]      seq_o,
    output lgs_parse_result_t                          result_o
);

  // control
  logic                              active;
  logic                              ready;
  lgs_parse_admit_t                  admit;
  logic             [   CursorW-1:0] limit;
  lgs_slot_kind_e                    kind;
  lgs_perr_e                         perr;
  lgs_policy_e                       policy;
  logic             [           8:0] payload_off;
  lgs_csum_info_t                    csum;
  logic             [NumHeaders-1:0] hdr_valid;

  lgs_parse_ctx_ctrl u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc_i),
      .admit_i      (admit_i),
      .win_ann_i    (win_ann_i),
      .apply_i      (apply_i),
      .last_i       (last_i),
      .apply_data_i (apply_data_i),
      .free_i       (free_i),
      .active_o     (active),
      .ready_o      (ready),
      .done_o       (done_o),
      .admit_o      (admit),
      .limit_o      (limit),
      .kind_o       (kind),
      .perr_o       (perr),
      .policy_o     (policy),
      .payload_off_o(payload_off),
      .csum_o       (csum),
      .hdr_valid_o  (hdr_valid)
  );

  // window, cut into byte lanes of the buffer word
  logic [BufWordBytes-1:0][7:0] win_data;

  assign win_data = win_data_i;

  for (genvar s = 0; s < CtxWinSlices; s++) begin : g_window
    logic [WindowWords-1:0][CtxWinLanes-1:0][7:0] lanes;

    lgs_parse_ctx_window u_window (
        .clk_i   (clk_i),
        .we_i    (win_we_i),
        .word_i  (win_word_i),
        .data_i  (win_data[s*CtxWinLanes+:CtxWinLanes]),
        .window_o(lanes)
    );

    for (genvar w = 0; w < WindowWords; w++) begin : g_word
      assign window_o[w*BufWordBytes+s*CtxWinLanes+:CtxWinLanes] = lanes[w];
    end
  end

  // phv bytes and enables, an h container's enable on both of its bytes
  logic [CtxPhvBytes-1:0]      phv_en;
  logic [CtxPhvBytes-1:0][7:0] phv_data;
  logic [CtxPhvBytes-1:0][7:0] phv;

  always_comb begin
    for (int k = 0; k < ImageBytes; k++) begin
      phv_en[k]   = write_i.img_en[k];
      phv_data[k] = write_i.img_data[k];
    end
    for (int i = 0; i < NumH; i++) begin
      phv_en[ImageBytes+2*i]     = write_i.h_en[i];
      phv_en[ImageBytes+2*i+1]   = write_i.h_en[i];
      phv_data[ImageBytes+2*i]   = write_i.h_data[i][15:8];
      phv_data[ImageBytes+2*i+1] = write_i.h_data[i][7:0];
    end
    for (int i = 0; i < NumB; i++) begin
      phv_en[ImageBytes+2*NumH+i]   = write_i.b_en[i];
      phv_data[ImageBytes+2*NumH+i] = write_i.b_data[i];
    end
  end

  for (genvar s = 0; s < CtxPhvSlices; s++) begin : g_phv
    lgs_parse_ctx_phv u_phv (
        .clk_i  (clk_i),
        .clear_i(alloc_i),
        .write_i(apply_i),
        .en_i   (phv_en[s*CtxPhvSliceBytes+:CtxPhvSliceBytes]),
        .data_i (phv_data[s*CtxPhvSliceBytes+:CtxPhvSliceBytes]),
        .phv_o  (phv[s*CtxPhvSliceBytes+:CtxPhvSliceBytes])
    );
  end

  // step view
  always_comb begin
    view_o.ready     = ready;
    view_o.port      = admit.port;
    view_o.seq       = admit.seq;
    view_o.limit     = limit;
    view_o.frame_len = admit.len;
  end

  assign active_o = active;
  assign port_o   = admit.port;
  assign seq_o    = admit.seq;

  // finished slot
  always_comb begin
    result_o             = '0;
    result_o.kind        = kind;
    result_o.epoch       = admit.epoch;
    result_o.port        = admit.port;
    result_o.policy      = policy;
    result_o.hdr_valid   = hdr_valid;
    result_o.perr        = perr;
    result_o.payload_off = payload_off;
    result_o.frame_len   = admit.len;
    result_o.buf_ptr     = admit.ptr;
    result_o.ts_ingress  = admit.ts_ingress;
    result_o.csum        = csum;
    for (int i = 0; i < NumW; i++) begin
      result_o.phv.w[i] = {phv[4*i], phv[4*i+1], phv[4*i+2], phv[4*i+3]};
    end
    for (int i = 0; i < NumH; i++) begin
      result_o.phv.h[i] = {phv[ImageBytes+2*i], phv[ImageBytes+2*i+1]};
    end
    for (int i = 0; i < NumB; i++) begin
      result_o.phv.b[i] = phv[ImageBytes+2*NumH+i];
    end
    result_o.phv.b[CntIngressPort]   = 8'(admit.port);
    result_o.phv.b[CntParseError]    = 8'(perr);
    result_o.phv.b[CntEgressPort]    = 8'(admit.port);
    result_o.phv.b[CntEgressQueue]   = '0;
    result_o.phv.b[CntEgressFlags]   = '0;
    result_o.phv.b[CntMirrorSession] = '0;
    result_o.phv.h[CntFrameLen]      = 16'(admit.len);
    result_o.phv.h[CntIngressTimeLo] = admit.ts_ingress[15:0];
    result_o.phv.h[CntIngressTimeHi] = admit.ts_ingress[31:16];
  end

  `LGS_ASSERT_NEVER(WindowIdle_A, (win_we_i || win_ann_i) && !active, clk_i, !rst_ni)
  `LGS_ASSERT(WordAnnounced_A, win_ann_i |=> win_we_i, clk_i, !rst_ni)

endmodule
