`include "lgs_assert.svh"

module lgs_salu_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       packet_i,
    input logic       near_i,
    input logic [1:0] choice_i
);

  localparam int unsigned RunLength = 8;
  localparam int unsigned RunW = $clog2(RunLength + 1);

  logic [RunW-1:0] run_d;
  logic [RunW-1:0] run_q;

  // each update chosen by the two comparisons
  `LGS_COVER(Update0_C, packet_i && choice_i == 2'd0, clk_i, !rst_ni)
  `LGS_COVER(Update1_C, packet_i && choice_i == 2'd1, clk_i, !rst_ni)
  `LGS_COVER(Update2_C, packet_i && choice_i == 2'd2, clk_i, !rst_ni)
  `LGS_COVER(Update3_C, packet_i && choice_i == 2'd3, clk_i, !rst_ni)

  // packets to one index on consecutive cycles
  always_comb begin
    run_d = '0;
    if (packet_i && near_i) begin
      run_d = (run_q == RunW'(RunLength)) ? run_q : run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      run_q <= run_d;
    end
  end

  `LGS_COVER(SameIndexRun_C, run_q == RunW'(RunLength), clk_i, !rst_ni)

endmodule

bind lgs_salu lgs_salu_cover u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .packet_i(s2_q.valid && s2_q.pkt && !s2_old.dbe),
    .near_i  (s2_near_q),
    .choice_i(u_alu.upd_sel)
);
