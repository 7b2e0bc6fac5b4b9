`include "lgs_assert.svh"

module lgs_stage_out
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  lgs_meta_t                                  meta_i,
    input  logic                                       own_i,
    input  lgs_phv_t                                   phv_i,
    input  logic               [ NumHeaders-1:0]       hdr_set_i,
    input  logic               [ NumHeaders-1:0]       hdr_clear_i,
    input  lgs_stateful_dest_t                         dest_i,
    input  logic               [    NumSalu-1:0]       salu_valid_i,
    input  logic               [    NumSalu-1:0][31:0] salu_value_i,
    input  logic                                       color_valid_i,
    input  logic               [     ColorW-1:0]       color_i,
    input  logic               [CtrlResultW-1:0]       ctrl_result_i,
    input  lgs_status_e                                ctrl_status_i,
    output lgs_slot_t                                  slot_o
);

  // header valid bits and the control status
  lgs_meta_t meta_d;

  always_comb begin
    meta_d = meta_i;
    if (meta_i.kind == SlotPkt) begin
      meta_d.hdr_valid = (meta_i.hdr_valid & ~hdr_clear_i) | hdr_set_i;
    end
    if (own_i) begin
      meta_d.ctrl.status = ctrl_status_i;
    end
  end

  lgs_meta_t meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      meta_q <= meta_d;
    end
  end

  // phv registers, one slice per range of container indices
  lgs_phv_slice_t [OutSlices-1:0] slice_phv;
  lgs_phv_slice_t [OutSlices-1:0] slice_q;
  lgs_phv_t                       phv_q;

  always_comb begin
    for (int unsigned s = 0; s < OutSlices; s++) begin
      slice_phv[s].w = phv_i.w[s*OutSliceCnts+:OutSliceCnts];
      slice_phv[s].h = phv_i.h[s*OutSliceCnts+:OutSliceCnts];
      slice_phv[s].b = phv_i.b[s*OutSliceCnts+:OutSliceCnts];
      phv_q.w[s*OutSliceCnts+:OutSliceCnts] = slice_q[s].w;
      phv_q.h[s*OutSliceCnts+:OutSliceCnts] = slice_q[s].h;
      phv_q.b[s*OutSliceCnts+:OutSliceCnts] = slice_q[s].b;
    end
  end

  for (genvar s = 0; s < OutSlices; s++) begin : g_slice
    lgs_stage_out_slice u_slice (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .slice_i      (OutSliceW'(s)),
        .phv_i        (slice_phv[s]),
        .dest_i       (dest_i),
        .salu_valid_i (salu_valid_i),
        .salu_value_i (salu_value_i),
        .color_valid_i(color_valid_i),
        .color_i      (color_i),
        .own_i        (own_i),
        .ctrl_result_i(ctrl_result_i),
        .phv_o        (slice_q[s])
    );
  end

  assign slot_o = {meta_q, phv_q};

  `LGS_ASSERT(SaluResult_A, (dest_i.salu_en & ~salu_valid_i) == '0, clk_i, !rst_ni)
  `LGS_ASSERT(ColorResult_A, dest_i.color_en |-> color_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(OwnIsCtrl_A, own_i |-> meta_i.kind == SlotCtrl, clk_i, !rst_ni)

endmodule
