`include "lgs_assert.svh"

module lgs_deparse_lane
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
#(
    parameter int unsigned LANE     = 0,
    parameter int unsigned HDR_ROWS = lgs_lane_credits(NumStagesDefault)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          entry_valid_i,
    input lgs_lane_entry_t               entry_i,
    input logic                          row_valid_i,
    input logic            [HdrRowW-1:0] row_i,

    output logic                pay_req_o,
    output logic [BufAddrW-1:0] pay_addr_o,
    input  logic [BufBanks-1:0] pay_allow_i,
    input  logic                pay_rvalid_i,
    input  logic [BufWordW-1:0] pay_rdata_i,

    output logic              free_valid_o,
    output logic [BufAddrW:0] free_blocks_o,
    output logic              credit_return_o,

    output logic         [AxisDataW-1:0] tx_tdata_o,
    output logic         [AxisKeepW-1:0] tx_tkeep_o,
    output logic                         tx_tlast_o,
    output lgs_tx_user_t                 tx_tuser_o,
    output logic                         tx_tvalid_o,
    input  logic                         tx_tready_i,

    output lgs_tx_drop_evt_t drop_evt_o
);

  localparam int unsigned HalfW = AxisDataW;
  localparam int unsigned HalfDepth = LaneHalves;
  localparam int unsigned HalfPtrW = LaneHalfPtrW;
  localparam int unsigned HalfCountW = LaneHalfCountW;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned RowW = $clog2(HDR_ROWS);
  localparam int unsigned CountW = RowW + 1;
  localparam int unsigned HdrBeats = ImageBytes / BeatBytes;

  // entry and row bookkeeping
  logic            [   RowW-1:0] entry_wr_ptr_q;
  logic            [   RowW-1:0] entry_rd_ptr_q;
  logic            [ CountW-1:0] entry_count_q;
  logic            [   RowW-1:0] row_wr_ptr_q;
  logic            [   RowW-1:0] row_rd_ptr_q;
  logic            [ CountW-1:0] row_count_q;
  logic            [ CountW-1:0] frames_q;

  lgs_lane_entry_t               next_entry;
  lgs_lane_entry_t               take_entry;
  logic                          next_valid_q;
  logic                          entry_read;
  logic                          entry_write;
  logic                          next_take;
  logic                          direct_take;
  logic                          cur_load;

  logic                          row_read;
  logic                          row_write;
  logic            [HdrRowW-1:0] row_rdata;

  lgs_ram_1r1w #(
      .WIDTH($bits(lgs_lane_entry_t)),
      .DEPTH(HDR_ROWS)
  ) u_entries (
      .clk_i  (clk_i),
      .re_i   (entry_read),
      .raddr_i(entry_rd_ptr_q),
      .rdata_o(next_entry),
      .we_i   (entry_write),
      .waddr_i(entry_wr_ptr_q),
      .wdata_i(entry_i)
  );

  lgs_ram_sp #(
      .WIDTH(HdrRowW),
      .DEPTH(HDR_ROWS)
  ) u_rows (
      .clk_i  (clk_i),
      .req_i  (row_write || row_read),
      .we_i   (row_write),
      .addr_i (row_write ? row_wr_ptr_q : row_rd_ptr_q),
      .wdata_i(row_i),
      .rdata_o(row_rdata)
  );

  // payload reader
  logic                                       cur_valid_q;
  logic             [           BufAddrW-1:0] cur_addr_q;
  logic             [         WordCountW-1:0] cur_left_q;
  logic                                       cur_first_q;
  logic                                       cur_first_skip_q;
  logic                                       cur_last_skip_q;
  logic                                       cur_free;
  logic                                       pay_take;
  logic                                       push_low;
  logic                                       push_high;
  logic             [                    1:0] tag1_q;
  logic             [                    1:0] tag2_q;
  logic                                       read1_q;
  logic                                       read2_q;
  logic             [         HalfCountW-1:0] occupancy_q;
  logic                                       info_full;
  logic                                       info_empty;
  lgs_stream_info_t                           info_head;
  logic                                       info_pop;
  logic             [$clog2(InfoDepth+1)-1:0] info_count;

  // An entry that finds the entry ram empty and the reader free is taken in the
  // cycle it arrives, so that the payload reads of an idle lane start early
  // enough for its header row to be sent as soon as it is written.
  assign cur_free = !cur_valid_q || (cur_left_q == '0) || (cur_left_q == 1 && pay_take);
  assign next_take = next_valid_q && cur_free && !info_full;
  assign direct_take = entry_valid_i && !next_valid_q && (entry_count_q == '0) && cur_free
                       && !info_full;
  assign cur_load = next_take || direct_take;
  assign take_entry = next_take ? next_entry : entry_i;
  assign entry_write = entry_valid_i && !direct_take;
  assign entry_read = (entry_count_q != '0) && (!next_valid_q || next_take);

  assign pay_req_o  = cur_valid_q && (cur_left_q != '0)
                      && (occupancy_q <= HalfCountW'(HalfDepth - 2));
  assign pay_addr_o = cur_addr_q;
  assign pay_take = pay_req_o && pay_allow_i[cur_addr_q[0]];
  assign push_low = !(cur_first_q && cur_first_skip_q);
  assign push_high = !((cur_left_q == 1) && cur_last_skip_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_wr_ptr_q <= '0;
      entry_rd_ptr_q <= '0;
      entry_count_q  <= '0;
      next_valid_q   <= 1'b0;
      cur_valid_q    <= 1'b0;
      cur_left_q     <= '0;
      read1_q        <= 1'b0;
      read2_q        <= 1'b0;
    end else begin
      if (entry_write) begin
        entry_wr_ptr_q <= entry_wr_ptr_q + 1'b1;
      end
      if (entry_read) begin
        entry_rd_ptr_q <= entry_rd_ptr_q + 1'b1;
      end
      entry_count_q <= entry_count_q + CountW'(entry_write) - CountW'(entry_read);
      if (entry_read) begin
        next_valid_q <= 1'b1;
      end else if (next_take) begin
        next_valid_q <= 1'b0;
      end
      if (cur_load) begin
        cur_valid_q <= 1'b1;
        cur_left_q  <= take_entry.word_count;
      end else if (pay_take) begin
        cur_left_q <= cur_left_q - 1'b1;
      end
      read1_q <= pay_take;
      read2_q <= read1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_load) begin
      cur_addr_q       <= take_entry.word_first;
      cur_first_q      <= 1'b1;
      cur_first_skip_q <= take_entry.first_skip;
      cur_last_skip_q  <= take_entry.last_skip;
    end else if (pay_take) begin
      cur_addr_q  <= cur_addr_q + 1'b1;
      cur_first_q <= 1'b0;
    end
    tag1_q <= {push_high, push_low};
    tag2_q <= tag1_q;
  end

  lgs_fifo #(
      .WIDTH($bits(lgs_stream_info_t)),
      .DEPTH(InfoDepth)
  ) u_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cur_load),
      .wdata_i(take_entry.info),
      .full_o (info_full),
      .pop_i  (info_pop),
      .rdata_o(info_head),
      .empty_o(info_empty),
      .count_o(info_count)
  );

  // payload halves in arrival order
  logic [ HalfDepth-1:0][HalfW-1:0] half_q;
  logic [  HalfPtrW-1:0]            half_wr_ptr_q;
  logic [  HalfPtrW-1:0]            half_rd_ptr_q;
  logic [HalfCountW-1:0]            half_count_q;
  logic [           1:0]            pop_count;
  logic [           1:0]            push_count;
  logic [           1:0]            reserve_count;

  assign push_count    = read2_q ? 2'(tag2_q[0]) + 2'(tag2_q[1]) : 2'd0;
  assign reserve_count = pay_take ? 2'(push_low) + 2'(push_high) : 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_wr_ptr_q <= '0;
      half_rd_ptr_q <= '0;
      half_count_q  <= '0;
      occupancy_q   <= '0;
    end else begin
      half_wr_ptr_q <= half_wr_ptr_q + HalfPtrW'(push_count);
      half_rd_ptr_q <= half_rd_ptr_q + HalfPtrW'(pop_count);
      half_count_q  <= half_count_q + HalfCountW'(push_count) - HalfCountW'(pop_count);
      occupancy_q   <= occupancy_q + HalfCountW'(reserve_count) - HalfCountW'(pop_count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read2_q && tag2_q[0]) begin
      half_q[half_wr_ptr_q] <= pay_rdata_i[HalfW-1:0];
    end
    if (read2_q && tag2_q[1]) begin
      half_q[half_wr_ptr_q+HalfPtrW'(tag2_q[0])] <= pay_rdata_i[BufWordW-1:HalfW];
    end
  end

  // header rows
  // A row waits in the ram output register, which holds between reads, or in
  // hdr_q when it arrives as the frame before ends. A row that its lane can
  // start at once is taken from the input instead and never written.
  logic                              staged_q;
  logic                              loaded_q;
  logic                              start;
  logic                              direct_start;
  logic                              staged_start;
  logic                              loaded_start;
  logic                              chain;
  logic                              hdr_load;
  logic             [   HdrRowW-1:0] hdr_row;
  logic                              active_q;
  lgs_stream_info_t                  act_q;
  logic             [   HdrRowW-1:0] hdr_q;
  logic             [BeatCountW-1:0] beat_q;
  logic                              active_done;
  logic                              send;
  logic             [   HdrLenW-1:0] hdr_left_q;
  logic                              last_q;
  logic                              payload_q;

  // the frame being sent, taken from the info head and the waiting row in the
  // cycle it starts
  logic                              cur_active;
  lgs_stream_info_t                  cur_info;
  logic             [BeatCountW-1:0] cur_beat;
  logic             [   HdrLenW-1:0] cur_hdr_left;
  logic                              cur_last;
  logic                              cur_payload;

  // A lane that is not sending starts the frame at the info head in the same
  // cycle from the row in hdr_q, in the ram output or at the input, in that
  // order, and sends its first beat if it can. The row of an idle lane arrives
  // eight cycles after its entry, when the payload reads of that frame have
  // delivered their start even after the longest refusals.
  assign loaded_start = loaded_q && !active_q && !info_empty;
  assign staged_start = staged_q && !active_q && !info_empty;
  assign direct_start = row_valid_i && !loaded_q && !staged_q && (row_count_q == '0) && !info_empty
                        && !active_q;
  assign start = loaded_start || staged_start || direct_start;
  assign info_pop = start;

  // A row that arrives as the frame before ends, with no other row waiting, is
  // copied into hdr_q so that its frame starts in the next cycle. The row is
  // written as well and its ram entry dropped, which keeps the ready input off
  // the ram enables.
  assign chain = row_valid_i && !direct_start && (row_count_q == '0) && (!staged_q || !active_q)
                 && active_done;
  assign hdr_load = chain || staged_start || direct_start;
  assign hdr_row = (staged_q && !chain) ? row_rdata : row_i;

  // The next row is read as its frame's predecessor starts, when the info of
  // both is at hand, so that frames that end as they start follow each other.
  assign row_write = row_valid_i && !direct_start;
  assign row_read  = (row_count_q != '0) && !row_valid_i
                     && (start ? (info_count > 1) : (!staged_q && !loaded_q && !info_empty));

  // An idle lane reads the frame from the info head whether or not it starts,
  // which keeps the row input off the select of the beat datapath.
  assign cur_active = active_q || start;
  assign cur_info = active_q ? act_q : info_head;
  assign cur_beat = active_q ? beat_q : '0;
  assign cur_hdr_left = active_q ? hdr_left_q : info_head.hdr_len;
  assign cur_last = active_q ? last_q : (info_head.last_beat == '0);
  assign cur_payload = active_q ? payload_q
                                : info_head.has_payload && (info_head.first_payload_beat == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wr_ptr_q <= '0;
      row_rd_ptr_q <= '0;
      row_count_q  <= '0;
      staged_q     <= 1'b0;
      loaded_q     <= 1'b0;
      active_q     <= 1'b0;
      beat_q       <= '0;
      frames_q     <= '0;
    end else begin
      if (row_write) begin
        row_wr_ptr_q <= row_wr_ptr_q + 1'b1;
      end
      if (row_read || chain) begin
        row_rd_ptr_q <= row_rd_ptr_q + 1'b1;
      end
      row_count_q <= row_count_q + CountW'(row_write) - CountW'(row_read) - CountW'(chain);
      if (row_read) begin
        staged_q <= 1'b1;
      end else if (staged_start) begin
        staged_q <= 1'b0;
      end
      if (chain) begin
        loaded_q <= 1'b1;
      end else if (loaded_start) begin
        loaded_q <= 1'b0;
      end
      if (active_done) begin
        active_q <= 1'b0;
      end else if (start) begin
        active_q <= 1'b1;
      end
      if (send) begin
        beat_q <= cur_beat + 1'b1;
      end else if (start) begin
        beat_q <= '0;
      end
      frames_q <= frames_q + CountW'(entry_valid_i) - CountW'(active_done);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      act_q <= info_head;
    end
    if (hdr_load) begin
      hdr_q <= hdr_row;
    end
    if (send) begin
      hdr_left_q <= (cur_hdr_left > HdrLenW'(BeatBytes)) ? cur_hdr_left - HdrLenW'(BeatBytes) : '0;
      last_q     <= (cur_beat + 1'b1 == cur_info.last_beat);
      payload_q  <= cur_info.has_payload && (cur_beat + 1'b1 >= cur_info.first_payload_beat);
    end else if (start) begin
      hdr_left_q <= cur_hdr_left;
      last_q     <= cur_last;
      payload_q  <= cur_payload;
    end
  end

  // beat assembly
  logic                         out_ready;
  logic                         last_beat;
  logic                         payload_beat;
  logic         [    HalfW-1:0] hdr_half;
  logic         [AxisKeepW-1:0] beat_keep;
  lgs_tx_user_t                 beat_user;

  logic         [AxisDataW-1:0] out_data_q;
  logic         [AxisKeepW-1:0] out_keep_q;
  logic                         out_last_q;
  lgs_tx_user_t                 out_user_q;
  logic                         out_valid_q;

  logic                         unused_hdr_len;

  assign unused_hdr_len = ^cur_info.hdr_len;
  assign last_beat = cur_last;
  assign payload_beat = cur_payload;
  assign out_ready = !out_valid_q || tx_tready_i;
  assign send = lane_send(
      cur_active,
      cur_info.discard,
      out_valid_q,
      tx_tready_i,
      cur_beat,
      half_count_q,
      cur_info.halves,
      payload_beat,
      last_beat,
      cur_info.extra_half
  );
  assign active_done = cur_active && (cur_info.discard || (send && last_beat));
  assign pop_count = !(send && payload_beat) ? 2'd0 : (last_beat && cur_info.extra_half) ? 2'd2 : 2'd1;

  always_comb begin
    hdr_half = '0;
    for (int unsigned j = 0; j < HdrBeats; j++) begin
      if (cur_beat == BeatCountW'(j)) begin
        hdr_half = hdr_q[HalfW*j+:HalfW];
      end
    end
    if (!active_q && !loaded_q) begin
      hdr_half = staged_q ? row_rdata[HalfW-1:0] : row_i[HalfW-1:0];
    end
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      beat_keep[i] = !last_beat || ((ShiftW + 1)'(i) < cur_info.last_bytes);
    end
    beat_user     = cur_info.user;
    beat_user.sof = (cur_beat == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_ready) begin
      out_valid_q <= send;
    end
  end

  // beat data, from the payload halves and the header row
  lgs_deparse_beat u_beat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .half_i      (half_q),
      .half_ptr_i  (half_rd_ptr_q),
      .half_count_i(half_count_q),
      .active_i    (cur_active),
      .discard_i   (cur_info.discard),
      .halves_i    (cur_info.halves),
      .extra_half_i(cur_info.extra_half),
      .shift_i     (cur_info.shift),
      .beat_i      (cur_beat),
      .payload_i   (cur_payload),
      .last_i      (cur_last),
      .hdr_half_i  (hdr_half),
      .hdr_left_i  (cur_hdr_left),
      .out_valid_i (out_valid_q),
      .tready_i    (tx_tready_i),
      .data_o      (out_data_q)
  );

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_keep_q <= beat_keep;
      out_last_q <= last_beat;
      out_user_q <= beat_user;
    end
  end

  assign tx_tdata_o  = out_data_q;
  assign tx_tkeep_o  = out_keep_q;
  assign tx_tlast_o  = out_last_q;
  assign tx_tuser_o  = out_user_q;
  assign tx_tvalid_o = out_valid_q;

  // frame completion
  logic                          free_q;
  logic             [BufAddrW:0] free_blocks_q;
  lgs_tx_drop_evt_t              drop_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= 1'b0;
      drop_evt_q <= '0;
    end else begin
      free_q            <= active_done;
      drop_evt_q.valid  <= active_done && cur_info.discard;
      drop_evt_q.port   <= PortW'(LANE);
      drop_evt_q.reason <= cur_info.reason;
    end
  end

  always_ff @(posedge clk_i) begin
    free_blocks_q <= cur_info.free_blocks;
  end

  assign free_valid_o    = free_q;
  assign free_blocks_o   = free_blocks_q;
  assign credit_return_o = free_q;
  assign drop_evt_o      = drop_evt_q;

  `LGS_ASSERT_NEVER(RowWriteBackToBack_A, row_valid_i && $past(row_valid_i), clk_i, !rst_ni)
  `LGS_ASSERT(FramesInCredit_A, frames_q <= CountW'(HDR_ROWS), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(EntryOverflow_A, entry_valid_i && frames_q == CountW'(HDR_ROWS), clk_i, !rst_ni)
  `LGS_ASSERT(RowCountRange_A, row_count_q <= CountW'(HDR_ROWS), clk_i, !rst_ni)
  `LGS_ASSERT(InfoHeadStaged_A, staged_q |-> info_count != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(StartTwoRows_A, direct_start && staged_q, clk_i, !rst_ni)
  `LGS_ASSERT(LoadedAlone_A, loaded_q |-> !active_q && !staged_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ChainReadOne_A, chain && row_read, clk_i, !rst_ni)
  // a frame whose row is staged, being read or arriving as the frame before
  // ends starts in the next cycle, once its info is at the head
  `LGS_ASSERT(
      StartAfterEnd_A,
      active_done && ((staged_q && !staged_start) || row_read || chain) |=> cur_active || info_empty,
      clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(EntryTakenTwice_A, next_take && direct_take, clk_i, !rst_ni)
  `LGS_ASSERT(HalvesRange_A, occupancy_q <= HalfCountW'(HalfDepth), clk_i, !rst_ni)
  `LGS_ASSERT(HalvesReserved_A, half_count_q <= occupancy_q, clk_i, !rst_ni)
  `LGS_ASSERT(ReadReturn_A, pay_rvalid_i == read2_q, clk_i, !rst_ni)
  `LGS_ASSERT(ReqHeld_A, pay_req_o && !pay_take |=> pay_req_o && $stable(pay_addr_o), clk_i,
              !rst_ni)
  `LGS_ASSERT(TvalidHeld_A, tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o, clk_i, !rst_ni)
  `LGS_ASSERT(PayloadStable_A, tx_tvalid_o && !tx_tready_i |=> $stable({tx_tdata_o, tx_tkeep_o,
                                                                        tx_tlast_o, tx_tuser_o}),
              clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(KeepEmpty_A, tx_tvalid_o && tx_tkeep_o == '0, clk_i, !rst_ni)

endmodule
