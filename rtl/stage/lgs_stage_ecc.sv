`include "lgs_assert.svh"

module lgs_stage_ecc
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  lgs_ecc_evt_t [EccSources-1:0] evt_i,
    output lgs_ecc_evt_t                  evt_o
);

  localparam int unsigned EventW = $bits(lgs_ecc_evt_t) - 1;
  localparam int unsigned SourceW = $clog2(EccSources);

  logic [EccSources-1:0]             full;
  logic [EccSources-1:0]             empty;
  logic [EccSources-1:0]             push;
  logic [EccSources-1:0][EventW-1:0] head;
  logic [EccSources-1:0]             grant;
  logic [   SourceW-1:0]             grant_index;

  // one queue per source
  for (genvar s = 0; s < EccSources; s++) begin : g_queue
    assign push[s] = evt_i[s].valid && !full[s];

    // only full and empty are needed, not the count
    /* verilator lint_off PINCONNECTEMPTY */
    lgs_fifo #(
        .WIDTH(EventW),
        .DEPTH(EccQueueDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[s]),
        .wdata_i(evt_i[s][EventW-1:0]),
        .full_o (full[s]),
        .pop_i  (grant[s]),
        .rdata_o(head[s]),
        .empty_o(empty[s]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // one event per cycle
  lgs_rr_arb #(
      .N(EccSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (~empty),
      .advance_i(1'b1),
      .gnt_o    (grant),
      .gnt_idx_o(grant_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o <= {!(&empty), head[grant_index]};
    end
  end

  `LGS_ASSERT(GrantQueued_A, (grant & empty) == '0, clk_i, !rst_ni)
  `LGS_COVER(EventLost_C, (evt_i[0].valid && full[0]), clk_i, !rst_ni)

endmodule
