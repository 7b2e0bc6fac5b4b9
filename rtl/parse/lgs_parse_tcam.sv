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
    output lgs_parse_entry_t  [NumEngines-1:0]                       entry_o,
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

  // lookup ports, one per engine: the compare runs in the key cycle and the priority encode
  // and entry read in the match cycle, from the registered match vector
  for (genvar e = 0; e < NumEngines; e++) begin : g_lookup
    logic [EntryIdxW-1:0] win;

    for (genvar i = 0; i < ParseTcamEntries; i++) begin : g_entry
      assign match_o[e][i] = active_q[i].valid &&
                             ((({active_q[i].value_state, active_q[i].value_la} ^ key_i[e]) &
                               {active_q[i].mask_state, active_q[i].mask_la}) == '0);
    end

    always_comb begin
      win = '0;
      for (int i = ParseTcamEntries - 1; i >= 0; i--) begin
        if (match_i[e][i]) win = EntryIdxW'(i);
      end
    end

    assign hit_o[e]    = |match_i[e];
    assign entry_o[e]  = active_q[win];
    assign policy_o[e] = policy_active_q[policy_state_i[e]];
  end

  `LGS_ASSERT_NEVER(
      CfgChunkRange_A,
      cfg_i.valid && (cfg_i.target == CfgParseEntry) && (cfg_i.chunk >= CfgChunkW'(EntryChunks)),
      clk_i, !rst_ni)
  `LGS_ASSERT_INIT(EntryFits_A, $bits(lgs_parse_entry_t) == EntryW)
  `LGS_ASSERT_KNOWN(CopyKnown_A, copy_i, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(HitKnown_A, hit_o, clk_i, !rst_ni)

endmodule
