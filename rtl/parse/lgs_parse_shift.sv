`include "lgs_assert.svh"

module lgs_parse_shift
  import lgs_pkg::*;
#(
    parameter int unsigned OUT_BYTES = 4
) (
    input  logic [WindowBytes-1:0][7:0] window_i,
    input  logic [            7:0]      pos_i,
    output logic [  OUT_BYTES-1:0][7:0] data_o
);

  localparam int unsigned Levels = $clog2(WindowBytes);

  // the largest rotation goes first, so each later level only keeps the bytes that the
  // remaining smaller rotations can still reach
  for (genvar j = 0; j < Levels; j++) begin : g_level
    localparam int unsigned Step = 1 << (Levels - 1 - j);
    localparam int unsigned Width = OUT_BYTES + Step - 1;

    logic [Width-1:0][7:0] rot;

    if (j == 0) begin : g_first
      for (genvar i = 0; i < Width; i++) begin : g_byte
        assign rot[i] = pos_i[Levels-1-j] ? window_i[(i+Step)%WindowBytes] : window_i[i];
      end
    end else begin : g_next
      for (genvar i = 0; i < Width; i++) begin : g_byte
        assign rot[i] = pos_i[Levels-1-j] ? g_level[j-1].rot[i+Step] : g_level[j-1].rot[i];
      end
    end
  end

  assign data_o = g_level[Levels-1].rot;

  `LGS_ASSERT_INIT(OutFits_A, OUT_BYTES + (WindowBytes / 2) <= WindowBytes)

endmodule
