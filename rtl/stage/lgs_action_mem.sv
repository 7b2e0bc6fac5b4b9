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

  typedef logic [ActionWordW-1:0] word_t;
  typedef logic [$clog2(ActionCopies)-1:0] copy_t;

  // sweep after reset
  logic                   sweep_active_q;
  logic [ActionAddrW-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
      init_done_o    <= 1'b0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == ActionAddrW'(ActionWords - 1)) begin
        sweep_active_q <= 1'b0;
        init_done_o    <= 1'b1;
      end
    end
  end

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
      busy_o              <= 1'b0;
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
      busy_o              <= commit_i.load || load_read_q || load_decode_q;
    end
  end

  assign loading = load_read_q || load_decode_q || load_write_q;

  // packets read their bank, scrub slots every copy not under load
  logic [ActionCopies-1:0] scrub_allowed;

  for (genvar c = 0; c < ActionCopies; c++) begin : g_allowed
    if (c == CopyShadow) begin : g_shadow
      assign scrub_allowed[c] = !loading;
    end else begin : g_bank
      assign scrub_allowed[c] = !(loading && load_bank_q == 1'(c - CopyBank0));
    end
  end

  logic [ActionCopies-1:0]                  ram_re;
  logic [ActionCopies-1:0][ActionAddrW-1:0] ram_raddr;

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

  // fills: configuration writes into the shadow, the commit load into a bank
  logic  [ActionCopies-1:0]                  fill;
  logic  [ActionCopies-1:0][ActionAddrW-1:0] fill_addr;
  word_t [ActionCopies-1:0]                  fill_data;
  logic  [ActionCopies-1:0][ ActionSegs-1:0] fill_dbe;

  // copies, each with its own decoders, encoders and write port
  word_t [ActionCopies-1:0]                  rdata;
  logic  [ActionCopies-1:0][ ActionSegs-1:0] seg_dbe;
  logic  [ActionCopies-1:0]                  dbe;

  for (genvar c = 0; c < ActionCopies; c++) begin : g_copy
    if (c == CopyShadow) begin : g_shadow
      assign fill[c]      = !sweep_active_q && cfg_pending_q;
      assign fill_addr[c] = cfg_index_q;
      assign fill_data[c] = staging_q;
      assign fill_dbe[c]  = '0;
    end else begin : g_bank
      assign fill[c] = !sweep_active_q && load_write_q && load_bank_q == 1'(c - CopyBank0);
      assign fill_addr[c] = load_write_index_q;
      assign fill_data[c] = rdata[CopyShadow];
      assign fill_dbe[c] = seg_dbe[CopyShadow];
    end

    lgs_action_copy u_copy (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .copy_i      (2'(c)),
        .re_i        (ram_re[c]),
        .raddr_i     (ram_raddr[c]),
        .check_i     (c != CopyShadow || !load_read_q),
        .scrub_i     (scrub_valid_i),
        .clear_i     (sweep_active_q),
        .clear_addr_i(sweep_index_q),
        .fill_i      (fill[c]),
        .fill_addr_i (fill_addr[c]),
        .fill_data_i (fill_data[c]),
        .fill_dbe_i  (fill_dbe[c]),
        .rdata_o     (rdata[c]),
        .seg_dbe_o   (seg_dbe[c]),
        .dbe_o       (dbe[c]),
        .ecc_evt_o   (ecc_evt_o[c])
    );
  end

  // packet word, or the error word of its bank after an uncorrectable read
  logic rd_valid_q;
  logic rd_epoch_q;
  logic word_valid_q;
  logic word_epoch_q;
  logic word_dbe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      rd_epoch_q   <= 1'b0;
      word_valid_q <= 1'b0;
      word_epoch_q <= 1'b0;
    end else begin
      rd_valid_q   <= rd_valid_i;
      rd_epoch_q   <= rd_epoch_i;
      word_valid_q <= rd_valid_q;
      word_epoch_q <= rd_epoch_q;
    end
  end

  assign word_dbe = word_valid_q && dbe[copy_t'(CopyBank0+word_epoch_q)];

  // error words of the banks, captured from the shadow during the load
  word_t [1:0] error_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_word_q <= '0;
    end else if (load_write_q && load_write_index_q == load_error_index_q) begin
      error_word_q[load_bank_q] <= rdata[CopyShadow];
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_o = lgs_action_word_t'(word_dbe ? error_word_q[word_epoch_q] :
                                                rdata[copy_t'(CopyBank0+word_epoch_q)]);

  `LGS_ASSERT_NEVER(LoadWhileBusy_A, commit_i.load && loading, clk_i, !rst_ni)
  `LGS_ASSERT(BusyExact_A, busy_o == loading, clk_i, !rst_ni)
  `LGS_ASSERT(InitDoneExact_A, init_done_o == !sweep_active_q, clk_i, !rst_ni)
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
