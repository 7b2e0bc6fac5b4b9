`include "lgs_assert.svh"

module lgs_parse_csum_slice
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [CsumHoldW-1:0] phv_i,
    output logic [CsumHoldW-1:0] phv_o
);

  localparam int unsigned Depth = CsumRegionLatency;

  // the phv waits beside the region sums
  logic [Depth-1:0][CsumHoldW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q[0] <= phv_i;
      for (int s = 1; s < Depth; s++) begin
        held_q[s] <= held_q[s-1];
      end
    end
  end

  assign phv_o = held_q[Depth-1];

`ifndef SYNTHESIS
  // cycles out of reset, up to the depth
  logic [Depth-1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      filled_q <= Depth'({filled_q, 1'b1});
    end
  end
`endif

  `LGS_ASSERT(Delay_A, filled_q[Depth-1] |-> phv_o == $past(phv_i, Depth), clk_i, !rst_ni)
  `LGS_ASSERT(ResetZero_A, !filled_q[Depth-1] |-> phv_o == '0, clk_i, !rst_ni)

endmodule
