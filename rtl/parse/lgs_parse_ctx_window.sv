`include "lgs_assert.svh"

module lgs_parse_ctx_window
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         we_i,
    input  logic [   WordIdxW-1:0]                       word_i,
    input  logic [CtxWinLanes-1:0][            7:0]      data_i,
    output logic [WindowWords-1:0][CtxWinLanes-1:0][7:0] window_o
);

  // the same byte lanes of every window word
  logic [WindowWords-1:0][CtxWinLanes-1:0][7:0] window_q;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < WindowWords; w++) begin
      if (we_i && (word_i == WordIdxW'(w))) begin
        window_q[w] <= data_i;
      end
    end
  end

  assign window_o = window_q;

  `LGS_ASSERT_INIT(LanesTileWord_A, BufWordBytes % CtxWinLanes == 0)

endmodule
