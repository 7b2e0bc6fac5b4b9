`include "lgs_assert.svh"

module lgs_action_mem
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic             [      StageW-1:0] stage_i,
    input  lgs_cfg_wr_t                         cfg_i,
    // the epoch switch is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_commit_t                         commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [  ActionIdxW-1:0] error_index_i,
    output logic                                busy_o,
    input  logic                                rd_valid_i,
    input  logic                                rd_epoch_i,
    input  logic             [ ActionAddrW-1:0] rd_index_i,
    input  logic                                scrub_valid_i,
    input  logic             [ ActionAddrW-1:0] scrub_index_i,
    output logic                                word_valid_o,
    output lgs_action_word_t                    word_o,
    output lgs_ecc_evt_t     [ActionCopies-1:0] ecc_evt_o,
    output logic                                init_done_o
);

  typedef logic [ActionCodeW-1:0] code_t;
  typedef logic [ActionWordW-1:0] word_t;
  typedef logic [$clog2(ActionCopies)-1:0] copy_t;

  typedef struct packed {
    logic                   valid;
    logic [ActionAddrW-1:0] addr;
  } write_t;

  // ram copies (0 shadow, 1 bank 0, 2 bank 1)
  logic  [ActionCopies-1:0]                  ram_re;
  logic  [ActionCopies-1:0][ActionAddrW-1:0] ram_raddr;
  code_t [ActionCopies-1:0]                  ram_rdata;
  logic  [ActionCopies-1:0]                  ram_we;
  logic  [ActionCopies-1:0][ActionAddrW-1:0] ram_waddr;
  code_t [ActionCopies-1:0]                  ram_wdata;

  for (genvar c = 0; c < ActionCopies; c++) begin : g_copy
    lgs_ram_1r1w #(
        .WIDTH(ActionCodeW),
        .DEPTH(ActionWords)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_re[c]),
        .raddr_i(ram_raddr[c]),
        .rdata_o(ram_rdata[c]),
        .we_i   (ram_we[c]),
        .waddr_i(ram_waddr[c]),
        .wdata_i(ram_wdata[c])
    );
  end

  // sweep after reset
  logic                   sweep_active_q;
  logic [ActionAddrW-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == ActionAddrW'(ActionWords - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_active_q;

  // configuration chunks
  word_t                   staging_q;
  logic                    cfg_pending_q;
  logic  [ActionAddrW-1:0] cfg_index_q;
  logic                    cfg_beat;

  assign cfg_beat = cfg_i.valid && cfg_i.stage == stage_i && cfg_i.target == CfgActionWord;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_pending_q <= 1'b0;
      cfg_index_q   <= '0;
    end else begin
      cfg_pending_q <= cfg_beat && cfg_i.last;
      if (cfg_beat && cfg_i.last) begin
        cfg_index_q <= cfg_i.index[ActionAddrW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_beat) begin
      for (int unsigned c = 0; c < ActionChunks; c++) begin
        if (cfg_i.chunk == CfgChunkW'(c)) begin
          staging_q[CfgDataW*c+:CfgDataW] <= cfg_i.data;
        end
      end
    end
  end

  // commit load, each word decoded and written to the bank two cycles after
  // its shadow read
  logic                   load_read_q;
  logic [ActionAddrW-1:0] load_read_index_q;
  logic                   load_decode_q;
  logic [ActionAddrW-1:0] load_decode_index_q;
  logic                   load_write_q;
  logic [ActionAddrW-1:0] load_write_index_q;
  logic                   load_bank_q;
  logic [ ActionIdxW-1:0] load_error_index_q;
  logic                   loading;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_read_q         <= 1'b0;
      load_read_index_q   <= '0;
      load_decode_q       <= 1'b0;
      load_decode_index_q <= '0;
      load_write_q        <= 1'b0;
      load_write_index_q  <= '0;
      load_bank_q         <= 1'b0;
      load_error_index_q  <= '0;
    end else begin
      if (commit_i.load) begin
        load_read_q        <= 1'b1;
        load_read_index_q  <= '0;
        load_bank_q        <= commit_i.bank;
        load_error_index_q <= error_index_i;
      end else if (load_read_q) begin
        load_read_index_q <= load_read_index_q + 1'b1;
        if (load_read_index_q == ActionAddrW'(ActionWords - 1)) begin
          load_read_q <= 1'b0;
        end
      end
      load_decode_q       <= load_read_q;
      load_decode_index_q <= load_read_index_q;
      load_write_q        <= load_decode_q;
      load_write_index_q  <= load_decode_index_q;
    end
  end

  assign loading = load_read_q || load_decode_q || load_write_q;
  assign busy_o  = loading;

  // packets read their bank, scrub slots every copy not under load
  logic [ActionCopies-1:0] scrub_allowed;

  for (genvar c = 0; c < ActionCopies; c++) begin : g_allowed
    if (c == CopyShadow) begin : g_shadow
      assign scrub_allowed[c] = !loading;
    end else begin : g_bank
      assign scrub_allowed[c] = !(loading && load_bank_q == 1'(c - CopyBank0));
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < ActionCopies; c++) begin
      ram_re[c]    = scrub_valid_i && scrub_allowed[c];
      ram_raddr[c] = scrub_valid_i ? scrub_index_i : rd_index_i;
    end
    if (rd_valid_i) begin
      ram_re[CopyBank0+rd_epoch_i] = 1'b1;
    end
    if (load_read_q) begin
      ram_re[CopyShadow]    = 1'b1;
      ram_raddr[CopyShadow] = load_read_index_q;
    end
  end

  // decode every copy
  word_t [ActionCopies-1:0] decoded;
  logic [ActionCopies-1:0][ActionSegs-1:0] seg_sbe;
  logic [ActionCopies-1:0][ActionSegs-1:0] seg_dbe;

  for (genvar c = 0; c < ActionCopies; c++) begin : g_decode
    for (genvar s = 0; s < ActionSegs; s++) begin : g_seg
      lgs_secded_dec #(
          .DATA_W(ActionSegW)
      ) u_dec (
          .code_i(ram_rdata[c][ActionSegCodeW*s+:ActionSegCodeW]),
          .data_o(decoded[c][ActionSegW*s+:ActionSegW]),
          .sbe_o (seg_sbe[c][s]),
          .dbe_o (seg_dbe[c][s])
      );
    end
  end

  logic                    rd_valid_q;
  logic                    rd_epoch_q;
  logic                    scrub_q;
  logic [ActionCopies-1:0] read_q;
  logic [ ActionAddrW-1:0] read_index_q;
  logic [ActionCopies-1:0] sbe;
  logic [ActionCopies-1:0] dbe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      rd_epoch_q   <= 1'b0;
      scrub_q      <= 1'b0;
      read_q       <= '0;
      read_index_q <= '0;
    end else begin
      rd_valid_q   <= rd_valid_i;
      rd_epoch_q   <= rd_epoch_i;
      scrub_q      <= scrub_valid_i;
      read_q       <= ram_re & {{(ActionCopies - 1) {1'b1}}, !load_read_q};
      read_index_q <= scrub_valid_i ? scrub_index_i : rd_index_i;
    end
  end

  for (genvar c = 0; c < ActionCopies; c++) begin : g_flags
    // a single-bit error in one segment and a double one in another make the
    // word uncorrectable, so dbe wins
    assign dbe[c] = read_q[c] && (seg_dbe[c] != '0);
    assign sbe[c] = read_q[c] && (seg_sbe[c] != '0) && !dbe[c];
  end

  // every copy with a single-bit error is written back in the same cycle,
  // each through its own write port
  word_t [ActionCopies-1:0] decoded_q;
  logic                     word_valid_q;
  logic                     word_dbe_q;
  logic                     word_epoch_q;
  logic  [ActionCopies-1:0] writeback_q;
  logic  [ ActionAddrW-1:0] writeback_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q      <= 1'b0;
      word_dbe_q        <= 1'b0;
      word_epoch_q      <= 1'b0;
      writeback_q       <= '0;
      writeback_index_q <= '0;
      ecc_evt_o         <= '0;
    end else begin
      word_valid_q      <= rd_valid_q;
      word_dbe_q        <= rd_valid_q && dbe[CopyBank0+rd_epoch_q];
      word_epoch_q      <= rd_epoch_q;
      writeback_q       <= scrub_q ? sbe : '0;
      writeback_index_q <= read_index_q;
      for (int unsigned c = 0; c < ActionCopies; c++) begin
        ecc_evt_o[c].valid <= sbe[c] || dbe[c];
        ecc_evt_o[c].dbe   <= dbe[c];
        ecc_evt_o[c].unit  <= EccAction;
        ecc_evt_o[c].index <= {6'b0, 2'(c), read_index_q};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    decoded_q <= decoded;
  end

  // segments of the loaded shadow word that cannot be corrected
  logic [ActionSegs-1:0] load_seg_dbe_q;

  always_ff @(posedge clk_i) begin
    load_seg_dbe_q <= seg_dbe[CopyShadow];
  end

  // error words of the banks, captured from the shadow during the load
  word_t [1:0] error_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_word_q <= '0;
    end else if (load_write_q && load_write_index_q == load_error_index_q) begin
      error_word_q[load_bank_q] <= decoded_q[CopyShadow];
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_o = lgs_action_word_t'(word_dbe_q ? error_word_q[word_epoch_q] :
                                                  decoded_q[copy_t'(CopyBank0+word_epoch_q)]);

  // encoders, one per copy. the shadow encoder is shared with configuration
  // writes, because a configuration write takes the port and drops the
  // shadow write-back of that cycle anyway, and with the commit load, which
  // no configuration write meets.
  word_t [ActionCopies-1:0] encode_data;
  code_t [ActionCopies-1:0] encode_code;
  code_t                    cfg_code;
  code_t                    load_code;

  always_comb begin
    encode_data = decoded_q;
    if (cfg_pending_q) begin
      encode_data[CopyShadow] = staging_q;
    end
  end

  // a load writes the corrected shadow word, so a single-bit error that a
  // configuration write kept from its write-back never reaches a bank. an
  // uncorrectable segment is written with two check bits inverted to stay
  // uncorrectable.
  always_comb begin
    load_code = encode_code[CopyShadow];
    for (int unsigned s = 0; s < ActionSegs; s++) begin
      if (load_seg_dbe_q[s]) begin
        load_code[ActionSegCodeW*s+ActionSegW+:2] = ~load_code[ActionSegCodeW*s+ActionSegW+:2];
      end
    end
  end

  assign cfg_code = encode_code[CopyShadow];

  for (genvar c = 0; c < ActionCopies; c++) begin : g_encode
    for (genvar s = 0; s < ActionSegs; s++) begin : g_seg
      lgs_secded_enc #(
          .DATA_W(ActionSegW)
      ) u_enc (
          .data_i(encode_data[c][ActionSegW*s+:ActionSegW]),
          .code_o(encode_code[c][ActionSegCodeW*s+:ActionSegCodeW])
      );
    end
  end

  // write port priority (sweep, configuration or commit load, write-back)
  write_t [ActionCopies-1:0] history1_q;
  write_t [ActionCopies-1:0] history2_q;
  logic   [ActionCopies-1:0] port_taken;
  logic   [ActionCopies-1:0] writeback_go;

  always_comb begin
    for (int unsigned c = 0; c < ActionCopies; c++) begin
      port_taken[c] = sweep_active_q;
      ram_waddr[c]  = sweep_index_q;
      ram_wdata[c]  = '0;
      if (!sweep_active_q) begin
        if (c == CopyShadow && cfg_pending_q) begin
          port_taken[c] = 1'b1;
          ram_waddr[c]  = cfg_index_q;
          ram_wdata[c]  = cfg_code;
        end
        if (c != CopyShadow && load_write_q && load_bank_q == 1'(c - CopyBank0)) begin
          port_taken[c] = 1'b1;
          ram_waddr[c]  = load_write_index_q;
          ram_wdata[c]  = load_code;
        end
      end
      writeback_go[c] = writeback_q[c] && !port_taken[c] &&
          !(history1_q[c].valid && history1_q[c].addr == writeback_index_q) &&
          !(history2_q[c].valid && history2_q[c].addr == writeback_index_q);
      ram_we[c] = port_taken[c] || writeback_go[c];
      if (writeback_go[c]) begin
        ram_waddr[c] = writeback_index_q;
        ram_wdata[c] = encode_code[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history1_q <= '0;
      history2_q <= '0;
    end else begin
      for (int unsigned c = 0; c < ActionCopies; c++) begin
        history1_q[c].valid <= ram_we[c];
        history1_q[c].addr  <= ram_waddr[c];
      end
      history2_q <= history1_q;
    end
  end

  `LGS_ASSERT_NEVER(LoadWhileBusy_A, commit_i.load && loading, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(LoadEncoderShared_A, load_write_q && cfg_pending_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ReadDuringSweep_A, (rd_valid_i || scrub_valid_i) && sweep_active_q, clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(ReadLoadingBank_A, rd_valid_i && loading && rd_epoch_i == load_bank_q, clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(PacketAndScrub_A, rd_valid_i && scrub_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(CfgIndexRange_A, cfg_beat |-> cfg_i.index < CfgIndexW'(ActionWords), clk_i, !rst_ni)
  `LGS_ASSERT(CfgChunkRange_A, cfg_beat |-> cfg_i.chunk < CfgChunkW'(ActionChunks), clk_i, !rst_ni)
  `LGS_ASSERT(LastChunk_A, cfg_beat && cfg_i.last |-> cfg_i.chunk == CfgChunkW'(ActionChunks - 1),
              clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(BusyKnown_A, busy_o, clk_i, !rst_ni)

endmodule
