`include "lgs_assert.svh"

module lgs_deparse_ipsum
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            valid_i,
    input lgs_csum_info_t                                  csum_i,
    input logic           [CsumLevels-1:0][ImageBytes-1:0] ip_mask_i,
    input lgs_image_t                                      image_i,

    output logic           valid_o,
    output lgs_csum_info_t csum_o,
    output lgs_image_t     image_o
);

  localparam int unsigned Ipv4CsumOff = 10;
  localparam int unsigned First = CsumIpStage + 1;
  localparam int unsigned Last = CsumInnerStage;

  // slot side information and the image, up to the inner checksum step
  logic           [Last-1:First] valid_q;
  lgs_csum_info_t [Last-1:First] csum_q;
  lgs_image_t     [  Last:First] image_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (Last - First)'({valid_q, valid_i});
    end
  end

  always_ff @(posedge clk_i) begin
    csum_q  <= ($bits(csum_q))'({csum_q, csum_i});
    image_q <= ($bits(image_q))'({image_q, image_i});
  end

  // ipv4 header checksums of both levels
  lgs_csum_patch_t [CsumLevels-1:0] patch;

  for (genvar level = 0; level < CsumLevels; level++) begin : g_ip
    logic       [CsumPosW-1:0] skip;
    lgs_image_t                header;
    logic                      sum_valid;
    logic       [        15:0] sum;
    logic       [CsumPosW-1:0] pos_q;

    assign skip = CsumPosW'(csum_i[level].ip_off) + CsumPosW'(Ipv4CsumOff);

    always_comb begin
      for (int unsigned k = 0; k < ImageBytes; k++) begin
        header[k] = ip_mask_i[level][k] ? image_i[k] : 8'h00;
      end
    end

    lgs_csum_region #(
        .WINDOW_WORDS(CsumWindowWords)
    ) u_header (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i && csum_i[level].ip_kind == IpV4),
        .image_i  (header),
        .start_i  (csum_i[level].ip_off),
        .skip_en_i(skip < CsumPosW'(ImageBytes)),
        .skip_i   (skip[7:0]),
        .valid_o  (sum_valid),
        .sum_o    (sum)
    );

    always_ff @(posedge clk_i) begin
      pos_q <= CsumPosW'(csum_q[Last-1][level].ip_off) + CsumPosW'(Ipv4CsumOff);
    end

    assign patch[level].en    = sum_valid;
    assign patch[level].pos   = pos_q;
    assign patch[level].value = ~sum;
  end

  // the inner result wins where the two headers overlap
  always_comb begin
    image_o = image_q[Last];
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      image_o = put_word(image_o, patch[level].en, patch[level].pos, patch[level].value);
    end
  end

  assign valid_o = valid_q[Last-1];
  assign csum_o  = csum_q[Last-1];

  `LGS_ASSERT_INIT(StepLength_A, Last - First + 1 == CsumRegionLatency)
  `LGS_ASSERT(SumInTime_A, patch[0].en || patch[1].en |-> $past(valid_o), clk_i, !rst_ni)

endmodule
