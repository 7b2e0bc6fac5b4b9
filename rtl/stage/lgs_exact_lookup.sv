`include "lgs_assert.svh"

module lgs_exact_lookup
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
#(
    parameter  int unsigned DEPTH = ExactDepthDefault,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 lkp_valid_i,
    input logic [ExactKeyW-1:0] lkp_key_i,
    // the way indices use crc bits [23:0] only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [         31:0] lkp_crc_a_i,
    input logic [         31:0] lkp_crc_b_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic            scrub_valid_i,
    input logic [IdxW-1:0] scrub_slot_i,

    output logic                               a_re_o,
    output logic [NumWays-1:0][      IdxW-1:0] a_addr_o,
    input  logic [NumWays-1:0][EntryCodeW-1:0] a_rdata_i,

    input lgs_exact_entry_t [StashEntries-1:0] stash_i,

    output logic                             res_valid_o,
    output logic                             res_hit_o,
    output logic                             res_dbe_o,
    output logic           [ ActionIdxW-1:0] res_action_o,
    output logic           [ActionDataW-1:0] res_data_o,
    output lgs_exact_err_t [    NumWays-1:0] err_o,

    output logic             [NumWays-1:0] corr_valid_o,
    output lgs_exact_entry_t [NumWays-1:0] corr_entry_o
);

  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic                   hit;
    logic [ActionIdxW-1:0]  action;
    logic [ActionDataW-1:0] data;
  } stash_res_t;

  lgs_exact_fields_t fields;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] scrub_q;
  logic [ExactKeyW-1:0] key_q[3];
  logic [NumWays-1:0][IdxW-1:0] slot_q[3];
  stash_res_t stash_res;
  stash_res_t stash_res_q[3];

  logic [NumWays-1:0][EntryCodeW-1:0] raw_q;
  lgs_exact_entry_t [NumWays-1:0] dec_entry;
  logic [NumWays-1:0] dec_sbe;
  logic [NumWays-1:0] dec_dbe;
  lgs_exact_entry_t [NumWays-1:0] entry_q;
  logic [NumWays-1:0] sbe_q;
  logic [NumWays-1:0] dbe_q;

  logic [NumWays-1:0] way_hit;
  logic res_hit_d;
  logic res_dbe_d;
  logic [ActionIdxW-1:0] res_action_d;
  logic [ActionDataW-1:0] res_data_d;
  lgs_exact_err_t [NumWays-1:0] err_d;

  logic res_valid_q;
  logic res_hit_q;
  logic res_dbe_q;
  logic [ActionIdxW-1:0] res_action_q;
  logic [ActionDataW-1:0] res_data_q;
  lgs_exact_err_t [NumWays-1:0] err_q;

  // way reads, of a lookup or of a scrub step
  assign fields = lgs_exact_split(lkp_crc_a_i[TermW-1:0], lkp_crc_b_i[TermW-1:0]);
  assign a_re_o = lkp_valid_i || scrub_valid_i;

  for (genvar w = 0; w < NumWays; w++) begin : g_addr
    assign a_addr_o[w] = scrub_valid_i ? scrub_slot_i : fields[w][IdxW-1:0];
  end

  // stash compare, in the cycle of the way reads
  always_comb begin
    stash_res = '0;
    for (int s = StashEntries - 1; s >= 0; s--) begin
      if (stash_i[s].valid && stash_i[s].key == lkp_key_i) begin
        stash_res.hit    = 1'b1;
        stash_res.action = stash_i[s].action;
        stash_res.data   = stash_i[s].data;
      end
    end
  end

  // control and key pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      scrub_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], lkp_valid_i};
      scrub_q <= {scrub_q[Stages-2:0], scrub_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    key_q[0]       <= lkp_key_i;
    key_q[1]       <= key_q[0];
    key_q[2]       <= key_q[1];
    slot_q[0]      <= a_addr_o;
    slot_q[1]      <= slot_q[0];
    slot_q[2]      <= slot_q[1];
    stash_res_q[0] <= stash_res;
    stash_res_q[1] <= stash_res_q[0];
    stash_res_q[2] <= stash_res_q[1];
  end

  // read data, then correction
  always_ff @(posedge clk_i) begin
    raw_q <= a_rdata_i;
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_dec
    lgs_secded_dec #(
        .DATA_W(EntryW)
    ) u_dec (
        .code_i(raw_q[w]),
        .data_o(dec_entry[w]),
        .sbe_o (dec_sbe[w]),
        .dbe_o (dec_dbe[w])
    );
  end

  always_ff @(posedge clk_i) begin
    entry_q <= dec_entry;
    sbe_q   <= dec_sbe;
    dbe_q   <= dec_dbe;
  end

  // compare and select
  for (genvar w = 0; w < NumWays; w++) begin : g_hit
    assign way_hit[w] = !dbe_q[w] && entry_q[w].valid && entry_q[w].key == key_q[2];
  end

  always_comb begin
    res_hit_d    = stash_res_q[2].hit;
    res_action_d = stash_res_q[2].hit ? stash_res_q[2].action : '0;
    res_data_d   = stash_res_q[2].hit ? stash_res_q[2].data : '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        res_hit_d    = 1'b1;
        res_action_d = entry_q[w].action;
        res_data_d   = entry_q[w].data;
      end
    end
    res_dbe_d = !res_hit_d && |dbe_q;
  end

  // one event per way read with an error
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      err_d[w].valid = (valid_q[2] || scrub_q[2]) && (sbe_q[w] || dbe_q[w]);
      err_d[w].dbe   = dbe_q[w];
      err_d[w].way   = WayW'(w);
      err_d[w].slot  = MaxSlotW'(slot_q[2][w]);
    end
  end

  // corrected entries of a scrub step, written back through port b
  assign corr_valid_o = sbe_q & {NumWays{scrub_q[2]}};
  assign corr_entry_o = entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      res_valid_q <= valid_q[2];
      err_q       <= err_d;
    end
  end

  always_ff @(posedge clk_i) begin
    res_hit_q    <= res_hit_d;
    res_dbe_q    <= res_dbe_d;
    res_action_q <= res_action_d;
    res_data_q   <= res_data_d;
  end

  assign res_valid_o  = res_valid_q;
  assign res_hit_o    = res_hit_q;
  assign res_dbe_o    = res_dbe_q;
  assign res_action_o = res_action_q;
  assign res_data_o   = res_data_q;
  assign err_o        = err_q;

  `LGS_ASSERT_INIT(LkpDepth_A, DEPTH >= 256 && DEPTH <= 4096 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT_KNOWN(LkpValidKnown_A, lkp_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(LkpKeyKnown_A, lkp_valid_i |-> !$isunknown({lkp_key_i, lkp_crc_a_i, lkp_crc_b_i}),
              clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(LkpScrubOverlap_A, lkp_valid_i && scrub_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(ResOneHot_A, res_valid_o |-> !(res_hit_o && res_dbe_o), clk_i, !rst_ni)
  `LGS_ASSERT(ResKnown_A, res_valid_o |-> !$isunknown({res_hit_o, res_dbe_o}), clk_i, !rst_ni)

endmodule
