`include "lgs_assert.svh"

module lgs_deparse_pack_low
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

    output logic                             valid_o,
    output logic       [     PortW-1:0]      lane_o,
    output logic       [ImageBytes-1:0]      emit_o,
    output lgs_image_t                       image_o,
    output logic       [ImageBytes-1:0][7:0] shift_o
);

  // shifts of 1 to 8 bytes
  logic       [ImageBytes-1:0]      emit_d;
  logic                             unused_shift;
  lgs_image_t                       image_d;
  logic       [ImageBytes-1:0][7:0] shift_d;

  lgs_deparse_compact #(
      .FIRST(0),
      .COUNT(4)
  ) u_compact (
      .valid_i(emit_i),
      .data_i (image_i),
      .shift_i(shift_i),
      .valid_o(emit_d),
      .data_o (image_d),
      .shift_o(shift_d)
  );

  logic                             valid_q;
  logic       [     PortW-1:0]      lane_q;
  logic       [ImageBytes-1:0]      emit_q;
  lgs_image_t                       image_q;
  logic       [ImageBytes-1:0][7:4] shift_q;

  always_comb begin
    unused_shift = 1'b0;
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      unused_shift ^= ^shift_d[k][3:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q  <= lane_i;
    emit_q  <= emit_d;
    image_q <= image_d;
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      shift_q[k] <= shift_d[k][7:4];
    end
  end

  assign valid_o = valid_q;
  assign lane_o  = lane_q;
  assign emit_o  = emit_q;
  assign image_o = image_q;

  // the far half reads only the upper shift bits
  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      shift_o[k] = {shift_q[k], 4'h0};
    end
  end

  `LGS_ASSERT_KNOWN(ValidKnown_A, valid_i, clk_i, !rst_ni)

endmodule
