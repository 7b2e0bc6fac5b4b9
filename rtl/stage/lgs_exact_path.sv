`include "lgs_assert.svh"

module lgs_exact_path
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
#(
    parameter  int unsigned DEPTH = ExactDepthDefault,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              [NumWays-1:0][DEPTH-1:0] mirror_i,
    input lgs_exact_entry_t  [NumWays-1:0]            entry_i,
    input lgs_exact_fields_t [NumWays-1:0]            fields_i,

    // place directly, no moves
    input logic            first_i,
    input logic [WayW-1:0] first_way_i,
    input logic [IdxW-1:0] first_slot_i,

    // search steps
    input  logic                         start_i,
    input  logic [NumWays-1:0][IdxW-1:0] cand_slot_i,
    input  logic                         hash_i,
    input  logic                         mirror_step_i,
    input  logic                         choose_i,
    input  logic [ MovesW-1:0]           limit_i,
    output logic [NumWays-1:0]           opt_valid_o,
    output logic                         found_o,
    output logic                         dead_o,
    output logic [NumWays-1:0]           next_re_o,
    output logic [NumWays-1:0][IdxW-1:0] next_slot_o,
    output logic [ MovesW-1:0]           level_o,

    // path for the write sequence
    input  logic                                       exec_i,
    output logic             [   MovesW-1:0]           moves_o,
    output logic             [PathSlots-1:0][WayW-1:0] path_way_o,
    output logic             [PathSlots-1:0][IdxW-1:0] path_slot_o,
    output lgs_exact_entry_t [ MaxMoves-1:0]           path_entry_o
);

  typedef logic [NumWays-1:0][IdxW-1:0] slots_t;

  localparam logic [15:0] LfsrSeed = 16'hace1;

  logic [NumWays-1:0] opt_valid_q;
  slots_t opt_slot_q;
  lgs_exact_fields_t [NumWays-1:0] fields_q;
  logic [MovesW-1:0] level_q;

  slots_t [NumWays-1:0] alt_slot;
  logic [NumWays-1:0][NumWays-1:0] alt_full;
  logic [NumWays-1:0][NumWays-1:0] alt_path;
  slots_t [NumWays-1:0] alt_slot_q;
  logic [NumWays-1:0][NumWays-1:0] alt_full_q;
  logic [NumWays-1:0][NumWays-1:0] alt_path_q;
  logic [NumWays-1:0][NumWays-1:0] alt_mask;

  logic [PathSlots-1:0] path_used_q;
  logic [PathSlots-1:0][WayW-1:0] path_way_q;
  logic [PathSlots-1:0][IdxW-1:0] path_slot_q;
  lgs_exact_entry_t [MaxMoves-1:0] path_entry_q;
  logic [MovesW-1:0] moves_q;

  logic [NumWays-1:0] can_end;
  logic [WayW-1:0] end_opt;
  logic [WayW-1:0] end_way;
  logic [NumWays-1:0] eligible;
  logic [WayW-1:0] link;
  logic [15:0] lfsr_q;

  // alternatives exclude the way the option sits in
  for (genvar v = 0; v < NumWays; v++) begin : g_mask
    for (genvar w = 0; w < NumWays; w++) begin : g_way
      assign alt_mask[v][w] = (v != w);
    end
  end

  // options of the current level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opt_valid_q <= '0;
      level_q     <= '0;
    end else if (start_i) begin
      opt_valid_q <= '1;
      level_q     <= MovesW'(1);
    end else if (choose_i && !found_o && !dead_o) begin
      opt_valid_q <= next_re_o;
      level_q     <= level_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      opt_slot_q <= cand_slot_i;
    end else if (choose_i) begin
      opt_slot_q <= next_slot_o;
    end
    if (start_i || hash_i) begin
      fields_q <= fields_i;
    end
  end

  // other slots of every option, occupancy and path membership
  always_comb begin
    for (int v = 0; v < NumWays; v++) begin
      for (int w = 0; w < NumWays; w++) begin
        alt_slot[v][w] = fields_q[v][w][IdxW-1:0];
        alt_full[v][w] = mirror_i[w][alt_slot[v][w]];
        alt_path[v][w] = 1'b0;
        for (int p = 0; p < PathSlots; p++) begin
          if (path_used_q[p] && path_way_q[p] == WayW'(w) && path_slot_q[p] == alt_slot[v][w]) begin
            alt_path[v][w] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mirror_step_i) begin
      alt_slot_q <= alt_slot;
      alt_full_q <= alt_full;
      alt_path_q <= alt_path;
    end
  end

  // an option with an empty other slot ends the path
  always_comb begin
    can_end = '0;
    end_opt = '0;
    end_way = '0;
    for (int v = NumWays - 1; v >= 0; v--) begin
      can_end[v] = opt_valid_q[v] && |(~alt_full_q[v] & alt_mask[v]);
      if (can_end[v]) begin
        end_opt = WayW'(v);
      end
    end
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (!alt_full_q[end_opt][w] && alt_mask[end_opt][w]) begin
        end_way = WayW'(w);
      end
    end
  end

  assign found_o = |can_end;

  // next link, picked from a rotating start so that walks differ
  always_comb begin
    link = '0;
    for (int v = 0; v < NumWays; v++) begin
      eligible[v] = opt_valid_q[v] && |(~alt_path_q[v] & alt_mask[v]);
    end
    for (int r = NumWays - 1; r >= 0; r--) begin
      if (eligible[WayW'(lfsr_q[WayW-1:0]+WayW'(r))]) begin
        link = lfsr_q[WayW-1:0] + WayW'(r);
      end
    end
  end

  assign dead_o = !found_o && (level_q >= limit_i || eligible == '0);

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      next_re_o[w]   = alt_mask[link][w] && !alt_path_q[link][w];
      next_slot_o[w] = alt_slot_q[link][w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrSeed;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  // path record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_used_q <= '0;
      moves_q     <= '0;
    end else if (first_i) begin
      path_used_q <= PathSlots'(1);
      moves_q     <= '0;
    end else if (start_i) begin
      path_used_q <= '0;
    end else if (choose_i && !dead_o) begin
      path_used_q[level_q-1] <= 1'b1;
      if (found_o) begin
        path_used_q[level_q] <= 1'b1;
        moves_q              <= level_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_i) begin
      path_way_q[0]  <= first_way_i;
      path_slot_q[0] <= first_slot_i;
    end else if (choose_i && !dead_o) begin
      if (found_o) begin
        path_way_q[level_q-1]   <= end_opt;
        path_slot_q[level_q-1]  <= opt_slot_q[end_opt];
        path_entry_q[level_q-1] <= entry_i[end_opt];
        path_way_q[level_q]     <= end_way;
        path_slot_q[level_q]    <= alt_slot_q[end_opt][end_way];
      end else begin
        path_way_q[level_q-1]   <= link;
        path_slot_q[level_q-1]  <= opt_slot_q[link];
        path_entry_q[level_q-1] <= entry_i[link];
      end
    end
  end

  assign opt_valid_o  = opt_valid_q;
  assign level_o      = level_q;
  assign moves_o      = moves_q;
  assign path_way_o   = path_way_q;
  assign path_slot_o  = path_slot_q;
  assign path_entry_o = path_entry_q;

`ifndef SYNTHESIS
  logic path_distinct;
  logic path_linked;

  always_comb begin
    path_distinct = 1'b1;
    path_linked   = 1'b1;
    for (int i = 0; i < PathSlots; i++) begin
      for (int j = i + 1; j < PathSlots; j++) begin
        if (i <= int'(moves_q) && j <= int'(moves_q) && path_way_q[i] == path_way_q[j] &&
            path_slot_q[i] == path_slot_q[j]) begin
          path_distinct = 1'b0;
        end
      end
      if (i < int'(moves_q) && path_way_q[i] == path_way_q[i+1]) begin
        path_linked = 1'b0;
      end
    end
  end
`endif

  `LGS_ASSERT_INIT(PathDepth_A, DEPTH >= 256 && DEPTH <= 4096)
  `LGS_ASSERT(PathDistinct_A, exec_i |-> path_distinct, clk_i, !rst_ni)
  `LGS_ASSERT(PathLinked_A, exec_i |-> path_linked, clk_i, !rst_ni)
  `LGS_ASSERT(PathMoves_A, moves_q <= MovesW'(MaxMoves), clk_i, !rst_ni)
  `LGS_ASSERT(PathLevel_A, level_q <= MovesW'(MaxMoves), clk_i, !rst_ni)
  `LGS_ASSERT(PathLimit_A, limit_i >= MovesW'(1) && limit_i <= MovesW'(MaxMoves), clk_i, !rst_ni)
  `LGS_ASSERT(PathUsed_A, exec_i |-> path_used_q[moves_q], clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PathSteps_A, (start_i || first_i) && (hash_i || mirror_step_i || choose_i),
                    clk_i, !rst_ni)

endmodule
