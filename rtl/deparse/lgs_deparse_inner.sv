`include "lgs_assert.svh"

module lgs_deparse_inner
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           valid_i,
    input lgs_csum_info_t csum_i,
    input lgs_image_t     image_i,

    output logic           valid_o,
    output lgs_csum_info_t csum_o,
    output lgs_image_t     image_o
);

  // slot side information a cycle ahead of the image, as the next step takes it
  logic           [CsumOuterStage-1:CsumInnerStage] valid_q;
  lgs_csum_info_t [CsumOuterStage-1:CsumInnerStage] csum_q;
  lgs_image_t     [CsumOuterStage:CsumInnerStage+1] image_q;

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

  // inner l4 checksum over the image with its ipv4 checksums
  logic                inner_en;
  logic [CsumPosW-1:0] inner_pos;
  logic [        15:0] inner_csum;

  lgs_deparse_l4 u_inner (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .level_i(csum_i[CsumInner]),
      .image_i(image_i),
      .en_o   (inner_en),
      .pos_o  (inner_pos),
      .csum_o (inner_csum)
  );

  assign image_o = put_word(image_q[CsumOuterStage], inner_en, inner_pos, inner_csum);
  assign valid_o = valid_q[CsumOuterStage-1];
  assign csum_o  = csum_q[CsumOuterStage-1];

  `LGS_ASSERT(InnerInTime_A, inner_en |-> $past(valid_o), clk_i, !rst_ni)
  `LGS_ASSERT_INIT(StepLength_A, CsumOuterStage - CsumInnerStage == CsumRegionLatency + 1)

endmodule
