`include "lgs_assert.svh"

module lgs_parse_reorder_slice
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  lgs_parse_store_op_t                                        op_i,
    input  logic                [   NumEngines-1:0][ReorderSliceW-1:0] result_i,
    output logic                [ReorderSliceW-1:0]                    rdata_o
);

  logic [ReorderSliceW-1:0] wdata;

  // an and-or over the decoded engine maps onto far fewer cells than an indexed read
  always_comb begin
    wdata = '0;
    for (int e = 0; e < NumEngines; e++) begin
      wdata |= result_i[e] & {ReorderSliceW{op_i.engine == EngineW'(e)}};
    end
  end

  lgs_ram_sp #(
      .WIDTH(ReorderSliceW),
      .DEPTH(ReorderDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (op_i.req),
      .we_i   (op_i.we),
      .addr_i (op_i.addr),
      .wdata_i(wdata),
      .rdata_o(rdata_o)
  );

  `LGS_ASSERT(EngineKnown_A, op_i.req && op_i.we |-> !$isunknown(op_i.engine), clk_i, !rst_ni)

endmodule
