`include "lgs_assert.svh"

module lgs_port_in
  import lgs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic         [AxisDataW-1:0] rx_tdata_i,
    input  logic         [AxisKeepW-1:0] rx_tkeep_i,
    input  logic                         rx_tlast_i,
    input  lgs_rx_user_t                 rx_tuser_i,
    input  logic                         rx_tvalid_i,
    output logic                         rx_tready_o,

    output lgs_frame_desc_t desc_o,
    output logic            desc_valid_o,
    input  logic            desc_pop_i,

    input  logic                fetch_req_i,
    input  logic [BufAddrW-1:0] fetch_addr_i,
    output logic [BufBanks-1:0] fetch_allow_o,
    output logic                fetch_rvalid_o,
    output logic [BufWordW-1:0] fetch_rdata_o,

    input  logic                pay_req_i,
    input  logic [BufAddrW-1:0] pay_addr_i,
    output logic [BufBanks-1:0] pay_allow_o,
    output logic                pay_rvalid_o,
    output logic [BufWordW-1:0] pay_rdata_o,

    input logic              free_valid_i,
    input logic [BufAddrW:0] free_blocks_i,

    output lgs_rx_drop_evt_t drop_evt_o
);

  localparam int unsigned KeepCountW = $clog2(AxisKeepW + 1);
  localparam int unsigned WordCountW = BufAddrW + 1;
  localparam int unsigned BeatsPerWord = BufWordW / AxisDataW;

  `LGS_ASSERT_INIT(TwoBeatsPerWord_A, BeatsPerWord == 2)

  logic                              ready_q;
  logic                              rx_beat;

  // frame state
  logic                              open_q;
  logic                              lost_q;
  logic                              high_half_q;
  logic             [WordCountW-1:0] word_count_q;
  logic             [  BufAddrW-1:0] start_q;
  logic             [ FrameLenW-1:0] len_q;
  logic                              keep_err_q;
  logic                              full_q;
  logic             [WordCountW-1:0] avail_q;
  logic             [WordCountW-1:0] push_words_q;
  logic                              push_q;

  logic                              open_d;
  logic                              lost_d;
  logic                              high_half_d;
  logic             [WordCountW-1:0] word_count_d;
  logic             [  BufAddrW-1:0] start_d;
  logic             [ FrameLenW-1:0] len_d;
  logic                              keep_err_d;
  logic                              full_d;

  // beat checks
  logic                              frame_beat;
  logic                              new_frame;
  logic                              cut;
  logic             [KeepCountW-1:0] keep_count;
  logic                              keep_contiguous;
  logic             [ FrameLenW-1:0] len_base;
  logic             [ FrameLenW-1:0] len_sum;
  logic             [ FrameLenW-1:0] beat_bytes;
  logic                              half;
  logic             [WordCountW-1:0] word_offset;
  logic                              word_done;
  logic                              space_ok;
  logic                              store;
  logic                              keep_err_new;
  logic                              keep_last_err;
  logic                              over_new;
  logic                              runt;
  logic                              full_new;
  logic                              frame_end;
  logic                              frame_good;
  logic                              push;
  logic             [WordCountW-1:0] frame_words;
  lgs_rx_drop_e                      end_reason;
  lgs_frame_desc_t                   push_desc;

  // write stage
  logic                              store_q;
  logic                              high_q;
  logic             [  BufAddrW-1:0] addr_q;
  logic             [ AxisDataW-1:0] beat_data_q;
  logic             [ AxisDataW-1:0] low_half_q;
  logic                              write_word;
  logic                              wr_valid_q;
  logic             [  BufAddrW-1:0] wr_addr_q;
  logic             [  BufWordW-1:0] wr_data_q;

  // drop events
  logic                              stray_beat;
  logic                              abort_evt;
  lgs_rx_drop_e                      abort_reason;
  logic                              end_evt;
  logic                              pend_valid_q;
  lgs_rx_drop_e                      pend_reason_q;
  logic                              pend_valid_d;
  lgs_rx_drop_e                      pend_reason_d;
  lgs_rx_drop_evt_t                  evt_d;
  lgs_rx_drop_evt_t                  evt_q;

  assign rx_tready_o = ready_q;
  assign rx_beat = rx_tvalid_i && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= enable_i;
    end
  end

  // keep checks
  always_comb begin
    keep_count = '0;
    for (int unsigned i = 0; i < AxisKeepW; i++) begin
      keep_count = keep_count + KeepCountW'(rx_tkeep_i[i]);
    end
  end

  // contiguous from byte 0 means no byte enabled above a disabled one
  assign keep_contiguous = rx_tkeep_i[0]
                           && ((~rx_tkeep_i[AxisKeepW-2:0] & rx_tkeep_i[AxisKeepW-1:1]) == '0);

  // frame tracking
  assign new_frame = rx_beat && rx_tuser_i.sop;
  assign frame_beat = new_frame || (rx_beat && open_q);
  assign cut = new_frame && open_q;
  assign stray_beat = rx_beat && !rx_tuser_i.sop && !open_q;
  assign abort_evt = cut || (stray_beat && !lost_q);
  assign abort_reason = open_q ? RxDropNoEop : RxDropNoSop;

  assign half = new_frame ? 1'b0 : high_half_q;
  assign word_offset = new_frame ? '0 : word_count_q;
  assign len_base = new_frame ? '0 : len_q;
  assign beat_bytes = rx_tlast_i ? FrameLenW'(keep_count) : FrameLenW'(AxisKeepW);
  assign len_sum = len_base + beat_bytes;

  assign keep_err_new = (!new_frame && keep_err_q) || (!rx_tlast_i && !(&rx_tkeep_i));
  assign keep_last_err = rx_tlast_i && !keep_contiguous;
  assign over_new = !new_frame && (len_q == FrameLenW'(MtuBytes));

  assign word_done = half || rx_tlast_i;
  assign space_ok = word_offset < avail_q;
  assign full_new = (!new_frame && full_q) || (word_done && !space_ok);

  assign frame_end = frame_beat && rx_tlast_i;
  assign frame_words = word_offset + 1'b1;

  // the length before a last beat is a multiple of the beat size
  assign runt = (len_base == '0)
                || (len_base == FrameLenW'(AxisKeepW) && !rx_tkeep_i[MinFrameBytes-AxisKeepW-1]);

  always_comb begin
    frame_good = 1'b0;
    end_reason = RxDropBufFull;
    if (keep_err_new) begin
      end_reason = RxDropKeep;
    end else if (keep_last_err) begin
      end_reason = RxDropKeepLast;
    end else if (rx_tuser_i.err) begin
      end_reason = RxDropFcs;
    end else if (over_new) begin
      end_reason = RxDropOversize;
    end else if (runt) begin
      end_reason = RxDropRunt;
    end else if (full_new) begin
      end_reason = RxDropBufFull;
    end else begin
      frame_good = 1'b1;
    end
  end

  assign end_evt = frame_end && !frame_good;
  assign push = frame_end && frame_good;

  always_comb begin
    open_d       = open_q;
    lost_d       = lost_q;
    high_half_d  = high_half_q;
    word_count_d = word_count_q;
    start_d      = start_q;
    len_d        = len_q;
    keep_err_d   = keep_err_q;
    full_d       = full_q;
    if (frame_beat) begin
      open_d      = !rx_tlast_i;
      lost_d      = 1'b0;
      high_half_d = !half;
      keep_err_d  = keep_err_new;
      full_d      = full_new;
      len_d       = over_new ? len_base : len_sum;
      if (half && !over_new) begin
        word_count_d = word_offset + 1'b1;
      end else begin
        word_count_d = word_offset;
      end
      if (push) begin
        start_d = start_q + BufAddrW'(frame_words);
      end
    end else if (rx_beat) begin
      lost_d = !rx_tlast_i;
    end
  end

  // state update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      lost_q       <= 1'b0;
      high_half_q  <= 1'b0;
      word_count_q <= '0;
      start_q      <= '0;
      len_q        <= '0;
      keep_err_q   <= 1'b0;
      full_q       <= 1'b0;
      avail_q      <= WordCountW'(BufWords);
      push_words_q <= '0;
      push_q       <= 1'b0;
    end else begin
      open_q       <= open_d;
      lost_q       <= lost_d;
      high_half_q  <= high_half_d;
      word_count_q <= word_count_d;
      start_q      <= start_d;
      len_q        <= len_d;
      keep_err_q   <= keep_err_d;
      full_q       <= full_d;
      avail_q      <= avail_q - (push_q ? push_words_q : '0) + (free_valid_i ? free_blocks_i : '0);
      push_words_q <= frame_words;
      push_q       <= push;
    end
  end

  assign push_desc.len = len_sum;
  assign push_desc.ptr = start_q;

  lgs_port_in_desc u_desc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .desc_i (push_desc),
      .pop_i  (desc_pop_i),
      .valid_o(desc_valid_o),
      .desc_o (desc_o)
  );

  // word assembly
  // A word is written one cycle after the checks of its beat, from the beat
  // register. A frame that is dropped at its last beat, or cut off by the sop
  // now on the input, does not write its last word, because the next frame
  // starts at the same address. A bank is then written at most once in any
  // three cycles, which bounds the wait of the window fetch.
  assign store = frame_beat && word_done && space_ok && !over_new && !end_evt;
  assign write_word = store_q && !cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q    <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      store_q    <= store;
      wr_valid_q <= write_word;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_data_q <= rx_tdata_i;
    high_q      <= half;
    addr_q      <= start_q + BufAddrW'(word_offset);
    if (frame_beat && !half) begin
      low_half_q <= rx_tdata_i;
    end
    if (write_word) begin
      wr_addr_q <= addr_q;
      wr_data_q <= high_q ? {beat_data_q, low_half_q} : {{AxisDataW{1'b0}}, beat_data_q};
    end
  end

  lgs_port_in_buf u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_next_i     (write_word),
      .wr_next_bank_i(addr_q[0]),
      .wr_valid_i    (wr_valid_q),
      .wr_addr_i     (wr_addr_q),
      .wr_data_i     (wr_data_q),
      .fetch_req_i   (fetch_req_i),
      .fetch_addr_i  (fetch_addr_i),
      .fetch_allow_o (fetch_allow_o),
      .fetch_rvalid_o(fetch_rvalid_o),
      .fetch_rdata_o (fetch_rdata_o),
      .pay_req_i     (pay_req_i),
      .pay_addr_i    (pay_addr_i),
      .pay_allow_o   (pay_allow_o),
      .pay_rvalid_o  (pay_rvalid_o),
      .pay_rdata_o   (pay_rdata_o)
  );

  // drop events
  // A sop that aborts an open frame can also end a bad one-beat frame, so the
  // second event waits one cycle.
  always_comb begin
    pend_valid_d  = 1'b0;
    pend_reason_d = pend_reason_q;
    evt_d         = '0;
    if (pend_valid_q) begin
      evt_d = '{valid: 1'b1, reason: pend_reason_q};
      if (abort_evt) begin
        pend_valid_d  = 1'b1;
        pend_reason_d = abort_reason;
      end else if (end_evt) begin
        pend_valid_d  = 1'b1;
        pend_reason_d = end_reason;
      end
    end else if (abort_evt) begin
      evt_d = '{valid: 1'b1, reason: abort_reason};
      if (end_evt) begin
        pend_valid_d  = 1'b1;
        pend_reason_d = end_reason;
      end
    end else if (end_evt) begin
      evt_d = '{valid: 1'b1, reason: end_reason};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= 1'b0;
      pend_reason_q <= RxDropRunt;
      evt_q         <= '0;
    end else begin
      pend_valid_q  <= pend_valid_d;
      pend_reason_q <= pend_reason_d;
      evt_q         <= evt_d;
    end
  end

  assign drop_evt_o = evt_q;

  `LGS_ASSERT_NEVER(BankBackToBack_A, wr_valid_q && write_word && (wr_addr_q[0] == addr_q[0]),
                    clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(EventOverflow_A, pend_valid_q && abort_evt && end_evt, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(FreeExceedsUsed_A,
                    free_valid_i && (free_blocks_i > WordCountW'(BufWords) - avail_q), clk_i,
                    !rst_ni)
  `LGS_ASSERT(AvailRange_A, avail_q <= WordCountW'(BufWords), clk_i, !rst_ni)
  `LGS_ASSERT_INIT(RuntInTwoBeats_A, MinFrameBytes > AxisKeepW && MinFrameBytes <= 2 * AxisKeepW)
  `LGS_ASSERT_INIT(MtuWholeBeats_A, MtuBytes % AxisKeepW == 0)
  `LGS_ASSERT(NoReadyDisabled_A, !$past(enable_i) |-> !rx_tready_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(RxValidKnown_A, rx_tvalid_i && rx_tready_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(DescValidKnown_A, desc_valid_o, clk_i, !rst_ni)

endmodule
