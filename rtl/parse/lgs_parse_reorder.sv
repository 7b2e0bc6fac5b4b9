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

  localparam int unsigned PaddedW = ReorderSlices * ReorderSliceW;

  // store, one slice of the flattened result and its own RAM per leaf
  logic [NumEngines-1:0][PaddedW-1:0] result_in;
  logic [   PaddedW-1:0]              rdata;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    assign result_in[e] = PaddedW'(result_i[e]);
  end

  for (genvar s = 0; s < ReorderSlices; s++) begin : g_slice
    logic [NumEngines-1:0][ReorderSliceW-1:0] slice_in;

    for (genvar e = 0; e < NumEngines; e++) begin : g_engine
      assign slice_in[e] = result_in[e][s*ReorderSliceW+:ReorderSliceW];
    end

    lgs_parse_reorder_slice u_slice (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .op_i    (op_i),
        .result_i(slice_in),
        .rdata_o (rdata[s*ReorderSliceW+:ReorderSliceW])
    );
  end

  assign rdata_o = lgs_parse_result_t'(rdata[ResultW-1:0]);

  if (PaddedW > ResultW) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata[PaddedW-1:ResultW];
  end

  // kind of the written entry
  logic [$bits(lgs_slot_kind_e)-1:0] entry_kind;

  always_comb begin
    entry_kind = '0;
    for (int e = 0; e < NumEngines; e++) begin
      entry_kind |= result_i[e].kind & {$bits(lgs_slot_kind_e) {op_i.engine == EngineW'(e)}};
    end
  end

  `LGS_ASSERT(WriteFrame_A, op_i.req && op_i.we |-> entry_kind inside {SlotPkt, SlotDrop, SlotPunt},
              clk_i, !rst_ni)

endmodule
