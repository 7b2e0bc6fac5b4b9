`include "lgs_assert.svh"

module lgs_deparse_csum
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  lgs_csum_info_t        csum_i,
    input  lgs_image_t            image_i,
    input  lgs_l4_part_t          part_i,
    input  logic                  region_valid_i,
    input  logic           [15:0] region_sum_i,
    output lgs_image_t            image_o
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

  // outer l4 checksum, computed beside this step over the inner results
  lgs_csum_patch_t                patch;
  logic                           patch_en_q;
  logic            [CsumPosW-1:0] patch_pos_q;
  logic            [        15:0] patch_value_q;
  logic                           outer_en;
  logic            [CsumPosW-1:0] outer_pos;
  logic            [        15:0] outer_csum;

  assign patch = l4_patch(region_valid_i, region_sum_i, part_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patch_en_q <= 1'b0;
    end else begin
      patch_en_q <= patch.en;
    end
  end

  always_ff @(posedge clk_i) begin
    patch_pos_q   <= patch.pos;
    patch_value_q <= patch.value;
  end

  assign outer_en = patch_en_q;
  assign outer_pos = patch_pos_q;
  assign outer_csum = patch_value_q;

  assign image_o = put_word(image_q[CsumDoneStage], outer_en, outer_pos, outer_csum);

  `LGS_ASSERT(OuterInTime_A, outer_en |-> valid_q[CsumDoneStage], clk_i, !rst_ni)
  `LGS_ASSERT(OuterKind_A, outer_en |-> csum_q[CsumDoneStage][CsumOuter].l4_kind != L4None, clk_i,
              !rst_ni)
  `LGS_ASSERT(SumsTogether_A, region_valid_i == part_i.valid, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(StepLength_A, CsumDoneStage - CsumOuterStage == CsumRegionLatency + 1)

endmodule
