`include "lgs_assert.svh"

module lgs_parse_tcam
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  lgs_cfg_wr_t                                               cfg_i,
    input  logic                                                      copy_i,
    output logic              [ParseTcamEntries-1:0]                  valid_o,
    output logic              [ParseTcamEntries-1:0][       KeyW-1:0] value_o,
    output logic              [ParseTcamEntries-1:0][       KeyW-1:0] mask_o,
    output lgs_parse_action_t [ParseTcamEntries-1:0]                  action_o,
    input  logic              [      NumEngines-1:0][ParseStateW-1:0] policy_state_i,
    output lgs_policy_e       [      NumEngines-1:0]                  policy_o,
    output lgs_parse_global_t                                         global_o
);

  // entry blocks
  for (genvar b = 0; b < NumBlocks; b++) begin : g_block
    lgs_parse_store u_store (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .block_i (BlockW'(b)),
        .cfg_i   (cfg_i),
        .copy_i  (copy_i),
        .valid_o (valid_o[b*BlockEntries+:BlockEntries]),
        .value_o (value_o[b*BlockEntries+:BlockEntries]),
        .mask_o  (mask_o[b*BlockEntries+:BlockEntries]),
        .action_o(action_o[b*BlockEntries+:BlockEntries])
    );
  end

  // error policies and global settings
  lgs_parse_policy u_policy (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg_i),
      .copy_i  (copy_i),
      .state_i (policy_state_i),
      .policy_o(policy_o),
      .global_o(global_o)
  );

  `LGS_ASSERT_NEVER(
      CfgChunkRange_A,
      cfg_i.valid && (cfg_i.target == CfgParseEntry) && (cfg_i.chunk >= CfgChunkW'(EntryChunks)),
      clk_i, !rst_ni)

endmodule
