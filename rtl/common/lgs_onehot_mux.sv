`include "lgs_assert.svh"

module lgs_onehot_mux #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned COUNT = 2
) (
    // clock and reset serve the select check only
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [COUNT-1:0]            select_i,
    input  logic [COUNT-1:0][WIDTH-1:0] data_i,
    output logic [WIDTH-1:0]            data_o
);

  // and-or over a one-hot select maps onto complex gates at about half the
  // cells of a mux tree
  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    logic [COUNT-1:0] column;

    for (genvar i = 0; i < COUNT; i++) begin : g_input
      assign column[i] = data_i[i][bit_index];
    end

    assign data_o[bit_index] = |(column & select_i);
  end

  `LGS_ASSERT_INIT(CountRange_A, COUNT >= 1 && WIDTH >= 1)
  `LGS_ASSERT(SelectOneHot_A, $onehot0(select_i), clk_i, !rst_ni)

endmodule
