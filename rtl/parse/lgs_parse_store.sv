`include "lgs_assert.svh"

module lgs_parse_store
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic              [BlockW-1:0]                             block_i,
    // parse targets are not stage-addressed and every chunk is written as it arrives
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_cfg_wr_t                                                cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                       copy_i,
    input  logic                                                       copy_bank_i,
    output logic              [       1:0][BlockEntries-1:0]           valid_o,
    output logic              [       1:0][BlockEntries-1:0][KeyW-1:0] value_o,
    output logic              [       1:0][BlockEntries-1:0][KeyW-1:0] mask_o,
    output lgs_parse_action_t [       1:0][BlockEntries-1:0]           action_o
);

  localparam int unsigned LocalIdxW = $clog2(BlockEntries);

  lgs_parse_entry_t [             1:0][BlockEntries-1:0]      bank_q;
  lgs_parse_entry_t [BlockEntries-1:0]                        shadow_q;
  logic             [             1:0][BlockEntries-1:0][1:0] la_used_q;
  logic                                                       entry_wr;

  assign entry_wr = cfg_i.valid && (cfg_i.target == CfgParseEntry) &&
                    (cfg_i.index < CfgIndexW'(ParseTcamEntries)) &&
                    (cfg_i.index[EntryIdxW-1:LocalIdxW] == block_i) &&
                    (cfg_i.chunk < CfgChunkW'(EntryChunks));

  // shadow
  for (genvar i = 0; i < BlockEntries; i++) begin : g_shadow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[i] <= '0;
      end else begin
        for (int c = 0; c < EntryChunks; c++) begin
          if (entry_wr && (cfg_i.index[LocalIdxW-1:0] == LocalIdxW'(i)) &&
              (cfg_i.chunk == CfgChunkW'(c))) begin
            shadow_q[i][c*CfgDataW+:CfgDataW] <= cfg_i.data;
          end
        end
      end
    end
  end

  // lookahead halves an entry reads, decoded at the copy to keep it off the step
  logic [BlockEntries-1:0][1:0] la_used;

  always_comb begin
    for (int i = 0; i < BlockEntries; i++) begin
      logic [LookaheadW-1:0] used;
      used = shadow_q[i].mask_la;
      if (shadow_q[i].shift_len) begin
        used |= (LookaheadW'((33'h1 << ({1'b0, shadow_q[i].len_width_m1} + 5'd1)) - 1'b1)) <<
            shadow_q[i].len_pos;
      end
      la_used[i] = {|used[31:16], |used[15:0]};
    end
  end

  // commit copy into the bank that no frame reads
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar i = 0; i < BlockEntries; i++) begin : g_entry
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_q[b][i]    <= '0;
          la_used_q[b][i] <= '0;
        end else if (copy_i && (copy_bank_i == 1'(b))) begin
          bank_q[b][i]    <= shadow_q[i];
          la_used_q[b][i] <= la_used[i];
        end
      end
    end
  end

  // match fields and actions of both banks
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < BlockEntries; i++) begin
        // the reserved bits are written as zero and ignored
        /* verilator lint_off UNUSEDSIGNAL */
        lgs_parse_entry_t e;
        /* verilator lint_on UNUSEDSIGNAL */
        e                           = bank_q[b][i];
        valid_o[b][i]               = e.valid;
        value_o[b][i]               = {e.value_state, e.value_la};
        mask_o[b][i]                = {e.mask_state, e.mask_la};
        action_o[b][i].la_used      = la_used_q[b][i];
        action_o[b][i].fx           = e.fx;
        action_o[b][i].mark         = e.mark;
        action_o[b][i].csum         = e.csum;
        action_o[b][i].stack_max    = e.stack_max;
        action_o[b][i].stack_stride = e.stack_stride;
        action_o[b][i].stack_id     = e.stack_id;
        action_o[b][i].stack_en     = e.stack_en;
        action_o[b][i].run_dst      = e.run_dst;
        action_o[b][i].run_len      = e.run_len;
        action_o[b][i].run_off      = e.run_off;
        action_o[b][i].lc_add       = e.lc_add;
        action_o[b][i].lc_off       = e.lc_off;
        action_o[b][i].lc_en        = e.lc_en;
        action_o[b][i].len_min      = e.len_min;
        action_o[b][i].len_scale    = e.len_scale;
        action_o[b][i].len_width_m1 = e.len_width_m1;
        action_o[b][i].len_pos      = e.len_pos;
        action_o[b][i].shift        = e.shift;
        action_o[b][i].shift_len    = e.shift_len;
        action_o[b][i].next_off1    = e.next_off1;
        action_o[b][i].next_off0    = e.next_off0;
        action_o[b][i].next_state   = e.next_state;
        action_o[b][i].accept       = e.accept;
      end
    end
  end

  `LGS_ASSERT_INIT(EntryFits_A, $bits(lgs_parse_entry_t) == EntryW)
  `LGS_ASSERT_INIT(WholeBlocks_A, NumBlocks * BlockEntries == ParseTcamEntries)
  `LGS_ASSERT_KNOWN(CopyKnown_A, copy_i, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(CopyBankKnown_A, copy_i && copy_bank_i, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(BlockKnown_A, block_i, clk_i, !rst_ni)

endmodule
