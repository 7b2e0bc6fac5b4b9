`include "lgs_assert.svh"

module lgs_parse_finish_slice
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [CtxPerEngine-1:0]                   capture_i,
    input  logic [CtxPerEngine-1:0][FinishSliceW-1:0] result_i,
    output logic [FinishSliceW-1:0]                   result_o
);

  logic [FinishSliceW-1:0] captured;
  logic [FinishSliceW-1:0] result_q;

  // the select is one-hot, which maps onto far fewer cells than an indexed read
  always_comb begin
    captured = '0;
    for (int l = 0; l < CtxPerEngine; l++) begin
      captured |= result_i[l] & {FinishSliceW{capture_i[l]}};
    end
  end

  // the result is taken a cycle after the offer, so that it holds the writes of the last
  // step, which are made at the end of the cycle the offer is chosen in
  always_ff @(posedge clk_i) begin
    if (capture_i != '0) begin
      result_q <= captured;
    end
  end

  assign result_o = result_q;

  `LGS_ASSERT(OneCapture_A, $onehot0(capture_i), clk_i, !rst_ni)

endmodule
