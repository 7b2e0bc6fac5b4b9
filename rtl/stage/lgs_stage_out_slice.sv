`include "lgs_assert.svh"

module lgs_stage_out_slice
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic               [  OutSliceW-1:0]       slice_i,
    input  lgs_phv_slice_t                             phv_i,
    input  lgs_stateful_dest_t                         dest_i,
    input  logic               [    NumSalu-1:0]       salu_valid_i,
    input  logic               [    NumSalu-1:0][31:0] salu_value_i,
    input  logic                                       color_valid_i,
    input  logic               [     ColorW-1:0]       color_i,
    input  logic                                       own_i,
    input  logic               [CtrlResultW-1:0]       ctrl_result_i,
    output lgs_phv_slice_t                             phv_o
);

  localparam int unsigned LocalW = $clog2(OutSliceCnts);
  localparam int unsigned IndexW = LocalW + OutSliceW;
  localparam int unsigned CtrlWords = CtrlResultW / 32;
  localparam int unsigned CtrlWordW = $clog2(CtrlWords);

  // the slice number is the top of the container index
  function automatic lgs_phv_slice_t write_container(
      lgs_phv_slice_t phv, logic [OutSliceW-1:0] slice, lgs_cnt_id_t id, logic [31:0] value);
    logic [LocalW-1:0] local_idx;
    local_idx = id.idx[LocalW-1:0];
    if (id.idx[LocalW+:OutSliceW] == slice) begin
      unique case (id.cls)
        CntB:    phv.b[local_idx] = value[7:0];
        CntH:    phv.h[local_idx] = value[15:0];
        CntW:    phv.w[local_idx] = value;
        default: ;
      endcase
    end
    return phv;
  endfunction

  // control result words held by this slice
  logic [   CtrlWords-1:0][31:0] ctrl_words;
  logic [OutSliceCnts-1:0]       ctrl_hit;
  logic [OutSliceCnts-1:0][31:0] ctrl_value;

  assign ctrl_words = ctrl_result_i;

  for (genvar c = 0; c < OutSliceCnts; c++) begin : g_ctrl
    logic [IndexW-1:0] index;
    logic [IndexW-1:0] word;

    assign index         = {slice_i, LocalW'(c)};
    assign word          = index - IndexW'(CtrlResultW0);
    assign ctrl_hit[c]   = index >= IndexW'(CtrlResultW0) && word < IndexW'(CtrlWords);
    assign ctrl_value[c] = ctrl_words[word[CtrlWordW-1:0]];
  end

  // stateful results, meter colour last, then the control result
  lgs_phv_slice_t phv_d;

  always_comb begin
    phv_d = phv_i;
    for (int unsigned a = 0; a < NumSalu; a++) begin
      if (dest_i.salu_en[a] && salu_valid_i[a]) begin
        phv_d = write_container(phv_d, slice_i, dest_i.salu_dst[a], salu_value_i[a]);
      end
    end
    if (dest_i.color_en && color_valid_i) begin
      phv_d = write_container(phv_d, slice_i, dest_i.color_dst, 32'(color_i));
    end
    if (own_i) begin
      for (int unsigned c = 0; c < OutSliceCnts; c++) begin
        if (ctrl_hit[c]) begin
          phv_d.w[c] = ctrl_value[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    phv_o <= phv_d;
  end

  `LGS_ASSERT_INIT(SliceSplit_A, OutSliceCnts * OutSlices == NumW && NumH == NumW && NumB == NumW)
  `LGS_ASSERT_INIT(SliceIndex_A, (1 << IndexW) == NumW)
  `LGS_ASSERT_INIT(IndexWidth_A, IndexW == $bits(lgs_cnt_id_t) - $bits(lgs_cnt_class_e))
  `LGS_ASSERT(SliceTied_A, $stable(slice_i), clk_i, !rst_ni)

endmodule
