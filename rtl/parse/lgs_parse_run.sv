`include "lgs_assert.svh"

module lgs_parse_run
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic [            7:0]      pos_i,
    input  logic [WindowBytes-1:0][7:0] window_i,
    output logic [RunMaxBytes-1:0][7:0] data_o
);

  logic [RunMaxBytes-1:0][7:0] data;
  logic [RunMaxBytes-1:0][7:0] x2_q;
  logic [RunMaxBytes-1:0][7:0] apply_q;

  lgs_parse_shift #(
      .OUT_BYTES(RunMaxBytes)
  ) u_shift (
      .window_i(window_i),
      .pos_i   (pos_i),
      .data_o  (data)
  );

  // run bytes keep pace with the checks of the extract leaf
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_q    <= '0;
      apply_q <= '0;
    end else begin
      x2_q    <= data;
      apply_q <= x2_q;
    end
  end

  assign data_o = apply_q;

  `LGS_ASSERT(PosKnown_A, valid_i |-> !$isunknown(pos_i), clk_i, !rst_ni)

endmodule
