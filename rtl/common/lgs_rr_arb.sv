`include "lgs_assert.svh"

module lgs_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic [N-1:0]    req_i,
  input  logic            advance_i,
  output logic [N-1:0]    gnt_o,
  output logic [IdxW-1:0] gnt_idx_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;

  // lowest set bit at or above the pointer, else lowest overall
  assign masked_req  = req_i & mask_q;
  assign pick_masked = masked_req & (~masked_req + 1'b1);
  assign pick_all    = req_i & (~req_i + 1'b1);
  assign gnt_o       = (masked_req != '0) ? pick_masked : pick_all;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) gnt_idx_o = IdxW'(i);
    end
  end

  // pointer moves past the granted requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (req_i != '0)) begin
      mask_q <= ~((gnt_o << 1) - 1'b1);
    end
  end

  `LGS_ASSERT(OneHot_A, $onehot0(gnt_o), clk_i, !rst_ni)
  `LGS_ASSERT(GrantReq_A, (gnt_o & ~req_i) == '0, clk_i, !rst_ni)
  `LGS_ASSERT(NoStarve_A, (req_i != '0) |-> (gnt_o != '0), clk_i, !rst_ni)

endmodule
