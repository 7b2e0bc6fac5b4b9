module lgs_deparse_lane_miter
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
#(
    parameter int unsigned HDR_ROWS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          entry_valid_i,
    input lgs_lane_entry_t               entry_i,
    input logic                          row_valid_i,
    input logic            [HdrRowW-1:0] row_i,

    input logic [BufBanks-1:0] pay_allow_i,
    input logic                pay_rvalid_i,
    input logic [BufWordW-1:0] pay_rdata_i,

    input logic tx_tready_i
);

  localparam int unsigned RowW = $clog2(HDR_ROWS);
  localparam int unsigned CountW = RowW + 1;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned InfoPtrW = $clog2(InfoDepth);
  localparam int unsigned HdrBeats = ImageBytes / BeatBytes;

  typedef struct packed {
    logic                 pay_req;
    logic [BufAddrW-1:0]  pay_addr;
    logic                 free_valid;
    logic [BufAddrW:0]    free_blocks;
    logic                 credit_return;
    logic [AxisDataW-1:0] tx_tdata;
    logic [AxisKeepW-1:0] tx_tkeep;
    logic                 tx_tlast;
    lgs_tx_user_t         tx_tuser;
    logic                 tx_tvalid;
    lgs_tx_drop_evt_t     drop_evt;
  } ports_t;

  ports_t orig;
  ports_t mutant;

  lgs_deparse_lane #(
      .LANE    (0),
      .HDR_ROWS(HDR_ROWS)
  ) u_orig (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_valid_i  (entry_valid_i),
      .entry_i        (entry_i),
      .row_valid_i    (row_valid_i),
      .row_i          (row_i),
      .pay_req_o      (orig.pay_req),
      .pay_addr_o     (orig.pay_addr),
      .pay_allow_i    (pay_allow_i),
      .pay_rvalid_i   (pay_rvalid_i),
      .pay_rdata_i    (pay_rdata_i),
      .free_valid_o   (orig.free_valid),
      .free_blocks_o  (orig.free_blocks),
      .credit_return_o(orig.credit_return),
      .tx_tdata_o     (orig.tx_tdata),
      .tx_tkeep_o     (orig.tx_tkeep),
      .tx_tlast_o     (orig.tx_tlast),
      .tx_tuser_o     (orig.tx_tuser),
      .tx_tvalid_o    (orig.tx_tvalid),
      .tx_tready_i    (tx_tready_i),
      .drop_evt_o     (orig.drop_evt)
  );

  lgs_deparse_lane_mutant #(
      .LANE    (0),
      .HDR_ROWS(HDR_ROWS)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_valid_i  (entry_valid_i),
      .entry_i        (entry_i),
      .row_valid_i    (row_valid_i),
      .row_i          (row_i),
      .pay_req_o      (mutant.pay_req),
      .pay_addr_o     (mutant.pay_addr),
      .pay_allow_i    (pay_allow_i),
      .pay_rvalid_i   (pay_rvalid_i),
      .pay_rdata_i    (pay_rdata_i),
      .free_valid_o   (mutant.free_valid),
      .free_blocks_o  (mutant.free_blocks),
      .credit_return_o(mutant.credit_return),
      .tx_tdata_o     (mutant.tx_tdata),
      .tx_tkeep_o     (mutant.tx_tkeep),
      .tx_tlast_o     (mutant.tx_tlast),
      .tx_tuser_o     (mutant.tx_tuser),
      .tx_tvalid_o    (mutant.tx_tvalid),
      .tx_tready_i    (tx_tready_i),
      .drop_evt_o     (mutant.drop_evt)
  );

  // start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Registers and rams without a reset start equal in both copies, because
  // the mutant changes only a default inside the beat assembly.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (u_orig.cur_addr_q == u_mutant.cur_addr_q);
      assume (u_orig.cur_first_q == u_mutant.cur_first_q);
      assume (u_orig.cur_first_skip_q == u_mutant.cur_first_skip_q);
      assume (u_orig.cur_last_skip_q == u_mutant.cur_last_skip_q);
      assume (u_orig.tag1_q == u_mutant.tag1_q);
      assume (u_orig.tag2_q == u_mutant.tag2_q);
      assume (u_orig.half_q == u_mutant.half_q);
      assume (u_orig.act_q == u_mutant.act_q);
      assume (u_orig.hdr_q == u_mutant.hdr_q);
      assume (u_orig.hdr_left_q == u_mutant.hdr_left_q);
      assume (u_orig.last_q == u_mutant.last_q);
      assume (u_orig.payload_q == u_mutant.payload_q);
      assume (u_orig.out_data_q == u_mutant.out_data_q);
      assume (u_orig.out_keep_q == u_mutant.out_keep_q);
      assume (u_orig.out_last_q == u_mutant.out_last_q);
      assume (u_orig.out_user_q == u_mutant.out_user_q);
      assume (u_orig.free_blocks_q == u_mutant.free_blocks_q);
      assume (u_orig.u_entries.rdata_q == u_mutant.u_entries.rdata_q);
      assume (u_orig.u_rows.rdata_q == u_mutant.u_rows.rdata_q);
      for (int unsigned a = 0; a < HDR_ROWS; a++) begin
        assume (u_orig.u_entries.mem_q[a] == u_mutant.u_entries.mem_q[a]);
        assume (u_orig.u_rows.mem_q[a] == u_mutant.u_rows.mem_q[a]);
      end
      for (int unsigned a = 0; a < InfoDepth; a++) begin
        assume (u_orig.u_info.mem_q[a] == u_mutant.u_info.mem_q[a]);
      end
    end
  end

  // the frame builder never hands over a header longer than the image
  // (HeaderOverflow_A of lgs_deparse_build)
  always_comb begin
    if (entry_valid_i) begin
      assume (entry_i.info.hdr_len <= HdrLenW'(ImageBytes));
    end
  end

  // every output, at every cycle
  always_comb begin
    assert (orig == mutant);
  end

  // inductive strengthening, every register is equal
  always_comb begin
    assert (u_orig.entry_wr_ptr_q == u_mutant.entry_wr_ptr_q);
    assert (u_orig.entry_rd_ptr_q == u_mutant.entry_rd_ptr_q);
    assert (u_orig.entry_count_q == u_mutant.entry_count_q);
    assert (u_orig.next_valid_q == u_mutant.next_valid_q);
    assert (u_orig.cur_valid_q == u_mutant.cur_valid_q);
    assert (u_orig.cur_left_q == u_mutant.cur_left_q);
    assert (u_orig.read1_q == u_mutant.read1_q);
    assert (u_orig.read2_q == u_mutant.read2_q);
    assert (u_orig.half_wr_ptr_q == u_mutant.half_wr_ptr_q);
    assert (u_orig.half_rd_ptr_q == u_mutant.half_rd_ptr_q);
    assert (u_orig.half_count_q == u_mutant.half_count_q);
    assert (u_orig.occupancy_q == u_mutant.occupancy_q);
    assert (u_orig.row_wr_ptr_q == u_mutant.row_wr_ptr_q);
    assert (u_orig.row_rd_ptr_q == u_mutant.row_rd_ptr_q);
    assert (u_orig.row_count_q == u_mutant.row_count_q);
    assert (u_orig.staged_q == u_mutant.staged_q);
    assert (u_orig.loaded_q == u_mutant.loaded_q);
    assert (u_orig.active_q == u_mutant.active_q);
    assert (u_orig.beat_q == u_mutant.beat_q);
    assert (u_orig.frames_q == u_mutant.frames_q);
    assert (u_orig.out_valid_q == u_mutant.out_valid_q);
    assert (u_orig.free_q == u_mutant.free_q);
    assert (u_orig.drop_evt_q == u_mutant.drop_evt_q);
    assert (u_orig.u_info.wr_ptr_q == u_mutant.u_info.wr_ptr_q);
    assert (u_orig.u_info.rd_ptr_q == u_mutant.u_info.rd_ptr_q);
    assert (u_orig.u_info.count_q == u_mutant.u_info.count_q);
    assert (u_orig.cur_addr_q == u_mutant.cur_addr_q);
    assert (u_orig.cur_first_q == u_mutant.cur_first_q);
    assert (u_orig.cur_first_skip_q == u_mutant.cur_first_skip_q);
    assert (u_orig.cur_last_skip_q == u_mutant.cur_last_skip_q);
    assert (u_orig.tag1_q == u_mutant.tag1_q);
    assert (u_orig.tag2_q == u_mutant.tag2_q);
    assert (u_orig.half_q == u_mutant.half_q);
    assert (u_orig.act_q == u_mutant.act_q);
    assert (u_orig.hdr_q == u_mutant.hdr_q);
    assert (u_orig.hdr_left_q == u_mutant.hdr_left_q);
    assert (u_orig.last_q == u_mutant.last_q);
    assert (u_orig.payload_q == u_mutant.payload_q);
    assert (u_orig.out_data_q == u_mutant.out_data_q);
    assert (u_orig.out_keep_q == u_mutant.out_keep_q);
    assert (u_orig.out_last_q == u_mutant.out_last_q);
    assert (u_orig.out_user_q == u_mutant.out_user_q);
    assert (u_orig.free_blocks_q == u_mutant.free_blocks_q);
    assert (u_orig.u_entries.rdata_q == u_mutant.u_entries.rdata_q);
    assert (u_orig.u_rows.rdata_q == u_mutant.u_rows.rdata_q);
    for (int unsigned a = 0; a < HDR_ROWS; a++) begin
      assert (u_orig.u_entries.mem_q[a] == u_mutant.u_entries.mem_q[a]);
      assert (u_orig.u_rows.mem_q[a] == u_mutant.u_rows.mem_q[a]);
    end
    for (int unsigned a = 0; a < InfoDepth; a++) begin
      assert (u_orig.u_info.mem_q[a] == u_mutant.u_info.mem_q[a]);
    end
  end

  // header lengths in flight stay within the image
  lgs_lane_entry_t next_entry;
  lgs_lane_entry_t entry_word[HDR_ROWS];
  lgs_stream_info_t info_word[InfoDepth];
  logic [RowW-1:0] entry_offset[HDR_ROWS];
  logic [InfoPtrW-1:0] info_offset[InfoDepth];

  assign next_entry = u_orig.u_entries.rdata_q;

  for (genvar a = 0; a < HDR_ROWS; a++) begin : g_entry
    assign entry_word[a]   = u_orig.u_entries.mem_q[a];
    assign entry_offset[a] = RowW'(a) - u_orig.entry_rd_ptr_q;
  end

  for (genvar a = 0; a < InfoDepth; a++) begin : g_info
    assign info_word[a]   = u_orig.u_info.mem_q[a];
    assign info_offset[a] = InfoPtrW'(a) - u_orig.u_info.rd_ptr_q;
  end

  always_comb begin
    assert (u_orig.entry_wr_ptr_q == RowW'(u_orig.entry_rd_ptr_q + u_orig.entry_count_q));
    for (int unsigned a = 0; a < HDR_ROWS; a++) begin
      if (CountW'(entry_offset[a]) < u_orig.entry_count_q) begin
        assert (entry_word[a].info.hdr_len <= HdrLenW'(ImageBytes));
      end
    end
    if (u_orig.next_valid_q) begin
      assert (next_entry.info.hdr_len <= HdrLenW'(ImageBytes));
    end

    assert (u_orig.u_info.count_q <= InfoDepth);
    assert (u_orig.u_info.wr_ptr_q == InfoPtrW'(u_orig.u_info.rd_ptr_q + u_orig.u_info.count_q));
    for (int unsigned a = 0; a < InfoDepth; a++) begin
      if (info_offset[a] < u_orig.u_info.count_q) begin
        assert (info_word[a].hdr_len <= HdrLenW'(ImageBytes));
      end
    end
    if (u_orig.staged_q) begin
      assert (u_orig.u_info.count_q != '0);
    end

    // past the image rows no header byte is left
    if (u_orig.active_q) begin
      if (u_orig.beat_q >= HdrBeats) begin
        assert (u_orig.hdr_left_q == '0);
      end else begin
        assert (32'(u_orig.hdr_left_q) + 32'(u_orig.beat_q) * BeatBytes <= ImageBytes);
      end
    end
  end

endmodule
