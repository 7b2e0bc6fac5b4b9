`include "lgs_assert.svh"

module lgs_parse_policy
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // parse targets are not stage-addressed
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_cfg_wr_t                                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                copy_i,
    input  logic                                                copy_bank_i,
    input  logic              [NumEngines-1:0][ParseStateW-1:0] state_i,
    input  logic              [NumEngines-1:0]                  bank_i,
    output lgs_policy_e       [NumEngines-1:0]                  policy_o,
    output lgs_parse_global_t [           1:0]                  global_o
);

  lgs_policy_e       [           1:0][NumStates-1:0] bank_q;
  lgs_policy_e       [ NumStates-1:0]                shadow_q;
  lgs_policy_e       [NumEngines-1:0]                policy_q;
  lgs_parse_global_t                                 global_shadow_q;
  lgs_parse_global_t [           1:0]                global_bank_q;
  lgs_parse_global_t                                 global_reset;
  logic                                              policy_wr;
  logic                                              global_wr;

  always_comb begin
    global_reset = '0;
    for (int p = 0; p < NumPorts; p++) begin
      global_reset.share[p] = ShareW'(ShareReset);
    end
  end

  assign policy_wr = cfg_i.valid && (cfg_i.target == CfgParsePolicy) &&
                     (cfg_i.index < CfgIndexW'(NumStates)) && (cfg_i.chunk == '0);
  assign global_wr = cfg_i.valid && (cfg_i.target == CfgParseGlobal) &&
                     (cfg_i.index == '0) && (cfg_i.chunk == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q        <= {NumStates{PolicyDrop}};
      bank_q          <= {2 * NumStates{PolicyDrop}};
      global_shadow_q <= global_reset;
      global_bank_q   <= {2{global_reset}};
      policy_q        <= {NumEngines{PolicyDrop}};
    end else begin
      if (policy_wr) begin
        shadow_q[cfg_i.index[ParseStateW-1:0]] <= lgs_policy_e'(cfg_i.data[1:0]);
      end
      if (global_wr) begin
        global_shadow_q <= cfg_i.data[$bits(lgs_parse_global_t)-1:0];
      end

      // commit copy into the bank that no frame reads
      if (copy_i) begin
        bank_q[copy_bank_i]        <= shadow_q;
        global_bank_q[copy_bank_i] <= global_shadow_q;
      end

      // policy of the state of each engine's step, from the bank of its frame
      for (int e = 0; e < NumEngines; e++) begin
        policy_q[e] <= bank_q[bank_i[e]][state_i[e]];
      end
    end
  end

  assign policy_o = policy_q;
  assign global_o = global_bank_q;

  `LGS_ASSERT_KNOWN(CopyKnown_A, copy_i, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(CopyBankKnown_A, copy_i && copy_bank_i, clk_i, !rst_ni)

endmodule
