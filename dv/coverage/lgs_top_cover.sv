`include "lgs_assert.svh"

module lgs_top_cover
  import lgs_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input lgs_commit_t                commit_i,
    input lgs_slot_t   [NUM_STAGES:0] slot_i
);

  logic in_flight;

  always_comb begin
    in_flight = 1'b0;
    for (int s = 0; s <= NUM_STAGES; s++) begin
      in_flight |= slot_i[s].meta.kind == SlotPkt;
    end
  end

  // a commit loads the shadow configuration with packets of the old epoch in the stages
  `LGS_COVER(CommitInFlight_C, commit_i.load && in_flight, clk_i, !rst_ni)

endmodule

bind lgs_top lgs_top_cover #(
    .NUM_STAGES(NUM_STAGES)
) u_cover (
    .clk_i   (clk_i),
    .rst_ni  (ctrl_rst_n),
    .commit_i(commit),
    .slot_i  (stage_slot)
);
