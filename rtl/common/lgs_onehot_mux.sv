`include "lgs_assert.svh"

module lgs_onehot_mux #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned COUNT   = 64,
    parameter int unsigned OUTPUTS = 1
) (
    input  logic [OUTPUTS-1:0][COUNT-1:0] select_i,
    input  logic [  COUNT-1:0][WIDTH-1:0] data_i,
    output logic [OUTPUTS-1:0][WIDTH-1:0] data_o
);

  // and-or by bit column over a select with at most one bit set, which maps
  // onto complex gates at about half the cells of a mux tree. Outputs that
  // select from the same inputs share one instance, so the columns are formed
  // once.
  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    logic [COUNT-1:0] column;

    for (genvar i = 0; i < COUNT; i++) begin : g_input
      assign column[i] = data_i[i][bit_index];
    end

    for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
      assign data_o[o][bit_index] = |(column & select_i[o]);
    end
  end

  `LGS_ASSERT_INIT(Size_A, WIDTH > 0 && COUNT > 1 && OUTPUTS > 0)

endmodule
