`include "lgs_assert.svh"

module lgs_deparse_csum
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
#(
    parameter int unsigned LEVEL = CsumOuter
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  valid_i,
    input lgs_csum_info_t        csum_i,
    input lgs_image_t            image_i,
    input lgs_l4_part_t          part_i,
    input logic                  region_valid_i,
    input logic           [15:0] region_sum_i,

    output logic           valid_o,
    output lgs_csum_info_t csum_o,
    output lgs_image_t     image_o
);

  localparam int unsigned StepStages = CsumRegionLatency + 1;

  // Side information is kept one cycle past the outputs for the checks below
  // only, so synthesis drops the last entry.
  logic           [StepStages+1:1] valid_q;
  lgs_csum_info_t [StepStages+1:1] csum_q;
  lgs_image_t     [  StepStages:1] image_q;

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

  // l4 checksum of this level, computed beside the image
  lgs_csum_patch_t                patch;
  logic                           patch_en_q;
  logic            [CsumPosW-1:0] patch_pos_q;
  logic            [        15:0] patch_value_q;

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

  assign image_o = put_word(image_q[StepStages], patch_en_q, patch_pos_q, patch_value_q);
  assign valid_o = valid_q[StepStages];
  assign csum_o  = csum_q[StepStages];

  `LGS_ASSERT(PatchInTime_A, patch_en_q |-> valid_q[StepStages+1], clk_i, !rst_ni)
  `LGS_ASSERT(PatchKind_A, patch_en_q |-> csum_q[StepStages+1][LEVEL].l4_kind != L4None, clk_i,
              !rst_ni)
  `LGS_ASSERT(SumsTogether_A, region_valid_i == part_i.valid, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(LevelKnown_A, LEVEL < CsumLevels)
  `LGS_ASSERT_INIT(InnerStepLength_A, CsumOuterStage - CsumInnerStage == StepStages)
  `LGS_ASSERT_INIT(OuterStepLength_A, CsumDoneStage - CsumOuterStage == StepStages)

endmodule
