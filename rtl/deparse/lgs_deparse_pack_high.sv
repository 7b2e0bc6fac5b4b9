`include "lgs_assert.svh"

module lgs_deparse_pack_high
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             valid_i,
    input logic       [     PortW-1:0]      lane_i,
    input logic       [ImageBytes-1:0]      emit_i,
    input lgs_image_t                       image_i,
    input logic       [ImageBytes-1:0][7:0] shift_i,

    output logic               row_valid_o,
    output logic [  PortW-1:0] row_lane_o,
    output logic [HdrRowW-1:0] row_o
);

  // shifts of 16 to 128 bytes
  logic       [ImageBytes-1:0]      packed_valid;
  lgs_image_t                       packed_data;
  logic       [ImageBytes-1:0][7:0] unused_shift;

  lgs_deparse_compact #(
      .FIRST(4),
      .COUNT(4)
  ) u_compact (
      .valid_i(emit_i),
      .data_i (image_i),
      .shift_i(shift_i),
      .valid_o(packed_valid),
      .data_o (packed_data),
      .shift_o(unused_shift)
  );

  logic               row_valid_q;
  logic [  PortW-1:0] row_lane_q;
  logic [HdrRowW-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    row_lane_q <= lane_i;
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      row_q[8*k+:8] <= packed_valid[k] ? packed_data[k] : 8'h00;
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_lane_o  = row_lane_q;
  assign row_o       = row_q;

  `LGS_ASSERT_KNOWN(ValidKnown_A, valid_i, clk_i, !rst_ni)

endmodule
