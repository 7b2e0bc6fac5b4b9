`include "lgs_assert.svh"

module lgs_parse_hit
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  lgs_parse_key_t                                key_i,
    input  lgs_parse_action_t [1:0][ParseTcamEntries-1:0] action_i,
    output lgs_parse_read_t                               read_o
);

  localparam int unsigned Levels = $clog2(ParseTcamEntries);

  // actions of the bank of the frame in the read cycle
  lgs_parse_action_t [ParseTcamEntries-1:0] action;

  assign action = action_i[key_i.bank];

  // first hit, one pair level at a time, the lower entry of a pair winning
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Width = ParseTcamEntries >> l;

    logic              [Width-1:0] any;
    lgs_parse_action_t [Width-1:0] entry;

    if (l == 0) begin : g_leaf
      assign any   = key_i.hits;
      assign entry = action;
    end else begin : g_pair
      for (genvar i = 0; i < Width; i++) begin : g_node
        assign any[i] = g_level[l-1].any[2*i] || g_level[l-1].any[2*i+1];
        assign entry[i] = g_level[l-1].any[2*i] ? g_level[l-1].entry[2*i] :
            g_level[l-1].entry[2*i+1];
      end
    end
  end

  lgs_parse_read_t read_d;
  lgs_parse_read_t read_q;

  always_comb begin
    read_d.valid     = key_i.valid;
    read_d.ctx       = key_i.ctx;
    read_d.lookahead = key_i.lookahead;
    read_d.trunc0    = key_i.trunc0;
    read_d.trunc1    = key_i.trunc1;
    read_d.hit       = g_level[Levels].any[0];
    read_d.action    = read_d.hit ? g_level[Levels].entry[0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= read_d;
    end
  end

  assign read_o = read_q;

  `LGS_ASSERT_KNOWN(HitKnown_A, read_q.valid && read_q.hit, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(WholeTree_A, ParseTcamEntries == (1 << Levels))

endmodule
