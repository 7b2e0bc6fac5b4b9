`include "lgs_assert.svh"

module lgs_deparse_csum
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 valid_i,
    input  lgs_csum_info_t                       csum_i,
    input  logic           [ImageBytes-1:0][7:0] image_i,
    input  logic           [ImageBytes-1:0][7:0] image_reg_i,
    output logic           [ImageBytes-1:0][7:0] image_o
);

  localparam int unsigned Ipv4CsumOff = 10;

  typedef logic [ImageBytes-1:0][7:0] image_t;

  function automatic image_t put_word(image_t image, logic en, logic [CsumPosW-1:0] pos,
                                      logic [15:0] value);
    image_t out = image;
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      if (en && CsumPosW'(k) == pos) begin
        out[k] = value[15:8];
      end
      if (en && CsumPosW'(k) == pos + 1'b1) begin
        out[k] = value[7:0];
      end
    end
    return out;
  endfunction

  // slot side information along the image pipeline
  logic           [CsumDoneStage:1] valid_q;
  lgs_csum_info_t [CsumDoneStage:1] csum_q;
  image_t         [CsumDoneStage:2] image_q;
  image_t                           image_ip;
  image_t                           image_inner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CsumDoneStage-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    csum_q <= {csum_q[CsumDoneStage-1:1], csum_i};
    for (int unsigned s = 2; s <= CsumDoneStage; s++) begin
      if (s == CsumIpStage + 1) begin
        image_q[s] <= image_reg_i;
      end else if (s == CsumInnerStage + 1) begin
        image_q[s] <= image_ip;
      end else if (s == CsumOuterStage + 1) begin
        image_q[s] <= image_inner;
      end else begin
        image_q[s] <= image_q[s-1];
      end
    end
  end

  // ipv4 header checksums of both levels, from the incoming image
  logic [CsumLevels-1:0]               ip_en;
  logic [CsumLevels-1:0][CsumPosW-1:0] ip_pos;
  logic [CsumLevels-1:0][        15:0] ip_csum;

  for (genvar level = 0; level < CsumLevels; level++) begin : g_ip
    logic         [           3:0] ihl;
    logic         [  CsumPosW-1:0] stop;
    logic         [  CsumPosW-1:0] skip;
    logic         [ImageBytes-1:0] mask_q;
    image_t                        header;
    logic                          sum_valid;
    logic         [          15:0] sum;
    logic         [           7:0] early_off;
    logic         [           7:0] ip_off;
    lgs_ip_kind_e                  ip_kind;

    assign early_off = csum_i[level].ip_off;
    assign ip_off    = csum_q[CsumIpStage][level].ip_off;
    assign ip_kind   = csum_q[CsumIpStage][level].ip_kind;
    assign ihl       = image_i[early_off][3:0];
    assign stop      = CsumPosW'(early_off) + CsumPosW'({ihl, 2'b00});
    assign skip      = CsumPosW'(ip_off) + CsumPosW'(Ipv4CsumOff);

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < ImageBytes; k++) begin
        mask_q[k] <= (8'(k) >= early_off) && (CsumPosW'(k) < stop);
      end
    end

    always_comb begin
      for (int unsigned k = 0; k < ImageBytes; k++) begin
        header[k] = mask_q[k] ? image_reg_i[k] : 8'h00;
      end
    end

    lgs_csum_region #(
        .WINDOW_WORDS(CsumWindowWords)
    ) u_header (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[CsumIpStage] && ip_kind == IpV4),
        .image_i  (header),
        .start_i  (ip_off),
        .skip_en_i(skip < CsumPosW'(ImageBytes)),
        .skip_i   (skip[7:0]),
        .valid_o  (sum_valid),
        .sum_o    (sum)
    );

    assign ip_en[level] = sum_valid;
    assign ip_pos[level] = CsumPosW'(csum_q[CsumInnerStage][level].ip_off) + CsumPosW'(Ipv4CsumOff);
    assign ip_csum[level] = ~sum;
  end

  // the inner result wins where the two headers overlap
  always_comb begin
    image_ip = image_q[CsumInnerStage];
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      image_ip = put_word(image_ip, ip_en[level], ip_pos[level], ip_csum[level]);
    end
  end

  // l4 checksums, inner level first so that the outer one covers its result
  logic                inner_en;
  logic [CsumPosW-1:0] inner_pos;
  logic [        15:0] inner_csum;
  logic                outer_en;
  logic [CsumPosW-1:0] outer_pos;
  logic [        15:0] outer_csum;

  lgs_deparse_l4 u_inner (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[CsumInnerStage-1]),
      .level_i(csum_q[CsumInnerStage-1][CsumInner]),
      .image_i(image_ip),
      .en_o   (inner_en),
      .pos_o  (inner_pos),
      .csum_o (inner_csum)
  );

  assign image_inner = put_word(image_q[CsumOuterStage], inner_en, inner_pos, inner_csum);

  lgs_deparse_l4 u_outer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[CsumOuterStage-1]),
      .level_i(csum_q[CsumOuterStage-1][CsumOuter]),
      .image_i(image_inner),
      .en_o   (outer_en),
      .pos_o  (outer_pos),
      .csum_o (outer_csum)
  );

  assign image_o = put_word(image_q[CsumDoneStage], outer_en, outer_pos, outer_csum);

  `LGS_ASSERT(HeaderInTime_A, ip_en != '0 |-> valid_q[CsumInnerStage], clk_i, !rst_ni)
  `LGS_ASSERT(InnerInTime_A, inner_en |-> valid_q[CsumOuterStage], clk_i, !rst_ni)
  `LGS_ASSERT(OuterInTime_A, outer_en |-> valid_q[CsumDoneStage], clk_i, !rst_ni)

endmodule
