`include "lgs_assert.svh"

module lgs_parse_region
  import lgs_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic [ImageBytes-1:0][7:0] image_i,
    input  logic [ImageBytes-1:0]      sent_i,
    input  logic [           7:0]      start_i,
    input  logic [           7:0]      skip_i,
    input  logic [          15:0]      addr_sum_i,
    output logic                       valid_o,
    output logic [          15:0]      sum_o
);

  // the address sum joins the carry-save rows, so the sum leaves as the level's l4_sum
  lgs_csum_region u_sum (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .image_i  (image_i),
      .count_i  (sent_i),
      .addend_i (addr_sum_i),
      .start_i  (start_i),
      .skip_en_i(1'b1),
      .skip_i   (skip_i),
      .valid_o  (valid_o),
      .sum_o    (sum_o)
  );

  `LGS_ASSERT_KNOWN(ValidKnown_A, valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(IdleZero_A, !valid_o |-> sum_o == '0, clk_i, !rst_ni)

endmodule
