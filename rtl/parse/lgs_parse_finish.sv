`include "lgs_assert.svh"

module lgs_parse_finish
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic              [CtxPerEngine-1:0]            done_i,
    input  logic              [CtxPerEngine-1:0][PortW-1:0] port_i,
    input  logic              [CtxPerEngine-1:0][ SeqW-1:0] seq_i,
    input  lgs_parse_result_t [CtxPerEngine-1:0]            result_i,
    input  logic                                            taken_i,
    output lgs_parse_offer_t                                offer_o,
    output lgs_parse_result_t                               result_o,
    output logic              [CtxPerEngine-1:0]            free_o
);

  localparam int unsigned PaddedW = FinishSlices * FinishSliceW;

  logic [CtxPerEngine-1:0] capture;

  // offer, claims and frees
  lgs_parse_finish_offer u_offer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .done_i   (done_i),
      .port_i   (port_i),
      .seq_i    (seq_i),
      .taken_i  (taken_i),
      .offer_o  (offer_o),
      .capture_o(capture),
      .free_o   (free_o)
  );

  // result register, one slice of the flattened result per leaf
  logic [CtxPerEngine-1:0][PaddedW-1:0] result_in;
  logic [     PaddedW-1:0]              result_out;

  for (genvar l = 0; l < CtxPerEngine; l++) begin : g_ctx
    assign result_in[l] = PaddedW'(result_i[l]);
  end

  for (genvar s = 0; s < FinishSlices; s++) begin : g_slice
    logic [CtxPerEngine-1:0][FinishSliceW-1:0] slice_in;

    for (genvar l = 0; l < CtxPerEngine; l++) begin : g_ctx
      assign slice_in[l] = result_in[l][s*FinishSliceW+:FinishSliceW];
    end

    lgs_parse_finish_slice u_slice (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .capture_i(capture),
        .result_i (slice_in),
        .result_o (result_out[s*FinishSliceW+:FinishSliceW])
    );
  end

  assign result_o = lgs_parse_result_t'(result_out[ResultW-1:0]);

  if (PaddedW > ResultW) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^result_out[PaddedW-1:ResultW];
  end

  `LGS_ASSERT(OfferFrame_A,
              offer_o.valid && capture == '0 |-> result_o.kind inside {SlotPkt, SlotDrop, SlotPunt},
              clk_i, !rst_ni)

endmodule
