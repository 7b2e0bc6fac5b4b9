`include "lgs_assert.svh"

module lgs_tcam
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
#(
    parameter  int unsigned ENTRIES = TcamEntriesDefault,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              lkp_valid_i,
    input  logic            [   TcamKeyW-1:0] lkp_key_i,
    output logic                              res_valid_o,
    output logic                              res_hit_o,
    output logic            [ ActionIdxW-1:0] res_action_o,
    output logic            [ActionDataW-1:0] res_data_o,
    input  logic                              wr_valid_i,
    input  logic            [     IndexW-1:0] wr_index_i,
    input  lgs_tcam_entry_t                   wr_entry_i
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = ENTRIES / GroupSize;

  typedef struct packed {
    logic                   hit;
    logic [ActionIdxW-1:0]  action;
    logic [ActionDataW-1:0] data;
  } group_result_t;

  // entries
  lgs_tcam_entry_t [ENTRIES-1:0] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        entry_q[e] <= '0;
      end
    end else if (wr_valid_i) begin
      entry_q[wr_index_i] <= wr_entry_i;
    end
  end

  // compare and first match inside each group
  logic [ENTRIES-1:0] match;
  group_result_t [Groups-1:0] group_d;
  group_result_t [Groups-1:0] group_q;
  logic valid1_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign match[e] = entry_q[e].valid &&
        ((lkp_key_i & entry_q[e].mask) == (entry_q[e].value & entry_q[e].mask));
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_d[g] = '0;
      for (int k = GroupSize - 1; k >= 0; k--) begin
        if (match[g*GroupSize+k]) begin
          group_d[g].hit    = 1'b1;
          group_d[g].action = entry_q[g*GroupSize+k].action;
          group_d[g].data   = entry_q[g*GroupSize+k].data;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= lkp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  // first group with a hit
  group_result_t result_d;

  always_comb begin
    result_d = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_q[g].hit) begin
        result_d = group_q[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
      res_hit_o   <= 1'b0;
    end else begin
      res_valid_o <= valid1_q;
      res_hit_o   <= valid1_q && result_d.hit;
    end
  end

  always_ff @(posedge clk_i) begin
    res_action_o <= result_d.action;
    res_data_o   <= result_d.data;
  end

  `LGS_ASSERT_INIT(EntriesRange_A,
                   ENTRIES >= 16 && ENTRIES <= 256 && (ENTRIES & (ENTRIES - 1)) == 0)
  `LGS_ASSERT_KNOWN(WriteKnown_A, wr_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(WriteIndexKnown_A, wr_valid_i |-> !$isunknown(wr_index_i), clk_i, !rst_ni)
  `LGS_ASSERT(HitNeedsValid_A, res_hit_o |-> res_valid_o, clk_i, !rst_ni)

endmodule
