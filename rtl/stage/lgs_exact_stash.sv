`include "lgs_assert.svh"

module lgs_exact_stash
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [ExactKeyW-1:0] key_i,
    output logic                 match_o,
    output logic [StashIdxW-1:0] match_idx_o,
    output logic                 free_o,

    input logic                             set_i,
    input lgs_exact_entry_t                 entry_i,
    input logic                             clear_i,
    input logic             [StashIdxW-1:0] clear_idx_i,

    output lgs_exact_entry_t [StashEntries-1:0] stash_o
);

  logic [StashEntries-1:0] valid_q;
  lgs_exact_entry_t [StashEntries-1:0] entry_q;
  logic [StashEntries-1:0] match;
  logic [StashIdxW-1:0] free_idx;

  always_comb begin
    match_idx_o = '0;
    free_idx    = '0;
    for (int s = StashEntries - 1; s >= 0; s--) begin
      match[s] = valid_q[s] && entry_q[s].key == key_i;
      if (match[s]) match_idx_o = StashIdxW'(s);
      if (!valid_q[s]) free_idx = StashIdxW'(s);
    end
  end

  assign match_o = |match;
  assign free_o  = !(&valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (set_i) begin
      valid_q[free_idx] <= 1'b1;
    end else if (clear_i) begin
      valid_q[clear_idx_i] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_i) begin
      entry_q[free_idx] <= entry_i;
    end
  end

  always_comb begin
    for (int s = 0; s < StashEntries; s++) begin
      stash_o[s]       = entry_q[s];
      stash_o[s].valid = valid_q[s];
    end
  end

  `LGS_ASSERT_NEVER(StashSetFull_A, set_i && !free_o, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(StashSetClear_A, set_i && clear_i, clk_i, !rst_ni)
  `LGS_ASSERT(StashClearValid_A, clear_i |-> valid_q[clear_idx_i], clk_i, !rst_ni)
  `LGS_ASSERT(StashUnique_A, $countones(match) <= 1, clk_i, !rst_ni)

endmodule
