`include "lgs_assert.svh"

module lgs_deparse_ipv4
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            valid_i,
    input lgs_csum_info_t                                  csum_i,
    input logic           [CsumLevels-1:0][ImageBytes-1:0] ip_mask_i,
    input logic           [ImageBytes-1:0]                 emit_i,
    input lgs_image_t                                      image_i,

    output lgs_csum_patch_t [CsumLevels-1:0] patch_o
);

  localparam int unsigned Ipv4CsumOff = 10;

  // header offsets up to the end of the sums
  lgs_csum_info_t [CsumRegionLatency-1:1] csum_q;

  always_ff @(posedge clk_i) begin
    csum_q <= ($bits(csum_q))'({csum_q, csum_i});
  end

  // ipv4 header checksums of both levels
  for (genvar level = 0; level < CsumLevels; level++) begin : g_ip
    logic [  CsumPosW-1:0] skip;
    logic [ImageBytes-1:0] count;
    logic                  sum_valid;
    logic [          15:0] sum;
    logic [  CsumPosW-1:0] pos_q;

    assign skip  = CsumPosW'(csum_i[level].ip_off) + CsumPosW'(Ipv4CsumOff);

    // header bytes that are sent
    assign count = ip_mask_i[level] & emit_i;

    lgs_csum_region #(
        .WINDOW_WORDS(CsumWindowWords)
    ) u_header (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i && csum_i[level].ip_kind == IpV4),
        .image_i  (image_i),
        .count_i  (count),
        .addend_i ('0),
        .start_i  (csum_i[level].ip_off),
        .skip_en_i(skip < CsumPosW'(ImageBytes)),
        .skip_i   (skip[7:0]),
        .valid_o  (sum_valid),
        .sum_o    (sum)
    );

    always_ff @(posedge clk_i) begin
      pos_q <= CsumPosW'(csum_q[CsumRegionLatency-1][level].ip_off) + CsumPosW'(Ipv4CsumOff);
    end

    assign patch_o[level].en    = sum_valid;
    assign patch_o[level].pos   = pos_q;
    assign patch_o[level].value = ~sum;
  end

  `LGS_ASSERT_INIT(LatencyCovered_A, CsumRegionLatency >= 2)

endmodule
