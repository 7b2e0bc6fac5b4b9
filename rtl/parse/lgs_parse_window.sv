`include "lgs_assert.svh"

module lgs_parse_window
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          valid_i,
    input  logic [      LocalW-1:0]                       ctx_i,
    input  logic [CtxPerEngine-1:0][WindowBytes-1:0][7:0] window_i,
    output logic [ WindowBytes-1:0][            7:0]      window_o
);

  // window of the context in the use cycle. a stepping context has its whole window, so the
  // copy is still exact when the extract reads it one cycle later
  logic [WindowBytes-1:0][7:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else begin
      window_q <= window_i[ctx_i];
    end
  end

  assign window_o = window_q;

  `LGS_ASSERT_KNOWN(CtxKnown_A, ctx_i, clk_i, !rst_ni)
  `LGS_ASSERT(CtxInRange_A, valid_i |-> (int'(ctx_i) < CtxPerEngine), clk_i, !rst_ni)

endmodule
