`include "lgs_assert.svh"

module lgs_cntmtr_mtr_cover
  import lgs_pkg::*;
  import lgs_cntmtr_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             packet_i,
    input logic             aware_i,
    input logic       [1:0] color_in_i,
    input lgs_color_e       color_i
);

  logic blind;
  logic aware;

  assign blind = packet_i && !aware_i;
  assign aware = packet_i && aware_i;

  // result colour in each mode
  `LGS_COVER(BlindGreen_C, blind && color_i == ColorGreen, clk_i, !rst_ni)
  `LGS_COVER(BlindYellow_C, blind && color_i == ColorYellow, clk_i, !rst_ni)
  `LGS_COVER(BlindRed_C, blind && color_i == ColorRed, clk_i, !rst_ni)
  `LGS_COVER(AwareGreen_C, aware && color_i == ColorGreen, clk_i, !rst_ni)
  `LGS_COVER(AwareYellow_C, aware && color_i == ColorYellow, clk_i, !rst_ni)
  `LGS_COVER(AwareRed_C, aware && color_i == ColorRed, clk_i, !rst_ni)

  // colour-aware downgrade by the packet's own colour
  `LGS_COVER(AwareYellowIn_C, aware && color_in_i == 2'(ColorYellow) && color_i == ColorYellow,
             clk_i, !rst_ni)
  `LGS_COVER(AwareRedIn_C, aware && color_in_i == 2'(ColorRed) && color_i == ColorRed, clk_i,
             !rst_ni)

endmodule

bind lgs_cntmtr_mtr lgs_cntmtr_mtr_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .packet_i  (m4_q.valid && m4_q.op == MtrOpPkt && !m4_q.dbe),
    .aware_i   (m4_q.cfg.aware),
    .color_in_i(m4_q.color_in),
    .color_i   (m4_color)
);
