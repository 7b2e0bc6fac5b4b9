`include "lgs_assert.svh"

module lgs_parse_tcam
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  lgs_cfg_wr_t                                                        cfg_i,
    input  logic                                                               copy_i,
    input  logic                                                               copy_bank_i,
    output logic              [           1:0][ParseTcamEntries-1:0]           valid_o,
    output logic              [           1:0][ParseTcamEntries-1:0][KeyW-1:0] value_o,
    output logic              [           1:0][ParseTcamEntries-1:0][KeyW-1:0] mask_o,
    output lgs_parse_action_t [           1:0][ParseTcamEntries-1:0]           action_o,
    input  logic              [NumEngines-1:0][     ParseStateW-1:0]           policy_state_i,
    input  logic              [NumEngines-1:0]                                 policy_bank_i,
    output lgs_policy_e       [NumEngines-1:0]                                 policy_o,
    output lgs_parse_global_t [           1:0]                                 global_o
);

  // entry blocks, each holding its entries in both banks
  for (genvar b = 0; b < NumBlocks; b++) begin : g_block
    logic              [1:0][BlockEntries-1:0]           valid;
    logic              [1:0][BlockEntries-1:0][KeyW-1:0] value;
    logic              [1:0][BlockEntries-1:0][KeyW-1:0] mask;
    lgs_parse_action_t [1:0][BlockEntries-1:0]           action;

    lgs_parse_store u_store (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .block_i    (BlockW'(b)),
        .cfg_i      (cfg_i),
        .copy_i     (copy_i),
        .copy_bank_i(copy_bank_i),
        .valid_o    (valid),
        .value_o    (value),
        .mask_o     (mask),
        .action_o   (action)
    );

    for (genvar k = 0; k < 2; k++) begin : g_bank
      assign valid_o[k][b*BlockEntries+:BlockEntries]  = valid[k];
      assign value_o[k][b*BlockEntries+:BlockEntries]  = value[k];
      assign mask_o[k][b*BlockEntries+:BlockEntries]   = mask[k];
      assign action_o[k][b*BlockEntries+:BlockEntries] = action[k];
    end
  end

  // error policies and global settings
  lgs_parse_policy u_policy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .copy_i     (copy_i),
      .copy_bank_i(copy_bank_i),
      .state_i    (policy_state_i),
      .bank_i     (policy_bank_i),
      .policy_o   (policy_o),
      .global_o   (global_o)
  );

  `LGS_ASSERT_NEVER(
      CfgChunkRange_A,
      cfg_i.valid && (cfg_i.target == CfgParseEntry) && (cfg_i.chunk >= CfgChunkW'(EntryChunks)),
      clk_i, !rst_ni)

endmodule
