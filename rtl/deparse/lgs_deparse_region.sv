`include "lgs_assert.svh"

module lgs_deparse_region
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  lgs_region_req_t                  req_i,
    input  lgs_image_t                       image_i,
    input  logic            [ImageBytes-1:0] emit_i,
    output logic                             valid_o,
    output logic            [          15:0] sum_o
);

  lgs_csum_region u_sum (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (req_i.valid),
      .image_i  (image_i),
      .count_i  (emit_i),
      .addend_i ('0),
      .start_i  (req_i.start),
      .skip_en_i(req_i.skip_en),
      .skip_i   (req_i.skip),
      .valid_o  (valid_o),
      .sum_o    (sum_o)
  );

  `LGS_ASSERT_KNOWN(ReqKnown_A, req_i.valid, clk_i, !rst_ni)

endmodule
