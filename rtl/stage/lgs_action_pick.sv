`include "lgs_assert.svh"

module lgs_action_pick
  import lgs_pkg::*;
  import lgs_action_pkg::*;
(
    input  lgs_phv_t               phv_i,
    input  logic     [CntIdxW-1:0] idx_i,
    output logic     [        7:0] b_o,
    output logic     [       15:0] h_o,
    output logic     [       31:0] w_o
);

  // and-or over a one-hot select maps onto complex gates at about half the
  // cells of a mux tree
  lgs_cnt_sel_t select;

  assign select = lgs_cnt_sel_t'(1) << idx_i;

  for (genvar bit_index = 0; bit_index < 8; bit_index++) begin : g_b
    logic [NumB-1:0] column;
    for (genvar i = 0; i < NumB; i++) begin : g_cnt
      assign column[i] = phv_i.b[i][bit_index];
    end
    assign b_o[bit_index] = |(column & select);
  end

  for (genvar bit_index = 0; bit_index < 16; bit_index++) begin : g_h
    logic [NumH-1:0] column;
    for (genvar i = 0; i < NumH; i++) begin : g_cnt
      assign column[i] = phv_i.h[i][bit_index];
    end
    assign h_o[bit_index] = |(column & select);
  end

  for (genvar bit_index = 0; bit_index < 32; bit_index++) begin : g_w
    logic [NumW-1:0] column;
    for (genvar i = 0; i < NumW; i++) begin : g_cnt
      assign column[i] = phv_i.w[i][bit_index];
    end
    assign w_o[bit_index] = |(column & select);
  end

  `LGS_ASSERT_INIT(CountMatches_A, NumB == CntCount && NumH == CntCount && NumW == CntCount)

endmodule
