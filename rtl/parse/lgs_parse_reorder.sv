`include "lgs_assert.svh"

module lgs_parse_reorder
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  lgs_parse_store_op_t                  op_i,
    input  lgs_parse_result_t   [NumEngines-1:0] result_i,
    output lgs_parse_result_t                    rdata_o
);

  localparam int unsigned ResultW = $bits(lgs_parse_result_t);

  lgs_parse_result_t               entry;
  logic              [ResultW-1:0] wdata;
  logic              [ResultW-1:0] rdata;

  // an and-or over the decoded engine maps onto far fewer cells than an indexed read of
  // the wide result
  always_comb begin
    entry = '0;
    for (int e = 0; e < NumEngines; e++) begin
      entry |= result_i[e] & {ResultW{op_i.engine == EngineW'(e)}};
    end
  end

  assign wdata = entry;

  lgs_ram_sp #(
      .WIDTH(ResultW),
      .DEPTH(ReorderDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (op_i.req),
      .we_i   (op_i.we),
      .addr_i (op_i.addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  assign rdata_o = rdata;

  `LGS_ASSERT(WriteFrame_A, op_i.req && op_i.we |-> entry.kind inside {SlotPkt, SlotDrop, SlotPunt},
              clk_i, !rst_ni)

endmodule
