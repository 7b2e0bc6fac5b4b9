`include "lgs_assert.svh"

module lgs_exact_drain
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    idle_i,
    input  logic                    write_i,
    input  logic                    accept_i,
    input  logic                    insert_i,
    input  logic [StashEntries-1:0] stash_valid_i,
    input  logic [   StashIdxW-1:0] hit_idx_i,
    input  logic                    way_freed_i,
    input  logic                    drain_start_i,
    input  logic                    drain_done_i,
    input  logic                    chain_start_i,
    input  logic [      MovesW-1:0] moves_i,
    output logic [StashEntries-1:0] drain_ready_o,
    output logic [   StashIdxW-1:0] drain_idx_o,
    output logic                    drain_o,
    output logic                    clear_o,
    output logic                    chain_ok_o,
    output logic [   StashIdxW-1:0] chain_idx_o,
    output logic                    chain_o,
    output logic [      MovesW-1:0] limit_o
);

  // stash drain candidates, lowest entry first
  logic [StashEntries-1:0] try_q;

  always_comb begin
    drain_ready_o = '0;
    drain_idx_o   = '0;
    for (int s = StashEntries - 1; s >= 0; s--) begin
      drain_ready_o[s] = try_q[s] && stash_valid_i[s];
      if (drain_ready_o[s]) drain_idx_o = StashIdxW'(s);
    end
  end

  // chained drains
  // an insert that still has levels to spare gives one stash key another
  // search before it is answered, so that the stash keeps draining while
  // commands arrive back to back; the keys take turns
  logic [StashIdxW-1:0] chain_ptr_q;

  assign chain_ok_o = insert_i && stash_valid_i != '0 && moves_i < MovesW'(ChainLevels);

  always_comb begin
    chain_idx_o = '0;
    for (int s = 2 * StashEntries - 1; s >= 0; s--) begin
      if (stash_valid_i[s%StashEntries] && (s >= StashEntries || StashIdxW'(s) >= chain_ptr_q)) begin
        chain_idx_o = StashIdxW'(s % StashEntries);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_o     <= 1'b0;
      chain_ptr_q <= '0;
      limit_o     <= MovesW'(MaxMoves);
    end else begin
      if (chain_start_i) begin
        chain_o     <= 1'b1;
        chain_ptr_q <= chain_idx_o + 1'b1;
        limit_o     <= MovesW'(ChainLevels) - moves_i;
      end else if (idle_i) begin
        chain_o <= 1'b0;
        limit_o <= MovesW'(MaxMoves);
      end
    end
  end

  // drain bookkeeping
  // a delete from a way gives every stash key one more search; the stash
  // entry is cleared one cycle after the key is written into its way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_o <= 1'b0;
      try_q   <= '0;
      clear_o <= 1'b0;
    end else begin
      if (accept_i) begin
        drain_o <= 1'b0;
      end else if (drain_start_i || chain_start_i) begin
        drain_o <= 1'b1;
      end
      clear_o <= drain_done_i && write_i;
      for (int s = 0; s < StashEntries; s++) begin
        if (way_freed_i) begin
          try_q[s] <= stash_valid_i[s];
        end else if (!stash_valid_i[s] || (drain_done_i && hit_idx_i == StashIdxW'(s))) begin
          try_q[s] <= 1'b0;
        end
      end
    end
  end

  `LGS_ASSERT_NEVER(StartTwice_A, drain_start_i && chain_start_i, clk_i, !rst_ni)
  `LGS_ASSERT(ChainFromStash_A, chain_start_i |-> stash_valid_i[chain_idx_o], clk_i, !rst_ni)

endmodule
