`include "lgs_assert.svh"

module lgs_deparse_ipsum
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             valid_i,
    input lgs_csum_info_t                   csum_i,
    input lgs_image_t                       image_i,
    input logic            [ImageBytes-1:0] emit_i,
    input lgs_csum_patch_t [CsumLevels-1:0] patch_i,

    output logic                                            valid_o,
    output lgs_csum_info_t                                  csum_o,
    output lgs_image_t                                      image_o,
    output logic           [CsumLevels-1:0][ImageBytes-1:0] emit_o
);

  localparam int unsigned First = CsumIpStage + 1;
  localparam int unsigned Last = CsumInnerStage;

  // slot side information and the image, up to the inner checksum step
  logic           [Last-1:First] valid_q;
  lgs_csum_info_t [Last-1:First] csum_q;
  lgs_image_t     [  Last:First] image_q;
  lgs_image_t                    image_ip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= ($bits(valid_q))'({valid_q, valid_i});
    end
  end

  // The sums of the ipv4 leaf arrive with the image in its last register
  // stage, so they are written on the way into the next one. That register
  // lets the image leave this leaf from flops.
  always_comb begin
    image_ip = image_q[Last-1];
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      image_ip = put_word(image_ip, patch_i[level].en, patch_i[level].pos, patch_i[level].value);
    end
  end

  always_ff @(posedge clk_i) begin
    csum_q <= ($bits(csum_q))'({csum_q, csum_i});
    for (int unsigned s = First; s <= Last; s++) begin
      if (s == First) begin
        image_q[s] <= image_i;
      end else if (s == Last) begin
        image_q[s] <= image_ip;
      end else begin
        image_q[s] <= image_q[s-1];
      end
    end
  end

  assign valid_o = valid_q[Last-1];
  assign csum_o  = csum_q[Last-1];
  assign image_o = image_q[Last];

  // Emitted bytes travel on to the region sums of both l4 steps, each beside its image.
  logic [CsumOuterStage:First][ImageBytes-1:0] emit_q;

  always_ff @(posedge clk_i) begin
    emit_q <= ($bits(emit_q))'({emit_q, emit_i});
  end

  assign emit_o[CsumInner] = emit_q[CsumInnerStage];
  assign emit_o[CsumOuter] = emit_q[CsumOuterStage];

  `LGS_ASSERT_INIT(StepLength_A, Last - First == CsumRegionLatency)
  `LGS_ASSERT(SumInTime_A, patch_i[0].en || patch_i[1].en |-> valid_q[Last-1], clk_i, !rst_ni)

endmodule
