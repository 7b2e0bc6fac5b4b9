`include "lgs_assert.svh"

module lgs_port_in_cover
  import lgs_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 beat_i,
    input logic                 last_i,
    input logic [AxisKeepW-1:0] keep_i
);

  `LGS_COVER(LastKeepZero_C, beat_i && last_i && keep_i == '0, clk_i, !rst_ni)

endmodule

bind lgs_port_in lgs_port_in_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .beat_i(rx_tvalid_i && rx_tready_o),
    .last_i(rx_tlast_i),
    .keep_i(rx_tkeep_i)
);
