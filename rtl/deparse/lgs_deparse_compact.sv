`include "lgs_assert.svh"

module lgs_deparse_compact
  import lgs_pkg::*;
#(
    parameter int unsigned FIRST = 0,
    parameter int unsigned COUNT = 4
) (
    input  logic [ImageBytes-1:0]      valid_i,
    input  logic [ImageBytes-1:0][7:0] data_i,
    input  logic [ImageBytes-1:0][7:0] shift_i,
    output logic [ImageBytes-1:0]      valid_o,
    output logic [ImageBytes-1:0][7:0] data_o,
    output logic [ImageBytes-1:0][7:0] shift_o
);

  // shifting by increasing powers of two keeps every byte in order, so no two
  // bytes ever land on one position
  logic [COUNT:0][ImageBytes-1:0]      valid;
  logic [COUNT:0][ImageBytes-1:0][7:0] data;
  logic [COUNT:0][ImageBytes-1:0][7:0] shift;

  assign valid[0] = valid_i;
  assign data[0]  = data_i;
  assign shift[0] = shift_i;

  for (genvar s = 0; s < COUNT; s++) begin : g_stage
    localparam int unsigned Bit = FIRST + s;
    localparam int unsigned Dist = 1 << Bit;

    for (genvar p = 0; p < ImageBytes; p++) begin : g_pos
      logic take_upper;
      if (p + Dist < ImageBytes) begin : g_upper
        assign take_upper = valid[s][p+Dist] && shift[s][p+Dist][Bit];
      end else begin : g_none
        assign take_upper = 1'b0;
      end
      assign valid[s+1][p] = take_upper || (valid[s][p] && !shift[s][p][Bit]);
      if (p + Dist < ImageBytes) begin : g_mux
        assign data[s+1][p]  = take_upper ? data[s][p+Dist] : data[s][p];
        assign shift[s+1][p] = take_upper ? shift[s][p+Dist] : shift[s][p];
      end else begin : g_keep
        assign data[s+1][p]  = data[s][p];
        assign shift[s+1][p] = shift[s][p];
      end
    end
  end

  assign valid_o = valid[COUNT];
  assign data_o  = data[COUNT];
  assign shift_o = shift[COUNT];

  `LGS_ASSERT_INIT(StagesInRange_A, FIRST + COUNT <= 8)

endmodule
