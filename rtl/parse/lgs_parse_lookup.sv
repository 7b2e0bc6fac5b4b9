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

  localparam int unsigned Levels = $clog2(ParseTcamEntries);

  // compare only in the key cycle. the entry priority is resolved in the match cycle by the
  // read tree below, which picks the lower entry of every pair at no extra depth
  for (genvar i = 0; i < ParseTcamEntries; i++) begin : g_entry
    assign match_o[i] = valid_i[i] && (((value_i[i] ^ key_i) & mask_i[i]) == '0);
  end

  // read of the first hit, one pair level at a time
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Width = ParseTcamEntries >> l;

    logic              [Width-1:0] any;
    lgs_parse_action_t [Width-1:0] entry;

    if (l == 0) begin : g_leaf
      assign any   = match_i;
      assign entry = action_i;
    end else begin : g_pair
      for (genvar i = 0; i < Width; i++) begin : g_node
        assign any[i] = g_level[l-1].any[2*i] || g_level[l-1].any[2*i+1];
        assign entry[i] = g_level[l-1].any[2*i] ? g_level[l-1].entry[2*i] :
            g_level[l-1].entry[2*i+1];
      end
    end
  end

  assign hit_o    = g_level[Levels].any[0];
  assign action_o = hit_o ? g_level[Levels].entry[0] : '0;

  `LGS_ASSERT_KNOWN(HitKnown_A, hit_o, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(WholeTree_A, ParseTcamEntries == (1 << Levels))

endmodule
