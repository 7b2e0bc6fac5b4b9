`include "lgs_assert.svh"

module lgs_deparse_beat
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [    LaneHalves-1:0][AxisDataW-1:0] half_i,
    input logic [  LaneHalfPtrW-1:0]                half_ptr_i,
    input logic [LaneHalfCountW-1:0]                half_count_i,

    input logic                  active_i,
    input logic                  discard_i,
    input logic [   HalvesW-1:0] halves_i,
    input logic                  extra_half_i,
    input logic [    ShiftW-1:0] shift_i,
    input logic [BeatCountW-1:0] beat_i,
    input logic                  payload_i,
    input logic                  last_i,
    input logic [ AxisDataW-1:0] hdr_half_i,
    input logic [   HdrLenW-1:0] hdr_left_i,
    input logic                  out_valid_i,
    input logic                  tready_i,

    output logic [AxisDataW-1:0] data_o
);

  logic                   send;
  logic [  AxisDataW-1:0] low_half;
  logic [  AxisDataW-1:0] high_half;
  logic [2*AxisDataW-1:0] window;
  logic [  AxisDataW-1:0] beat_data;
  logic [  AxisDataW-1:0] data_q;

  assign send = lane_send(
      active_i,
      discard_i,
      out_valid_i,
      tready_i,
      beat_i,
      half_count_i,
      halves_i,
      payload_i,
      last_i,
      extra_half_i
  );

  // payload realigned to the end of the header
  assign low_half = half_i[half_ptr_i];
  assign high_half = half_i[half_ptr_i+1'b1];
  assign window = {high_half, low_half} >> (8 * shift_i);

  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (HdrLenW'(i) < hdr_left_i) begin
        beat_data[8*i+:8] = hdr_half_i[8*i+:8];
      end else begin
        beat_data[8*i+:8] = window[8*i+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      data_q <= beat_data;
    end
  end

  assign data_o = data_q;

  `LGS_ASSERT_KNOWN(SendKnown_A, send, clk_i, !rst_ni)

endmodule
