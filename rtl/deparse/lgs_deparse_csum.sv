`include "lgs_assert.svh"

module lgs_deparse_csum
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  lgs_csum_info_t csum_i,
    input  lgs_image_t     image_i,
    output lgs_image_t     image_o
);

  // slot side information along the image
  logic           [  CsumDoneStage:CsumOuterStage] valid_q;
  lgs_csum_info_t [  CsumDoneStage:CsumOuterStage] csum_q;
  lgs_image_t     [CsumDoneStage:CsumOuterStage+1] image_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= ($bits(valid_q))'({valid_q, valid_i});
    end
  end

  always_ff @(posedge clk_i) begin
    csum_q  <= ($bits(csum_q))'({csum_q, csum_i});
    image_q <= ($bits(image_q))'({image_q, image_i});
  end

  // outer l4 checksum, which covers the inner results
  logic                outer_en;
  logic [CsumPosW-1:0] outer_pos;
  logic [        15:0] outer_csum;

  lgs_deparse_l4 u_outer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .level_i(csum_i[CsumOuter]),
      .image_i(image_i),
      .en_o   (outer_en),
      .pos_o  (outer_pos),
      .csum_o (outer_csum)
  );

  assign image_o = put_word(image_q[CsumDoneStage], outer_en, outer_pos, outer_csum);

  `LGS_ASSERT(OuterInTime_A, outer_en |-> valid_q[CsumDoneStage], clk_i, !rst_ni)
  `LGS_ASSERT(OuterKind_A, outer_en |-> csum_q[CsumDoneStage][CsumOuter].l4_kind != L4None, clk_i,
              !rst_ni)
  `LGS_ASSERT_INIT(StepLength_A, CsumDoneStage - CsumOuterStage == CsumRegionLatency + 1)

endmodule
