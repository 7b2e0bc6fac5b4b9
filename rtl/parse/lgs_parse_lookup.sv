`include "lgs_assert.svh"

module lgs_parse_lookup
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic              [ParseTcamEntries-1:0]           valid_i,
    input  logic              [ParseTcamEntries-1:0][KeyW-1:0] value_i,
    input  logic              [ParseTcamEntries-1:0][KeyW-1:0] mask_i,
    input  lgs_parse_action_t [ParseTcamEntries-1:0]           action_i,
    input  logic              [            KeyW-1:0]           key_i,
    output logic              [ParseTcamEntries-1:0]           match_o,
    input  logic              [ParseTcamEntries-1:0]           match_i,
    output logic                                               hit_o,
    output lgs_parse_action_t                                  action_o
);

  // compare and priority in the key cycle, so the match cycle only reads the entry
  logic [ParseTcamEntries-1:0] hits;
  logic [ParseTcamEntries-1:0] below;

  for (genvar i = 0; i < ParseTcamEntries; i++) begin : g_entry
    assign hits[i] = valid_i[i] && (((value_i[i] ^ key_i) & mask_i[i]) == '0);
  end

  // a hit below each entry, as a prefix or of log depth
  always_comb begin
    below = hits << 1;
    for (int span = 1; span < ParseTcamEntries; span = span * 2) begin
      below = below | (below << span);
    end
  end

  assign match_o = hits & ~below;

  // read of the one entry marked in the registered vector
  always_comb begin
    action_o = '0;
    for (int i = 0; i < ParseTcamEntries; i++) begin
      action_o = action_o | (match_i[i] ? action_i[i] : '0);
    end
  end

  assign hit_o = |match_i;

  `LGS_ASSERT_KNOWN(HitKnown_A, hit_o, clk_i, !rst_ni)
  `LGS_ASSERT(OneEntry_A, $onehot0(match_o), clk_i, !rst_ni)

endmodule
