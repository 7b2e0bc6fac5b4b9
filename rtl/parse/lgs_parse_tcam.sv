`include "lgs_assert.svh"

module lgs_parse_tcam
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // parse targets are not stage-addressed and every chunk is written as it arrives
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_cfg_wr_t                                              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                     copy_i,
    input  logic              [NumEngines-1:0][            KeyW-1:0] key_i,
    output logic              [NumEngines-1:0][ParseTcamEntries-1:0] match_o,
    input  logic              [NumEngines-1:0][ParseTcamEntries-1:0] match_i,
    output logic              [NumEngines-1:0]                       hit_o,
    output lgs_parse_action_t [NumEngines-1:0]                       action_o,
    input  logic              [NumEngines-1:0][     ParseStateW-1:0] policy_state_i,
    output lgs_policy_e       [NumEngines-1:0]                       policy_o,
    output lgs_parse_global_t                                        global_o
);

  lgs_parse_entry_t  [ParseTcamEntries-1:0] shadow_q;
  lgs_parse_entry_t  [ParseTcamEntries-1:0] active_q;
  lgs_policy_e       [       NumStates-1:0] policy_shadow_q;
  lgs_policy_e       [       NumStates-1:0] policy_active_q;
  lgs_parse_global_t                        global_shadow_q;
  lgs_parse_global_t                        global_active_q;
  lgs_parse_global_t                        global_reset;

  logic                                     entry_wr;
  logic                                     policy_wr;
  logic                                     global_wr;

  always_comb begin
    global_reset = '0;
    for (int p = 0; p < NumPorts; p++) begin
      global_reset.share[p] = ShareW'(ShareReset);
    end
  end

  // configuration beats
  assign entry_wr  = cfg_i.valid && (cfg_i.target == CfgParseEntry) &&
                     (cfg_i.index < CfgIndexW'(ParseTcamEntries)) &&
                     (cfg_i.chunk < CfgChunkW'(EntryChunks));
  assign policy_wr = cfg_i.valid && (cfg_i.target == CfgParsePolicy) &&
                     (cfg_i.index < CfgIndexW'(NumStates)) && (cfg_i.chunk == '0);
  assign global_wr = cfg_i.valid && (cfg_i.target == CfgParseGlobal) &&
                     (cfg_i.index == '0) && (cfg_i.chunk == '0);

  for (genvar i = 0; i < ParseTcamEntries; i++) begin : g_shadow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[i] <= '0;
      end else begin
        for (int c = 0; c < EntryChunks; c++) begin
          if (entry_wr && (cfg_i.index[EntryIdxW-1:0] == EntryIdxW'(i)) &&
              (cfg_i.chunk == CfgChunkW'(c))) begin
            shadow_q[i][c*CfgDataW+:CfgDataW] <= cfg_i.data;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_shadow_q <= {NumStates{PolicyDrop}};
      global_shadow_q <= global_reset;
    end else begin
      if (policy_wr) begin
        policy_shadow_q[cfg_i.index[ParseStateW-1:0]] <= lgs_policy_e'(cfg_i.data[1:0]);
      end
      if (global_wr) begin
        global_shadow_q <= cfg_i.data[$bits(lgs_parse_global_t)-1:0];
      end
    end
  end

  // commit copy
  for (genvar i = 0; i < ParseTcamEntries; i++) begin : g_active
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[i] <= '0;
      end else if (copy_i) begin
        active_q[i] <= shadow_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_active_q <= {NumStates{PolicyDrop}};
      global_active_q <= global_reset;
    end else if (copy_i) begin
      policy_active_q <= policy_shadow_q;
      global_active_q <= global_shadow_q;
    end
  end

  assign global_o = global_active_q;

  // match fields and actions of the active copy, with the lookahead bits each entry reads
  logic              [ParseTcamEntries-1:0]           entry_valid;
  logic              [ParseTcamEntries-1:0][KeyW-1:0] entry_value;
  logic              [ParseTcamEntries-1:0][KeyW-1:0] entry_mask;
  lgs_parse_action_t [ParseTcamEntries-1:0]           entry_action;

  always_comb begin
    for (int i = 0; i < ParseTcamEntries; i++) begin
      // the reserved bits are written as zero and ignored
      /* verilator lint_off UNUSEDSIGNAL */
      lgs_parse_entry_t e;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [LookaheadW-1:0] used;
      e = active_q[i];
      used = e.mask_la;
      if (e.shift_len) begin
        used |= (LookaheadW'((33'h1 << ({1'b0, e.len_width_m1} + 5'd1)) - 1'b1)) << e.len_pos;
      end
      entry_valid[i]               = e.valid;
      entry_value[i]               = {e.value_state, e.value_la};
      entry_mask[i]                = {e.mask_state, e.mask_la};
      entry_action[i].la_used      = {|used[31:16], |used[15:0]};
      entry_action[i].fx           = e.fx;
      entry_action[i].mark         = e.mark;
      entry_action[i].csum         = e.csum;
      entry_action[i].stack_max    = e.stack_max;
      entry_action[i].stack_stride = e.stack_stride;
      entry_action[i].stack_id     = e.stack_id;
      entry_action[i].stack_en     = e.stack_en;
      entry_action[i].run_dst      = e.run_dst;
      entry_action[i].run_len      = e.run_len;
      entry_action[i].run_off      = e.run_off;
      entry_action[i].lc_add       = e.lc_add;
      entry_action[i].lc_off       = e.lc_off;
      entry_action[i].lc_en        = e.lc_en;
      entry_action[i].len_min      = e.len_min;
      entry_action[i].len_scale    = e.len_scale;
      entry_action[i].len_width_m1 = e.len_width_m1;
      entry_action[i].len_pos      = e.len_pos;
      entry_action[i].shift        = e.shift;
      entry_action[i].shift_len    = e.shift_len;
      entry_action[i].next_off1    = e.next_off1;
      entry_action[i].next_off0    = e.next_off0;
      entry_action[i].next_state   = e.next_state;
      entry_action[i].accept       = e.accept;
    end
  end

  // lookup ports, one per engine
  for (genvar e = 0; e < NumEngines; e++) begin : g_lookup
    lgs_parse_lookup u_lookup (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (entry_valid),
        .value_i (entry_value),
        .mask_i  (entry_mask),
        .action_i(entry_action),
        .key_i   (key_i[e]),
        .match_o (match_o[e]),
        .match_i (match_i[e]),
        .hit_o   (hit_o[e]),
        .action_o(action_o[e])
    );

    assign policy_o[e] = policy_active_q[policy_state_i[e]];
  end

  `LGS_ASSERT_NEVER(
      CfgChunkRange_A,
      cfg_i.valid && (cfg_i.target == CfgParseEntry) && (cfg_i.chunk >= CfgChunkW'(EntryChunks)),
      clk_i, !rst_ni)
  `LGS_ASSERT_INIT(EntryFits_A, $bits(lgs_parse_entry_t) == EntryW)
  `LGS_ASSERT_KNOWN(CopyKnown_A, copy_i, clk_i, !rst_ni)

endmodule
