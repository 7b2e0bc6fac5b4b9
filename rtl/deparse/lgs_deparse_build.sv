`include "lgs_assert.svh"

module lgs_deparse_build
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input lgs_slot_t                            slot_i,
    input logic                [ImageBytes-1:0] emit_i,
    input lgs_deparse_global_t [  CfgBanks-1:0] global_i,

    output logic                        entry_valid_o,
    output logic            [PortW-1:0] entry_lane_o,
    output lgs_lane_entry_t             entry_o,

    output logic                                            frame_valid_o,
    output logic           [     PortW-1:0]                 frame_lane_o,
    output logic                                            csum_valid_o,
    output lgs_csum_info_t                                  csum_o,
    output logic           [CsumLevels-1:0][ImageBytes-1:0] ip_mask_o,
    output lgs_image_t                                      image_o,

    output logic          retire_valid_o,
    output logic          retire_bank_o,
    output lgs_ctrl_rsp_t ctrl_rsp_o
);

  localparam int unsigned Groups = ImageBytes / GroupBytes;
  localparam int unsigned OffW = 9;
  localparam int unsigned HalfW = 11;

  // slot decode
  lgs_image_t          image;
  lgs_deparse_global_t global_cfg;
  logic                is_frame;
  logic                is_pkt;
  logic                is_punt;
  logic                discard;
  lgs_tx_drop_e        reason;
  lgs_tx_user_t        user;
  lgs_meta_t           meta;

  logic                unused_fields;

  assign meta          = slot_i.meta;
  assign global_cfg    = global_i[meta.epoch];
  assign unused_fields = ^{meta.ts_pipe, meta.hdr_valid, global_cfg.reserved};
  assign is_pkt        = (meta.kind == SlotPkt);
  assign is_punt       = (meta.kind == SlotPunt);
  assign is_frame      = is_pkt || is_punt || (meta.kind == SlotDrop);

  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      image[k] = slot_i.phv.w[k/4][31-8*(k%4)-:8];
    end
  end

  always_comb begin
    user              = '0;
    user.ingress_port = meta.port;
    user.ts_ingress   = meta.ts_ingress;
    user.perr         = meta.perr;
    if (is_punt) begin
      user.egress_port = global_cfg.cpu_port;
      user.queue       = global_cfg.cpu_queue;
    end else begin
      user.egress_port    = slot_i.phv.b[CntEgressPort];
      user.queue          = slot_i.phv.b[CntEgressQueue][3:0];
      user.drop           = slot_i.phv.b[CntEgressFlags][EgressFlagDrop];
      user.mirror         = slot_i.phv.b[CntEgressFlags][EgressFlagMirror];
      user.mirror_session = slot_i.phv.b[CntMirrorSession];
    end
    discard = 1'b0;
    reason  = TxDropAction;
    if (meta.kind == SlotDrop) begin
      discard = 1'b1;
      reason  = TxDropParse;
    end else if (is_pkt && user.drop && !user.mirror) begin
      discard = 1'b1;
    end
  end

  // stage 1
  logic                           v1_q;
  logic                           pkt1_q;
  logic           [    PortW-1:0] lane1_q;
  lgs_image_t                     image1_q;
  lgs_csum_info_t                 csum1_q;
  logic                           discard1_q;
  lgs_tx_drop_e                   reason1_q;
  lgs_tx_user_t                   user1_q;
  logic           [     OffW-1:0] payload_off1_q;
  logic           [FrameLenW-1:0] frame_len1_q;
  logic           [ BufAddrW-1:0] buf_ptr1_q;
  logic                           retire_q;
  logic                           retire_bank_q;
  lgs_ctrl_rsp_t                  ctrl_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q       <= 1'b0;
      pkt1_q     <= 1'b0;
      retire_q   <= 1'b0;
      ctrl_rsp_q <= '0;
    end else begin
      v1_q             <= is_frame;
      pkt1_q           <= is_pkt;
      retire_q         <= is_frame;
      ctrl_rsp_q.valid <= (meta.kind == SlotCtrl);
      if (meta.kind == SlotCtrl) begin
        ctrl_rsp_q.status <= meta.ctrl.status;
        ctrl_rsp_q.data   <= slot_i.phv.w[CtrlResultW0+3:CtrlResultW0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    retire_bank_q  <= meta.epoch;
    lane1_q        <= meta.port;
    image1_q       <= image;
    csum1_q        <= meta.csum;
    discard1_q     <= discard;
    reason1_q      <= reason;
    user1_q        <= user;
    payload_off1_q <= is_punt ? '0 : meta.payload_off;
    frame_len1_q   <= meta.frame_len;
    buf_ptr1_q     <= meta.buf_ptr;
  end

  assign retire_valid_o = retire_q;
  assign retire_bank_o  = retire_bank_q;
  assign ctrl_rsp_o     = ctrl_rsp_q;

  // ipv4 header spans, from the length field of the incoming image
  logic [CsumLevels-1:0][ImageBytes-1:0] ip_mask1_q;

  for (genvar level = 0; level < CsumLevels; level++) begin : g_ip_mask
    logic [         7:0] ip_off;
    logic [         3:0] ihl;
    logic [CsumPosW-1:0] stop;

    assign ip_off = meta.csum[level].ip_off;
    assign ihl    = image[ip_off][3:0];
    assign stop   = CsumPosW'(ip_off) + CsumPosW'({ihl, 2'b00});

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < ImageBytes; k++) begin
        ip_mask1_q[level][k] <= (8'(k) >= ip_off) && (CsumPosW'(k) < stop);
      end
    end
  end

  assign frame_valid_o = v1_q;
  assign frame_lane_o  = lane1_q;
  assign csum_valid_o  = pkt1_q;
  assign csum_o        = csum1_q;
  assign ip_mask_o     = ip_mask1_q;
  assign image_o       = image1_q;

  // header length
  logic [ Groups-1:0][GroupCountW-1:0] group_count_d;
  logic [ Groups-1:0][GroupCountW-1:0] group_count_q;
  logic [HdrLenW-1:0]                  hdr_len_d;
  logic [HdrLenW-1:0]                  hdr_len3_q;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      logic [GroupBytes-1:0][GroupCountW-1:0] running;
      running          = group_scan(emit_i[GroupBytes*g+:GroupBytes]);
      group_count_d[g] = running[GroupBytes-1];
    end
    hdr_len_d = group_total(group_count_q);
  end

  always_ff @(posedge clk_i) begin
    group_count_q <= group_count_d;
    hdr_len3_q    <= hdr_len_d;
  end

  // frame side information, stages 2 and 3
  localparam int unsigned InfoStage = EntryStage - 1;

  logic         [InfoStage:2]               v_q;
  logic         [InfoStage:2][   PortW-1:0] lane_q;
  logic         [InfoStage:2]               discard_q;
  lgs_tx_drop_e [InfoStage:2]               reason_q;
  lgs_tx_user_t [InfoStage:2]               user_q;
  logic         [InfoStage:2][    OffW-1:0] payload_off_q;
  logic         [        2:2][BufAddrW-1:0] buf_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q <= '0;
    end else begin
      v_q <= ($bits(v_q))'({v_q, v1_q});
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q        <= ($bits(lane_q))'({lane_q, lane1_q});
    discard_q     <= ($bits(discard_q))'({discard_q, discard1_q});
    reason_q      <= ($bits(reason_q))'({reason_q, reason1_q});
    user_q        <= ($bits(user_q))'({user_q, user1_q});
    payload_off_q <= ($bits(payload_off_q))'({payload_off_q, payload_off1_q});
    buf_ptr_q[2]  <= buf_ptr1_q;
  end

  // payload length and buffer words, stage 2
  logic [FrameLenW-1:0] pay_len2_q;
  logic [    HalfW-1:0] last_half2_q;
  logic [   BufAddrW:0] free_blocks2_q;

  always_ff @(posedge clk_i) begin
    pay_len2_q <= (frame_len1_q > FrameLenW'(payload_off1_q)) ?
                  frame_len1_q - FrameLenW'(payload_off1_q) : '0;
    last_half2_q <= HalfW'((frame_len1_q - 1'b1) >> ShiftW);
    free_blocks2_q <= (BufAddrW + 1)'((frame_len1_q + FrameLenW'(BufWordBytes - 1)) >> $clog2(
        BufWordBytes
    ));
  end

  // Candidates of the payload reads, stage 3. The first half needed is half
  // payload_off / 32 of the frame, or the one before it when the low five bits
  // of the header length exceed those of payload_off, which only the header
  // length of stage 3 tells.
  logic [     HalfW-1:0] pay_half;
  logic [     HalfW-1:0] pay_half_less;
  logic [     HalfW-1:0] word_less;
  logic [     HalfW-1:0] span;

  logic [    ShiftW-1:0] pay_low3_q;
  logic [ FrameLenW-1:0] pay_len_less3_q;
  logic                  has_payload3_q;
  logic [    BufAddrW:0] free_blocks3_q;
  logic [  BufAddrW-1:0] word_first3_q;
  logic [  BufAddrW-1:0] word_first_less3_q;
  logic [WordCountW-1:0] word_count3_q;
  logic [WordCountW-1:0] word_count_less3_q;
  logic [     HalfW-1:0] halves3_q;
  logic [     HalfW-1:0] span3_q;
  logic                  last_skip3_q;

  assign pay_half      = HalfW'(payload_off_q[2] >> ShiftW);
  assign pay_half_less = pay_half - 1'b1;
  assign word_less     = {pay_half_less[HalfW-1], pay_half_less[HalfW-1:1]};
  assign span          = last_half2_q - pay_half;

  always_ff @(posedge clk_i) begin
    pay_low3_q <= pay_len2_q[ShiftW-1:0];
    pay_len_less3_q <= pay_len2_q - 1'b1;
    has_payload3_q <= (pay_len2_q != '0);
    free_blocks3_q <= free_blocks2_q;
    word_first3_q <= buf_ptr_q[2] + BufAddrW'(pay_half >> 1);
    word_first_less3_q <= buf_ptr_q[2] + BufAddrW'(word_less);
    word_count3_q <= WordCountW'((last_half2_q >> 1) - (pay_half >> 1) + 1'b1);
    word_count_less3_q <= WordCountW'((last_half2_q >> 1) - word_less + 1'b1);
    halves3_q <= span + 1'b1;
    span3_q <= span - 1'b1;
    last_skip3_q <= !last_half2_q[0];
  end

  // lane entry, stage 4
  // A header that grows past the payload offset can put the first half before
  // the frame. That word is read like any other and none of its bytes is sent.
  // The last half needed is always the one holding the last frame byte.
  logic            [   ShiftW-1:0] hdr_low;
  logic            [   ShiftW-1:0] off_low;
  logic                            half_less;
  logic            [FrameLenW-1:0] last_byte;
  logic            [FrameLenW-1:0] pay_span;
  logic            [   ShiftW-1:0] total_low;
  logic                            empty;
  logic            [    HalfW-1:0] extra_span;
  lgs_lane_entry_t                 entry_d;
  lgs_lane_entry_t                 entry_q;
  logic                            entry_valid_q;
  logic            [    PortW-1:0] entry_lane_q;

  always_comb begin
    hdr_low = hdr_len3_q[ShiftW-1:0];
    off_low = payload_off_q[3][ShiftW-1:0];
    half_less = hdr_low > off_low;
    last_byte = FrameLenW'(hdr_len3_q) + pay_len_less3_q;
    pay_span = FrameLenW'(hdr_low) + pay_len_less3_q;
    total_low = hdr_low + pay_low3_q;
    empty = (hdr_len3_q == '0) && !has_payload3_q;
    extra_span = half_less ? span3_q + 1'b1 : span3_q;

    entry_d = '0;
    entry_d.info.discard = discard_q[3] || empty;
    entry_d.info.reason = discard_q[3] ? reason_q[3] : TxDropAction;
    entry_d.info.user = user_q[3];
    entry_d.info.last_beat = BeatCountW'(last_byte >> ShiftW);
    entry_d.info.first_payload_beat = BeatCountW'(hdr_len3_q >> ShiftW);
    entry_d.info.last_bytes = (total_low == '0) ? (ShiftW + 1)'(BeatBytes) : {1'b0, total_low};
    entry_d.info.hdr_len = hdr_len3_q;
    entry_d.info.shift = off_low - hdr_low;
    entry_d.info.free_blocks = free_blocks3_q;
    if (has_payload3_q && !entry_d.info.discard) begin
      entry_d.info.has_payload = 1'b1;
      entry_d.info.extra_half = (extra_span == HalfW'(pay_span >> ShiftW));
      entry_d.info.halves = HalvesW'(halves3_q + HalfW'(half_less));
      entry_d.word_first = half_less ? word_first_less3_q : word_first3_q;
      entry_d.word_count = half_less ? word_count_less3_q : word_count3_q;
      entry_d.first_skip = payload_off_q[3][ShiftW] ^ half_less;
      entry_d.last_skip = last_skip3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= v_q[InfoStage];
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q      <= entry_d;
    entry_lane_q <= lane_q[InfoStage];
  end

  assign entry_valid_o = entry_valid_q;
  assign entry_lane_o  = entry_lane_q;
  assign entry_o       = entry_q;

  `LGS_ASSERT_KNOWN(KindKnown_A, slot_i.meta.kind, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(HeaderOverflow_A, entry_valid_o && entry_o.info.hdr_len > HdrLenW'(ImageBytes),
                    clk_i, !rst_ni)

endmodule
