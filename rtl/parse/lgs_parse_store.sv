`include "lgs_assert.svh"

module lgs_parse_store
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic              [      BlockW-1:0]           block_i,
    // parse targets are not stage-addressed and every chunk is written as it arrives
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_cfg_wr_t                                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           copy_i,
    output logic              [BlockEntries-1:0]           valid_o,
    output logic              [BlockEntries-1:0][KeyW-1:0] value_o,
    output logic              [BlockEntries-1:0][KeyW-1:0] mask_o,
    output lgs_parse_action_t [BlockEntries-1:0]           action_o
);

  localparam int unsigned LocalIdxW = $clog2(BlockEntries);

  lgs_parse_entry_t [BlockEntries-1:0]      shadow_q;
  lgs_parse_entry_t [BlockEntries-1:0]      active_q;
  logic             [BlockEntries-1:0][1:0] la_used_q;
  logic                                     entry_wr;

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

  // commit copy
  for (genvar i = 0; i < BlockEntries; i++) begin : g_active
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[i]  <= '0;
        la_used_q[i] <= '0;
      end else if (copy_i) begin
        active_q[i]  <= shadow_q[i];
        la_used_q[i] <= la_used[i];
      end
    end
  end

  // match fields and actions
  always_comb begin
    for (int i = 0; i < BlockEntries; i++) begin
      // the reserved bits are written as zero and ignored
      /* verilator lint_off UNUSEDSIGNAL */
      lgs_parse_entry_t e;
      /* verilator lint_on UNUSEDSIGNAL */
      e                        = active_q[i];
      valid_o[i]               = e.valid;
      value_o[i]               = {e.value_state, e.value_la};
      mask_o[i]                = {e.mask_state, e.mask_la};
      action_o[i].la_used      = la_used_q[i];
      action_o[i].fx           = e.fx;
      action_o[i].mark         = e.mark;
      action_o[i].csum         = e.csum;
      action_o[i].stack_max    = e.stack_max;
      action_o[i].stack_stride = e.stack_stride;
      action_o[i].stack_id     = e.stack_id;
      action_o[i].stack_en     = e.stack_en;
      action_o[i].run_dst      = e.run_dst;
      action_o[i].run_len      = e.run_len;
      action_o[i].run_off      = e.run_off;
      action_o[i].lc_add       = e.lc_add;
      action_o[i].lc_off       = e.lc_off;
      action_o[i].lc_en        = e.lc_en;
      action_o[i].len_min      = e.len_min;
      action_o[i].len_scale    = e.len_scale;
      action_o[i].len_width_m1 = e.len_width_m1;
      action_o[i].len_pos      = e.len_pos;
      action_o[i].shift        = e.shift;
      action_o[i].shift_len    = e.shift_len;
      action_o[i].next_off1    = e.next_off1;
      action_o[i].next_off0    = e.next_off0;
      action_o[i].next_state   = e.next_state;
      action_o[i].accept       = e.accept;
    end
  end

  `LGS_ASSERT_INIT(EntryFits_A, $bits(lgs_parse_entry_t) == EntryW)
  `LGS_ASSERT_INIT(WholeBlocks_A, NumBlocks * BlockEntries == ParseTcamEntries)
  `LGS_ASSERT_KNOWN(CopyKnown_A, copy_i, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(BlockKnown_A, block_i, clk_i, !rst_ni)

endmodule
