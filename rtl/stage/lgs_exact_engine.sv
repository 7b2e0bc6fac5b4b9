`include "lgs_assert.svh"

module lgs_exact_engine
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
#(
    parameter  int unsigned DEPTH = ExactDepthDefault,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         tbl_req_valid_i,
    input  lgs_tbl_req_t tbl_req_i,
    output logic         tbl_req_ready_o,
    output lgs_tbl_rsp_t tbl_rsp_o,

    output logic             [NumWays-1:0]                 b_req_o,
    output logic             [NumWays-1:0]                 b_we_o,
    output logic             [NumWays-1:0][      IdxW-1:0] b_addr_o,
    output lgs_exact_entry_t [NumWays-1:0]                 b_entry_o,
    input  logic             [NumWays-1:0][EntryCodeW-1:0] b_rdata_i,

    // repair reads of port b, decoded here for the scrub corrections
    input  logic             [NumWays-1:0] rep_read_i,
    output lgs_exact_entry_t [NumWays-1:0] rep_entry_o,
    output logic             [NumWays-1:0] rep_sbe_o,
    output logic             [NumWays-1:0] rep_dbe_o,

    output lgs_exact_entry_t [StashEntries-1:0] stash_o,
    output logic             [            31:0] seed_a_o,
    output logic             [            31:0] seed_b_o,
    output lgs_exact_err_t   [     NumWays-1:0] err_o,
    output logic                                init_done_o
);

  localparam int unsigned CountW = $clog2(NumWays * DEPTH + StashEntries + 1);

  typedef enum logic [3:0] {
    EngSweep,
    EngIdle,
    EngHash,
    EngRead,
    EngData,
    EngDecode,
    EngCheck,
    EngHashOpt,
    EngMirror,
    EngChoose,
    EngWrite
  } eng_state_e;

  typedef enum logic {
    FlowCand,
    FlowWalk
  } eng_flow_e;

  typedef logic [NumWays-1:0][IdxW-1:0] slots_t;

  eng_state_e state_q;
  eng_state_e state_d;
  eng_flow_e flow_q;
  eng_flow_e flow_d;

  logic [IdxW-1:0] sweep_q;
  logic init_done_q;

  lgs_tbl_req_t req_q;
  lgs_exact_entry_t new_entry;
  lgs_tbl_rsp_t rsp_d;
  lgs_tbl_rsp_t rsp_q;
  logic accept;

  logic [TermW-1:0] term_a;
  logic [TermW-1:0] term_b;
  logic seed_write;

  logic drain_q;
  logic [StashEntries-1:0] drain_ready;
  logic [StashIdxW-1:0] drain_idx;
  logic drain_start;
  logic drain_done;
  logic drain_abort;
  logic drain_clear_q;
  logic way_freed;

  logic chain_q;
  logic chain_ok;
  logic place;
  logic chain_start;
  logic chain_end;
  logic [StashIdxW-1:0] chain_idx;
  lgs_tbl_rsp_t chain_rsp_q;
  lgs_tbl_rsp_t done_rsp;
  logic [StashEntries-1:0] stash_valid;
  logic [MovesW-1:0] limit_q;

  logic [NumWays-1:0][DEPTH-1:0] mirror_q;

  logic stash_match;
  logic [StashIdxW-1:0] stash_match_idx;
  logic stash_hit_q;
  logic [StashIdxW-1:0] stash_hit_idx_q;
  logic stash_free;
  logic stash_set;
  logic stash_clear;
  logic [CountW-1:0] count_q;
  logic count_inc;
  logic count_dec;

  slots_t cand_slot_q;
  logic [NumWays-1:0] cand_full_q;
  slots_t read_slot_q;
  slots_t read_slot_d;
  lgs_exact_entry_t [NumWays-1:0] dec_entry;
  logic [NumWays-1:0] dec_sbe;
  logic [NumWays-1:0] dec_dbe;
  lgs_exact_entry_t [NumWays-1:0] entry_q;
  logic [NumWays-1:0] dbe_q;
  logic [NumWays-1:0] issue;

  lgs_exact_fields_t [NumWays-1:0] fields;
  logic [NumWays-1:0][ExactKeyW-1:0] hash_key;

  logic [NumWays-1:0] key_hit;
  logic [NumWays-1:0] cand_bad;
  logic [NumWays-1:0] opt_bad;
  logic [WayW-1:0] hit_way;
  logic [WayW-1:0] empty_way;

  logic first;
  logic [WayW-1:0] first_way;
  logic start;
  logic [NumWays-1:0] opt_valid;
  logic found;
  logic dead;
  logic [NumWays-1:0] next_re;
  slots_t next_slot;
  logic [MovesW-1:0] moves;
  logic [MovesW-1:0] level;
  logic [PathSlots-1:0][WayW-1:0] path_way;
  logic [PathSlots-1:0][IdxW-1:0] path_slot;
  lgs_exact_entry_t [MaxMoves-1:0] path_entry;
  logic [MovesW-1:0] step_q;
  logic [MovesW-1:0] step_d;

  function automatic logic [WayW-1:0] lowest(logic [NumWays-1:0] mask);
    logic [WayW-1:0] way;
    way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (mask[w]) way = WayW'(w);
    end
    return way;
  endfunction

  assign accept = state_q == EngIdle && tbl_req_valid_i;

  assign new_entry.valid  = 1'b1;
  assign new_entry.key    = req_q.key;
  assign new_entry.action = req_q.action;
  assign new_entry.data   = req_q.data;

  // key hashes, way 0 also serving the request key in EngHash
  for (genvar w = 0; w < NumWays; w++) begin : g_hash
    assign hash_key[w] = (w == 0 && state_q == EngHash) ? req_q.key : entry_q[w].key;

    lgs_exact_hash u_hash (
        .key_i   (hash_key[w]),
        .term_a_i(term_a),
        .term_b_i(term_b),
        .fields_o(fields[w])
    );
  end

  assign seed_write = accept && tbl_req_i.op == TblSeed && count_q == '0;

  lgs_exact_seed u_seed (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (seed_write),
      .seed_a_i(tbl_req_i.key[31:0]),
      .seed_b_i(tbl_req_i.key[63:32]),
      .seed_a_o(seed_a_o),
      .seed_b_o(seed_b_o),
      .term_a_o(term_a),
      .term_b_o(term_b)
  );

  // read data and correction
  assign issue = b_req_o & ~b_we_o;

  lgs_exact_read #(
      .DEPTH(DEPTH)
  ) u_read (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (issue),
      .rep_read_i (rep_read_i),
      .rdata_i    (b_rdata_i),
      .slot_i     (read_slot_q),
      .load_i     (state_q == EngDecode),
      .dec_entry_o(dec_entry),
      .dec_sbe_o  (dec_sbe),
      .dec_dbe_o  (dec_dbe),
      .entry_o    (entry_q),
      .dbe_o      (dbe_q),
      .err_o      (err_o)
  );

  // candidate checks
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      key_hit[w]  = cand_full_q[w] && !dbe_q[w] && entry_q[w].valid && entry_q[w].key == req_q.key;
      cand_bad[w] = cand_full_q[w] && dbe_q[w];
      opt_bad[w]  = opt_valid[w] && dbe_q[w];
    end
    hit_way   = lowest(key_hit);
    empty_way = lowest(~cand_full_q);
  end

  lgs_exact_stash u_stash (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .key_i      (req_q.key),
      .match_o    (stash_match),
      .match_idx_o(stash_match_idx),
      .free_o     (stash_free),
      .set_i      (stash_set),
      .entry_i    (new_entry),
      .clear_i    (stash_clear || drain_clear_q),
      .clear_idx_i(stash_hit_idx_q),
      .stash_o    (stash_o)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == EngHash) begin
      stash_hit_q     <= stash_match;
      stash_hit_idx_q <= stash_match_idx;
      for (int w = 0; w < NumWays; w++) begin
        cand_slot_q[w] <= fields[0][w][IdxW-1:0];
      end
    end
    if (state_q == EngRead) begin
      for (int w = 0; w < NumWays; w++) begin
        cand_full_q[w] <= mirror_q[w][cand_slot_q[w]];
      end
    end
  end

  assign drain_start = state_q == EngIdle && !tbl_req_valid_i && drain_ready != '0;

  // sequencer
  always_comb begin
    state_d     = state_q;
    flow_d      = flow_q;
    step_d      = step_q;
    read_slot_d = read_slot_q;
    rsp_d       = '0;
    first       = 1'b0;
    first_way   = '0;
    start       = 1'b0;
    stash_set   = 1'b0;
    stash_clear = 1'b0;
    count_inc   = 1'b0;
    count_dec   = 1'b0;
    drain_done  = 1'b0;
    way_freed   = 1'b0;
    chain_start = 1'b0;
    done_rsp    = '0;
    place       = 1'b0;

    unique case (state_q)
      EngSweep: begin
        if (sweep_q == IdxW'(DEPTH - 1)) state_d = EngIdle;
      end

      EngIdle: begin
        if (accept) begin
          unique case (tbl_req_i.op)
            TblInsert, TblDelete: state_d = EngHash;
            TblSeed: begin
              rsp_d.valid  = 1'b1;
              rsp_d.status = (count_q == '0) ? StOk : StLocked;
            end
            default: begin
              rsp_d.valid  = 1'b1;
              rsp_d.status = StBadOpcode;
            end
          endcase
        end else if (drain_start) begin
          state_d = EngHash;
        end
      end

      EngHash: begin
        state_d = EngRead;
      end

      EngRead: begin
        read_slot_d = cand_slot_q;
        flow_d      = FlowCand;
        state_d     = EngData;
      end

      EngData: begin
        state_d = EngDecode;
      end

      EngDecode: begin
        state_d = (flow_q == FlowCand) ? EngCheck : EngHashOpt;
      end

      EngCheck: begin
        rsp_d.status = StOk;
        if (drain_q) begin
          if (|cand_bad) begin
            drain_done = 1'b1;
            state_d    = EngIdle;
          end else begin
            place = 1'b1;
          end
        end else if (req_q.op == TblDelete) begin
          if (stash_hit_q) begin
            stash_clear = 1'b1;
            count_dec   = 1'b1;
            rsp_d.valid = 1'b1;
            state_d     = EngIdle;
          end else if (|key_hit) begin
            first     = 1'b1;
            first_way = hit_way;
            step_d    = '0;
            state_d   = EngWrite;
          end else begin
            rsp_d.valid  = 1'b1;
            rsp_d.status = (|cand_bad) ? StEccError : StMissing;
            state_d      = EngIdle;
          end
        end else if (stash_hit_q || |key_hit) begin
          rsp_d.valid  = 1'b1;
          rsp_d.status = StDup;
          state_d      = EngIdle;
        end else if (|cand_bad) begin
          rsp_d.valid  = 1'b1;
          rsp_d.status = StEccError;
          state_d      = EngIdle;
        end else begin
          place = 1'b1;
        end

        // an empty candidate takes the key, otherwise a path is searched
        if (place) begin
          if (!(&cand_full_q)) begin
            first     = 1'b1;
            first_way = empty_way;
            step_d    = '0;
            state_d   = EngWrite;
          end else begin
            start   = 1'b1;
            state_d = EngMirror;
          end
        end
      end

      EngHashOpt: begin
        if (|opt_bad) begin
          rsp_d.valid  = !drain_q;
          rsp_d.status = StEccError;
          drain_done   = drain_q;
          state_d      = EngIdle;
        end else begin
          state_d = EngMirror;
        end
      end

      EngMirror: begin
        state_d = EngChoose;
      end

      EngChoose: begin
        if (found) begin
          step_d  = level;
          state_d = EngWrite;
        end else if (dead) begin
          rsp_d.valid  = !drain_q;
          rsp_d.status = stash_free ? StOk : StFull;
          stash_set    = stash_free && !drain_q;
          count_inc    = stash_free && !drain_q;
          drain_done   = drain_q;
          state_d      = EngIdle;
        end else begin
          read_slot_d = next_slot;
          flow_d      = FlowWalk;
          state_d     = EngData;
        end
      end

      EngWrite: begin
        step_d = step_q - 1'b1;
        if (step_q == '0) begin
          state_d = EngIdle;
          if (drain_q) begin
            drain_done = 1'b1;
          end else begin
            done_rsp.valid  = 1'b1;
            done_rsp.status = StOk;
            done_rsp.moves  = (req_q.op == TblInsert) ? moves : '0;
            count_inc       = req_q.op == TblInsert;
            count_dec       = req_q.op == TblDelete;
            way_freed       = req_q.op == TblDelete;
            if (chain_ok) begin
              chain_start = 1'b1;
              state_d     = EngHash;
            end else begin
              rsp_d = done_rsp;
            end
          end
        end
      end

      default: state_d = EngIdle;
    endcase

    // the insert that a drain is chained to is answered when the drain ends
    chain_end = chain_q && drain_done;
    if (chain_end) begin
      rsp_d = chain_rsp_q;
    end

    // a drain gives way to a request until its first write
    drain_abort = drain_q && !chain_q && tbl_req_valid_i && state_q != EngIdle &&
        state_q != EngWrite;
    if (drain_abort) begin
      state_d    = EngIdle;
      first      = 1'b0;
      start      = 1'b0;
      drain_done = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= EngSweep;
      flow_q      <= FlowCand;
      sweep_q     <= '0;
      init_done_q <= 1'b0;
      step_q      <= '0;
      rsp_q       <= '0;
    end else begin
      state_q <= state_d;
      flow_q  <= flow_d;
      step_q  <= step_d;
      rsp_q   <= rsp_d;
      if (state_q == EngSweep) begin
        sweep_q <= sweep_q + 1'b1;
        if (sweep_q == IdxW'(DEPTH - 1)) init_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q <= tbl_req_i;
    end else if (drain_start) begin
      req_q.op     <= TblInsert;
      req_q.key    <= stash_o[drain_idx].key;
      req_q.action <= stash_o[drain_idx].action;
      req_q.data   <= stash_o[drain_idx].data;
    end else if (chain_start) begin
      req_q.op     <= TblInsert;
      req_q.key    <= stash_o[chain_idx].key;
      req_q.action <= stash_o[chain_idx].action;
      req_q.data   <= stash_o[chain_idx].data;
    end
    read_slot_q <= read_slot_d;
    if (chain_start) begin
      chain_rsp_q <= done_rsp;
    end
  end

  lgs_exact_drain u_drain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .idle_i       (state_q == EngIdle),
      .write_i      (state_q == EngWrite),
      .accept_i     (accept),
      .insert_i     (req_q.op == TblInsert),
      .stash_valid_i(stash_valid),
      .hit_idx_i    (stash_hit_idx_q),
      .way_freed_i  (way_freed),
      .drain_start_i(drain_start),
      .drain_done_i (drain_done),
      .chain_start_i(chain_start),
      .moves_i      (moves),
      .drain_ready_o(drain_ready),
      .drain_idx_o  (drain_idx),
      .drain_o      (drain_q),
      .clear_o      (drain_clear_q),
      .chain_ok_o   (chain_ok),
      .chain_idx_o  (chain_idx),
      .chain_o      (chain_q),
      .limit_o      (limit_q)
  );

  // path search
  lgs_exact_path #(
      .DEPTH(DEPTH)
  ) u_path (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mirror_i     (mirror_q),
      .entry_i      (entry_q),
      .fields_i     (fields),
      .first_i      (first),
      .first_way_i  (first_way),
      .first_slot_i (cand_slot_q[first_way]),
      .start_i      (start),
      .cand_slot_i  (cand_slot_q),
      .hash_i       (state_q == EngHashOpt && !(|opt_bad)),
      .mirror_step_i(state_q == EngMirror),
      .choose_i     (state_q == EngChoose),
      .limit_i      (limit_q),
      .opt_valid_o  (opt_valid),
      .found_o      (found),
      .dead_o       (dead),
      .next_re_o    (next_re),
      .next_slot_o  (next_slot),
      .level_o      (level),
      .exec_i       (state_q == EngWrite),
      .moves_o      (moves),
      .path_way_o   (path_way),
      .path_slot_o  (path_slot),
      .path_entry_o (path_entry)
  );

  // port b and valid mirror
  lgs_exact_write #(
      .DEPTH(DEPTH)
  ) u_write (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sweep_i     (state_q == EngSweep),
      .sweep_slot_i(sweep_q),
      .read_i      (state_q == EngRead),
      .cand_slot_i (cand_slot_q),
      .walk_i      (state_q == EngChoose && !found && !dead),
      .walk_re_i   (next_re),
      .walk_slot_i (next_slot),
      .read_slot_i (read_slot_q),
      .write_i     (state_q == EngWrite),
      .insert_i    (req_q.op == TblInsert),
      .path_way_i  (path_way),
      .path_slot_i (path_slot),
      .path_entry_i(path_entry),
      .step_i      (step_q),
      .new_entry_i (new_entry),
      .b_req_o     (b_req_o),
      .b_we_o      (b_we_o),
      .b_addr_o    (b_addr_o),
      .b_entry_o   (b_entry_o),
      .mirror_o    (mirror_q)
  );

  // occupancy, which locks the seeds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_inc) begin
      count_q <= count_q + 1'b1;
    end else if (count_dec) begin
      count_q <= count_q - 1'b1;
    end
  end

  for (genvar s = 0; s < StashEntries; s++) begin : g_stash_valid
    assign stash_valid[s] = stash_o[s].valid;
  end

  assign rep_entry_o     = dec_entry;
  assign rep_sbe_o       = dec_sbe;
  assign rep_dbe_o       = dec_dbe;
  assign tbl_req_ready_o = state_q == EngIdle;
  assign tbl_rsp_o       = rsp_q;
  assign init_done_o     = init_done_q;

`ifndef SYNTHESIS
  logic [NumWays-1:0] entry_valid;

  for (genvar w = 0; w < NumWays; w++) begin : g_valid
    assign entry_valid[w] = entry_q[w].valid;
  end
`endif

  `LGS_ASSERT_INIT(EngDepth_A, DEPTH >= 256 && DEPTH <= 4096 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT_KNOWN(EngStateKnown_A, state_q, clk_i, !rst_ni)
  `LGS_ASSERT(ReqKnown_A, tbl_req_valid_i |-> !$isunknown(tbl_req_i), clk_i, !rst_ni)
  `LGS_ASSERT(ReadyAfterSweep_A, tbl_req_ready_o |-> init_done_o, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(CountOverflow_A,
                    count_inc && count_q == CountW'(NumWays * DEPTH + StashEntries), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(CountUnderflow_A, count_dec && count_q == '0, clk_i, !rst_ni)
  `LGS_ASSERT(MirrorAgrees_A,
              state_q == EngCheck |-> (entry_valid & ~dbe_q) == (cand_full_q & ~dbe_q), clk_i,
              !rst_ni)
  `LGS_ASSERT(VictimValid_A, state_q == EngHashOpt |-> (opt_valid & ~dbe_q & ~entry_valid) == '0,
              clk_i, !rst_ni)
  `LGS_ASSERT(OneWritePerMove_A, state_q == EngWrite |-> $countones(b_we_o) == 1, clk_i, !rst_ni)
  `LGS_ASSERT(RspPulse_A, tbl_rsp_o.valid |=> !tbl_rsp_o.valid || $past(accept), clk_i, !rst_ni)

  `LGS_COVER(LongPath_C, state_q == EngChoose && found && level == MovesW'(MaxMoves), clk_i,
             !rst_ni)
  `LGS_COVER(StashInsert_C, state_q == EngChoose && dead && stash_free, clk_i, !rst_ni)
  `LGS_COVER(Full_C, tbl_rsp_o.valid && tbl_rsp_o.status == StFull, clk_i, !rst_ni)
  `LGS_COVER(VictimEcc_C, state_q == EngHashOpt && |opt_bad, clk_i, !rst_ni)
  `LGS_ASSERT(DrainUnique_A, state_q == EngCheck && drain_q |-> key_hit == '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(DrainClearSet_A, drain_clear_q && (stash_set || stash_clear), clk_i, !rst_ni)

  `LGS_COVER(DrainPath_C, drain_clear_q && moves != '0, clk_i, !rst_ni)
  `LGS_COVER(DrainAbort_C, drain_abort, clk_i, !rst_ni)
  `LGS_COVER(DrainDead_C, drain_q && state_q == EngChoose && dead, clk_i, !rst_ni)
  `LGS_COVER(ChainDrain_C, chain_q && drain_clear_q, clk_i, !rst_ni)
  `LGS_COVER(ChainDead_C, chain_end && state_q == EngChoose, clk_i, !rst_ni)
  `LGS_ASSERT(ChainLimit_A, chain_q && state_q == EngChoose |-> level <= limit_q, clk_i, !rst_ni)
  `LGS_ASSERT(ChainAnswer_A, chain_q && state_q != EngIdle && !chain_end |-> !rsp_d.valid, clk_i,
              !rst_ni)
  `LGS_ASSERT_NEVER(ChainNested_A, chain_start && (drain_q || chain_q), clk_i, !rst_ni)

endmodule
