`include "lgs_assert.svh"

module lgs_exact_cover
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             lookup_i,
    input logic             [ExactKeyW-1:0] lookup_key_i,
    input logic             [  NumWays-1:0] write_i,
    input lgs_exact_entry_t [  NumWays-1:0] entry_i,
    input logic             [ExactKeyW-1:0] request_key_i
);

  localparam int unsigned Window = 4;

  logic                 moved;
  logic [ExactKeyW-1:0] moved_key;
  logic [ExactKeyW-1:0] moved_key_q;
  logic [          2:0] moved_age_q;
  logic                 recent;
  logic                 during;

  // a write of an entry other than the requested key is a move
  always_comb begin
    moved     = 1'b0;
    moved_key = moved_key_q;
    for (int w = 0; w < NumWays; w++) begin
      if (write_i[w] && entry_i[w].valid && entry_i[w].key != request_key_i) begin
        moved     = 1'b1;
        moved_key = entry_i[w].key;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_key_q <= '0;
      moved_age_q <= '1;
    end else begin
      moved_key_q <= moved_key;
      if (moved) begin
        moved_age_q <= '0;
      end else if (moved_age_q != '1) begin
        moved_age_q <= moved_age_q + 1'b1;
      end
    end
  end

  // a lookup of the moved key within a few cycles of its move
  assign recent = moved_age_q < 3'(Window) && lookup_key_i == moved_key_q;
  assign during = lookup_i && ((moved && lookup_key_i == moved_key) || recent);

  `LGS_COVER(LookupDuringMove_C, during, clk_i, !rst_ni)

endmodule

bind lgs_exact lgs_exact_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lookup_i     (lkp_valid_i),
    .lookup_key_i (lkp_key_i),
    .write_i      (u_engine.b_we_o),
    .entry_i      (u_engine.b_entry_o),
    .request_key_i(u_engine.req_q.key)
);
