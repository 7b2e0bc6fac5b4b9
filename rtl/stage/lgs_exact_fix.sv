`include "lgs_assert.svh"

module lgs_exact_fix
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
#(
    parameter  int unsigned DEPTH = ExactDepthDefault,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic            scrub_valid_i,
    input logic [IdxW-1:0] scrub_slot_i,

    input logic             [NumWays-1:0] corr_valid_i,
    input lgs_exact_entry_t [NumWays-1:0] corr_entry_i,

    input logic             [NumWays-1:0]           eng_req_i,
    input logic             [NumWays-1:0]           eng_we_i,
    input logic             [NumWays-1:0][IdxW-1:0] eng_addr_i,
    input lgs_exact_entry_t [NumWays-1:0]           eng_entry_i,

    // repair reads, decoded by the engine two cycles after they are issued
    output logic             [NumWays-1:0] rep_read_o,
    input  lgs_exact_entry_t [NumWays-1:0] rep_entry_i,
    input  logic             [NumWays-1:0] rep_sbe_i,
    input  logic             [NumWays-1:0] rep_dbe_i,
    output lgs_exact_err_t   [NumWays-1:0] rep_err_o,

    // scrub corrections that a repair reports, a cycle after they arrive
    output logic [NumWays-1:0] quiet_o,

    output logic [NumWays-1:0]                 b_req_o,
    output logic [NumWays-1:0]                 b_we_o,
    output logic [NumWays-1:0][      IdxW-1:0] b_addr_o,
    output logic [NumWays-1:0][EntryCodeW-1:0] b_wdata_o
);

  // a scrub read reaches the correction three cycles after it is issued
  localparam int unsigned Track = 3;
  localparam int unsigned GroupW = FixGroupW;
  localparam int unsigned Groups = DEPTH >> GroupW;
  localparam int unsigned GroupIdxW = IdxW - GroupW;

  logic [Track-1:0] track_valid_q;
  logic [Track-1:0][IdxW-1:0] track_slot_q;
  logic [Track-1:0][NumWays-1:0] track_hit_q;
  logic [NumWays-1:0] hit_issue;
  logic [Track-2:0][NumWays-1:0] hit_track;
  logic [Track-1:0][NumWays-1:0] track_rep_q;
  logic [NumWays-1:0] rep_hit_issue;
  logic [Track-2:0][NumWays-1:0] rep_hit_track;
  logic [NumWays-1:0] repaired;

  logic [NumWays-1:0] arrive;
  logic [NumWays-1:0] eng_write;
  logic [NumWays-1:0] fix_write;
  logic [NumWays-1:0] defer;
  logic [NumWays-1:0] rep_write;
  logic [NumWays-1:0] rep_defer;
  logic [NumWays-1:0] rep_read;
  lgs_exact_entry_t [NumWays-1:0] wr_entry;

  // groups with a correction still to make, and the repair scan
  logic [NumWays-1:0][Groups-1:0] pend_q;
  logic [NumWays-1:0][Groups-1:0] pend_d;
  logic [NumWays-1:0] scan_q;
  logic [NumWays-1:0][GroupIdxW-1:0] scan_group_q;
  logic [NumWays-1:0][GroupW-1:0] scan_slot_q;
  logic [NumWays-1:0] scan_start;
  logic [NumWays-1:0][GroupIdxW-1:0] first_group;

  // repair read pipeline: read, decode, write
  logic [NumWays-1:0] rd_q;
  logic [NumWays-1:0][IdxW-1:0] rd_slot_q;
  logic [NumWays-1:0] cap_q;
  logic [NumWays-1:0] cap_ok_q;
  logic [NumWays-1:0][IdxW-1:0] cap_slot_q;
  logic [NumWays-1:0] wr_q;
  logic [NumWays-1:0][IdxW-1:0] wr_slot_q;
  lgs_exact_entry_t [NumWays-1:0] wr_entry_q;
  logic [NumWays-1:0] quiet_q;

  // a repair reports the error it corrects three cycles after its write, a
  // cycle in which no engine read of that way reports
  localparam int unsigned RepEvtDepth = 3;

  logic [RepEvtDepth-1:0][NumWays-1:0] rep_evt_q;
  logic [RepEvtDepth-1:0][NumWays-1:0][IdxW-1:0] rep_evt_slot_q;

  // port b, engine first, then an arriving correction, then a repair write,
  // then a repair read; a correction or repair write that loses marks its group
  assign arrive   = corr_valid_i & ~track_hit_q[Track-1] & ~track_rep_q[Track-1];
  assign repaired = corr_valid_i & track_rep_q[Track-1];

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      eng_write[w] = eng_req_i[w] && eng_we_i[w];
      fix_write[w] = !eng_req_i[w] && arrive[w];
      defer[w]     = eng_req_i[w] && arrive[w];
      rep_write[w] = !eng_req_i[w] && !arrive[w] && wr_q[w];
      rep_defer[w] = (eng_req_i[w] || arrive[w]) && wr_q[w];
      rep_read[w]  = !eng_req_i[w] && !arrive[w] && !wr_q[w] && scan_q[w];
    end
  end

  // engine and repair writes to the slot of every scrub read in flight. a
  // repair has then made and reported the correction of the scrub read.
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      hit_issue[w] = eng_write[w] && eng_addr_i[w] == scrub_slot_i;
      rep_hit_issue[w] = rep_write[w] && wr_slot_q[w] == scrub_slot_i;
      for (int k = 0; k < Track - 1; k++) begin
        hit_track[k][w] = eng_write[w] && eng_addr_i[w] == track_slot_q[k];
        rep_hit_track[k][w] = rep_write[w] && wr_slot_q[w] == track_slot_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[Track-2:0], scrub_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    track_slot_q[0] <= scrub_slot_i;
    track_hit_q[0]  <= hit_issue;
    track_rep_q[0]  <= rep_hit_issue;
    for (int k = 1; k < Track; k++) begin
      track_slot_q[k] <= track_slot_q[k-1];
      track_hit_q[k]  <= track_hit_q[k-1] | hit_track[k-1];
      track_rep_q[k]  <= track_rep_q[k-1] | rep_hit_track[k-1];
    end
  end

  // pending groups
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      first_group[w] = '0;
      for (int g = Groups - 1; g >= 0; g--) begin
        if (pend_q[w][g]) first_group[w] = GroupIdxW'(g);
      end
      scan_start[w] = !scan_q[w] && pend_q[w] != '0;
    end
  end

  // a mark in the cycle the scan of its group starts stays set
  always_comb begin
    pend_d = pend_q;
    for (int w = 0; w < NumWays; w++) begin
      for (int g = 0; g < Groups; g++) begin
        if (scan_start[w] && first_group[w] == GroupIdxW'(g)) pend_d[w][g] = 1'b0;
        if (defer[w] && track_slot_q[Track-1][IdxW-1:GroupW] == GroupIdxW'(g)) pend_d[w][g] = 1'b1;
        if (rep_defer[w] && wr_slot_q[w][IdxW-1:GroupW] == GroupIdxW'(g)) pend_d[w][g] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      scan_q <= '0;
    end else begin
      pend_q <= pend_d;
      for (int w = 0; w < NumWays; w++) begin
        if (scan_start[w]) begin
          scan_q[w] <= 1'b1;
        end else if (rep_read[w] && scan_slot_q[w] == '1) begin
          scan_q[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NumWays; w++) begin
      if (scan_start[w]) begin
        scan_group_q[w] <= first_group[w];
        scan_slot_q[w]  <= '0;
      end else if (rep_read[w]) begin
        scan_slot_q[w] <= scan_slot_q[w] + 1'b1;
      end
    end
  end

  // repair pipeline, dropped when the engine rewrites the slot meanwhile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q      <= '0;
      cap_q     <= '0;
      cap_ok_q  <= '0;
      wr_q      <= '0;
      rep_evt_q <= '0;
      quiet_q   <= '0;
    end else begin
      rep_evt_q <= {rep_evt_q[RepEvtDepth-2:0], rep_write};
      quiet_q   <= defer | repaired;
      for (int w = 0; w < NumWays; w++) begin
        rd_q[w] <= rep_read[w];
        cap_q[w] <= rd_q[w];
        cap_ok_q[w] <= rd_q[w] && !(eng_write[w] && eng_addr_i[w] == rd_slot_q[w]) &&
            !(fix_write[w] && track_slot_q[Track-1] == rd_slot_q[w]);
        wr_q[w]     <= cap_ok_q[w] && rep_sbe_i[w] && !rep_dbe_i[w] &&
            !(eng_write[w] && eng_addr_i[w] == cap_slot_q[w]) &&
            !(fix_write[w] && track_slot_q[Track-1] == cap_slot_q[w]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NumWays; w++) begin
      rd_slot_q[w]  <= {scan_group_q[w], scan_slot_q[w]};
      cap_slot_q[w] <= rd_slot_q[w];
      wr_slot_q[w]  <= cap_slot_q[w];
      wr_entry_q[w] <= rep_entry_i[w];
    end
    rep_evt_slot_q <= {rep_evt_slot_q[RepEvtDepth-2:0], wr_slot_q};
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      rep_err_o[w].valid = rep_evt_q[RepEvtDepth-1][w];
      rep_err_o[w].dbe   = 1'b0;
      rep_err_o[w].way   = WayW'(w);
      rep_err_o[w].slot  = MaxSlotW'(rep_evt_slot_q[RepEvtDepth-1][w]);
    end
  end

  // port b and encoders
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      b_req_o[w] = eng_req_i[w] || fix_write[w] || rep_write[w] || rep_read[w];
      b_we_o[w] = eng_req_i[w] ? eng_we_i[w] : !rep_read[w];
      b_addr_o[w] = eng_req_i[w] ? eng_addr_i[w] :
                    fix_write[w] ? track_slot_q[Track-1] :
                    rep_write[w] ? wr_slot_q[w] : {scan_group_q[w], scan_slot_q[w]};
      wr_entry[w] = eng_req_i[w] ? eng_entry_i[w] : fix_write[w] ? corr_entry_i[w] : wr_entry_q[w];
    end
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_enc
    lgs_secded_enc #(
        .DATA_W(EntryW)
    ) u_enc (
        .data_i(wr_entry[w]),
        .code_o(b_wdata_o[w])
    );
  end

  assign rep_read_o = rep_read;
  assign quiet_o    = quiet_q;

  `LGS_ASSERT_INIT(FixGroups_A, Groups >= 1 && (Groups << GroupW) == DEPTH)
  `LGS_ASSERT(CorrTracked_A, corr_valid_i != '0 |-> track_valid_q[Track-1], clk_i, !rst_ni)
  `LGS_ASSERT(ScrubAfterSweep_A, scrub_valid_i |-> init_done_i, clk_i, !rst_ni)

  // one mark per group stands for any number of corrections, so no correction
  // that loses the port is ever dropped
  for (genvar w = 0; w < NumWays; w++) begin : g_check
`ifndef SYNTHESIS
    logic defer_q;
    logic rep_defer_q;
    logic [GroupIdxW-1:0] defer_group_q;
    logic [GroupIdxW-1:0] rep_group_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        defer_q     <= 1'b0;
        rep_defer_q <= 1'b0;
      end else begin
        defer_q     <= defer[w];
        rep_defer_q <= rep_defer[w];
      end
    end

    always_ff @(posedge clk_i) begin
      defer_group_q <= track_slot_q[Track-1][IdxW-1:GroupW];
      rep_group_q   <= wr_slot_q[w][IdxW-1:GroupW];
    end
`endif

    `LGS_ASSERT(PortOnce_A, $countones({eng_req_i[w], fix_write[w], rep_write[w], rep_read[w]}
                ) <= 1, clk_i, !rst_ni)
    `LGS_ASSERT(DeferMarked_A, defer_q |-> pend_q[w][defer_group_q], clk_i, !rst_ni)
    `LGS_ASSERT(RepairMarked_A, rep_defer_q |-> pend_q[w][rep_group_q], clk_i, !rst_ni)
    `LGS_ASSERT(RepairInScan_A, rep_read[w] |-> scan_q[w], clk_i, !rst_ni)
  end

  `LGS_COVER(FixDeferred_C, defer != '0, clk_i, !rst_ni)
  `LGS_COVER(FixCancelled_C, (corr_valid_i & track_hit_q[Track-1]) != '0, clk_i, !rst_ni)
  `LGS_COVER(RepairWrite_C, rep_write != '0, clk_i, !rst_ni)
  `LGS_COVER(RepairDeferred_C, rep_defer != '0, clk_i, !rst_ni)
  `LGS_COVER(RepairCancelled_C, (cap_q & ~cap_ok_q) != '0, clk_i, !rst_ni)
  `LGS_COVER(ScrubRepaired_C, repaired != '0, clk_i, !rst_ni)

endmodule
