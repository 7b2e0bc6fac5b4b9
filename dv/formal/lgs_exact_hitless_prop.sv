module lgs_exact_hitless_prop
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
  import lgs_stage_pkg::EccExactPorts;
#(
    parameter  int unsigned DEPTH       = 256,
    // start at the first write of a path, or in a search
    parameter  bit          START_WRITE = 1'b1,
    localparam int unsigned IdxW        = $clog2(DEPTH)
) (
    input logic clk_i,

    input logic [StageW-1:0] stage_i,

    input logic         tbl_req_valid_i,
    input lgs_tbl_req_t tbl_req_i,

    input logic        scrub_valid_i,
    input logic [15:0] scrub_index_i
);

  localparam int unsigned LookupLatency = 4;
  localparam int unsigned SmallW = 8;

  // tracked key, its entry and its slots, free in the first cycle and held
  logic              [  ExactKeyW-1:0] key_q;
  logic              [ ActionIdxW-1:0] action_q;
  logic              [ActionDataW-1:0] data_q;
  lgs_exact_fields_t                   fields_q;

  always_ff @(posedge clk_i) begin
    key_q    <= key_q;
    action_q <= action_q;
    data_q   <= data_q;
    fields_q <= fields_q;
  end

  logic                             res_valid;
  logic                             res_hit;
  logic                             res_dbe;
  logic         [   ActionIdxW-1:0] res_action;
  logic         [  ActionDataW-1:0] res_data;
  logic         [             31:0] seed_a;
  logic         [             31:0] seed_b;
  logic                             tbl_req_ready;
  lgs_tbl_rsp_t                     tbl_rsp;
  lgs_ecc_evt_t [EccExactPorts-1:0] ecc_evt;
  logic                             init_done;

  // a lookup of the tracked key in every cycle and no reset, so that the
  // first cycle can be any legal state
  lgs_exact #(
      .DEPTH(DEPTH)
  ) u_exact (
      .clk_i          (clk_i),
      .rst_ni         (1'b1),
      .stage_i        (stage_i),
      .lkp_valid_i    (1'b1),
      .lkp_key_i      (key_q),
      .lkp_crc_a_i    ({8'h00, fields_q[1], fields_q[0]}),
      .lkp_crc_b_i    ({8'h00, fields_q[3], fields_q[2]}),
      .res_valid_o    (res_valid),
      .res_hit_o      (res_hit),
      .res_dbe_o      (res_dbe),
      .res_action_o   (res_action),
      .res_data_o     (res_data),
      .seed_a_o       (seed_a),
      .seed_b_o       (seed_b),
      .tbl_req_valid_i(tbl_req_valid_i),
      .tbl_req_i      (tbl_req_i),
      .tbl_req_ready_o(tbl_req_ready),
      .tbl_rsp_o      (tbl_rsp),
      .scrub_valid_i  (scrub_valid_i),
      .scrub_index_i  (scrub_index_i),
      .ecc_evt_o      (ecc_evt),
      .init_done_o    (init_done)
  );

  // abstract ram and hash pinned to the tracked key
  logic             [NumWays-1:0][      IdxW-1:0] slot;
  logic             [NumWays-1:0][EntryCodeW-1:0] word;
  lgs_exact_entry_t [NumWays-1:0]                 word_entry;
  logic             [NumWays-1:0]                 word_sbe;
  logic             [NumWays-1:0]                 word_dbe;

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    assign slot[w] = fields_q[w][IdxW-1:0];
    assign word[w] = u_exact.g_way[w].u_ram.track_q;

    always_comb begin
      assume (u_exact.g_way[w].u_ram.track_addr == slot[w]);
      assume (u_exact.u_engine.g_hash[w].u_hash.track_key == key_q);
      assume (u_exact.u_engine.g_hash[w].u_hash.track_fields == fields_q);
    end

    lgs_secded_dec #(
        .DATA_W(EntryW)
    ) u_dec (
        .code_i(word[w]),
        .data_o(word_entry[w]),
        .sbe_o (word_sbe[w]),
        .dbe_o (word_dbe[w])
    );
  end

  // every table read of a slot that is not one of the tracked key's comes
  // from the free words, and never holds a clean copy of the key, because
  // a key is only ever installed in its own slots
  logic [NumWays-1:0] raw_free_q;

  for (genvar w = 0; w < NumWays; w++) begin : g_free
    always_ff @(posedge clk_i) begin
      if (u_exact.u_engine.u_read.issue_q[w] || u_exact.u_engine.u_read.rep_read_q[w]) begin
        raw_free_q[w] <= u_exact.g_way[w].u_ram.b_free_q;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      assume (!(raw_free_q[w] && !u_exact.u_engine.u_read.dec_dbe_o[w] &&
                u_exact.u_engine.u_read.dec_entry_o[w].valid &&
                u_exact.u_engine.u_read.dec_entry_o[w].key == key_q));
    end
  end

  // copies of the tracked key. the stash entry that a drain clears in this
  // cycle is already in a way, and it does not count.
  lgs_exact_entry_t [StashEntries-1:0] stash;
  logic             [     NumWays-1:0] way_copy;
  logic             [     NumWays-1:0] way_right;
  logic             [StashEntries-1:0] stash_copy;
  logic             [StashEntries-1:0] stash_right;
  logic             [StashEntries-1:0] stash_leaving;
  logic             [             3:0] copies;

  assign stash = u_exact.stash;

  always_comb begin
    copies = '0;
    for (int w = 0; w < NumWays; w++) begin
      way_copy[w]  = !word_dbe[w] && word_entry[w].valid && word_entry[w].key == key_q;
      way_right[w] = word_entry[w].action == action_q && word_entry[w].data == data_q;
      copies += 4'(way_copy[w]);
    end
    for (int s = 0; s < StashEntries; s++) begin
      stash_copy[s] = stash[s].valid && stash[s].key == key_q;
      stash_right[s] = stash[s].action == action_q && stash[s].data == data_q;
      stash_leaving[s] = u_exact.u_engine.drain_clear_q &&
          u_exact.u_engine.stash_hit_idx_q == StashIdxW'(s);
      copies += 4'(stash_copy[s] && !stash_leaving[s]);
    end
  end

  // legal state between table operations
  logic installed;
  logic mirror_ok;
  logic quiet;
  logic legal;

  always_comb begin
    installed = copies == 4'd1 && (way_copy & ~way_right) == '0 &&
        (stash_copy & ~stash_right) == '0;
    mirror_ok = 1'b1;
    for (int w = 0; w < NumWays; w++) begin
      if (!word_dbe[w] && u_exact.u_engine.mirror_q[w][slot[w]] != word_entry[w].valid) begin
        mirror_ok = 1'b0;
      end
    end
    quiet = u_exact.u_lookup.scrub_q == '0 && u_exact.u_fix.track_valid_q == '0 &&
        u_exact.u_fix.pend_q == '0 && u_exact.u_fix.scan_q == '0 && u_exact.u_fix.rd_q == '0 &&
        u_exact.u_fix.cap_q == '0 && u_exact.u_fix.cap_ok_q == '0 && u_exact.u_fix.wr_q == '0;
    legal = init_done && !u_exact.u_engine.u_write.sweep_i && installed && mirror_ok && quiet;
  end

  // the engine writes the ways only in its write state
  logic writing;
  logic searching;
  logic hashing;

  assign writing   = u_exact.u_engine.u_write.write_i;
  assign searching = !tbl_req_ready && !writing;
  // EngHash, in which the stash compare of the request is loaded
  assign hashing   = u_exact.u_engine.state_q == 4'd2;

  // the request the engine works on. the tracked key is never inserted, so
  // it is the request key only in a drain of its own stash entry. the stash
  // index of a delete names the entry of its key once it is loaded, and the
  // stash entry of a finished drain is cleared in an idle cycle.
  lgs_tbl_req_t req;
  lgs_exact_entry_t hit_entry;
  logic draining;
  logic hit_copy;
  logic req_ok;

  assign req       = u_exact.u_engine.req_q;
  assign draining  = u_exact.u_engine.drain_q;
  assign hit_entry = stash[u_exact.u_engine.stash_hit_idx_q];
  assign hit_copy  = hit_entry.valid && hit_entry.key == req.key;

  always_comb begin
    req_ok = (req.op == TblInsert || req.op == TblDelete) && !u_exact.u_engine.drain_clear_q;
    if (req.key == key_q && !(draining && req.op == TblInsert && req.action == action_q &&
                              req.data == data_q)) begin
      req_ok = 1'b0;
    end
    if (req.op == TblDelete && u_exact.u_engine.stash_hit_q && !hit_copy && !hashing) begin
      req_ok = 1'b0;
    end
  end

  // a write phase at step s has written the path slots above s. the path
  // has distinct slots, each link in another way than the one before, every
  // moved entry valid, the tracked key read from and moved to its own slots
  // only and at most once, every tracked slot on it holding the entry the
  // search read or the entry written to it, and the end slot empty in the
  // valid mirror until it is written
  logic [MovesW-1:0] moves;
  logic [MovesW-1:0] step;
  logic [PathSlots-1:0][WayW-1:0] path_way;
  logic [PathSlots-1:0][IdxW-1:0] path_slot;
  lgs_exact_entry_t [MaxMoves-1:0] path_entry;
  logic [PathSlots-1:0] on_track;
  logic [3:0] key_moves;
  logic [3:0] expected;
  logic path_ok;

  assign moves      = u_exact.u_engine.moves;
  assign step       = u_exact.u_engine.step_q;
  assign path_way   = u_exact.u_engine.path_way;
  assign path_slot  = u_exact.u_engine.path_slot;
  assign path_entry = u_exact.u_engine.path_entry;

  always_comb begin
    path_ok = moves <= MovesW'(MaxMoves) && step <= moves && !u_exact.u_engine.drain_clear_q &&
        req_ok && (!draining || (hit_copy && hit_entry.action == req.action &&
                                 hit_entry.data == req.data));
    key_moves = 4'(req.key == key_q);
    expected = 4'd1;
    for (int i = 0; i < PathSlots; i++) begin
      on_track[i] = path_slot[i] == slot[path_way[i]];
    end
    for (int i = 0; i < PathSlots; i++) begin
      for (int j = i + 1; j < PathSlots; j++) begin
        if (j <= int'(moves) && path_way[i] == path_way[j] && path_slot[i] == path_slot[j]) begin
          path_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < MaxMoves; i++) begin
      if (i < int'(moves)) begin
        if (path_way[i] == path_way[i+1] || !path_entry[i].valid) path_ok = 1'b0;
        if (path_entry[i].key == key_q) begin
          key_moves += 4'd1;
          if (!on_track[i] || !on_track[i+1]) path_ok = 1'b0;
          if (i == int'(step)) expected = 4'd2;
        end
        if (i <= int'(step) && on_track[i] &&
            (word_dbe[path_way[i]] || word_entry[path_way[i]] != path_entry[i])) begin
          path_ok = 1'b0;
        end
      end
      if (i < int'(moves) && i >= int'(step) && on_track[i+1] &&
          (word_dbe[path_way[i+1]] || word_entry[path_way[i+1]] != path_entry[i])) begin
        path_ok = 1'b0;
      end
    end
    if (key_moves > 4'd1) path_ok = 1'b0;
    if (req.key == key_q && !on_track[0]) path_ok = 1'b0;
    if (req.op == TblDelete) begin
      if (moves != '0 || (on_track[0] && way_copy[path_way[0]])) path_ok = 1'b0;
    end else if (step == moves && u_exact.u_engine.mirror_q[path_way[moves]][path_slot[moves]]) begin
      path_ok = 1'b0;
    end
  end

  // a write phase holds one more copy of the tracked key in the cycle that
  // replaces its old one
  logic legal_writing;

  assign legal_writing = init_done && !u_exact.u_engine.u_write.sweep_i && copies == expected &&
      (way_copy & ~way_right) == '0 && (stash_copy & ~stash_right) == '0 && mirror_ok && quiet;

  // the first cycle is any legal state in a write phase, or any legal state
  // outside one. the next cycle must be legal again, except where a search
  // hands its path to the write phase, so every cycle is covered.
  logic first_q = 1'b1;
  logic [LookupLatency-1:0] check_q = '0;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    check_q <= {check_q[LookupLatency-2:0], first_q};
  end

  always_comb begin
    if (first_q) begin
      if (START_WRITE) begin
        assume (writing && path_ok && legal_writing);
      end else begin
        assume (!writing && legal && (!searching || req_ok));
      end
    end
  end

  // narrow keys and data. the table compares keys only for equality and
  // copies action data, and the hash model takes any slots for every key but
  // the tracked one, so a run with fewer distinct values than a field of
  // SmallW bits can name is mapped one to one onto a run with narrow fields.
  function automatic logic narrow(lgs_exact_entry_t entry);
    return entry.key[ExactKeyW-1:SmallW] == '0 && entry.data[ActionDataW-1:SmallW] == '0;
  endfunction

  always_comb begin
    assume (key_q[ExactKeyW-1:SmallW] == '0 && data_q[ActionDataW-1:SmallW] == '0);
    assume (tbl_req_i.key[ExactKeyW-1:SmallW] == '0);
    assume (tbl_req_i.data[ActionDataW-1:SmallW] == '0);
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_narrow
    always_comb begin
      assume (narrow(u_exact.g_way[w].u_ram.free_a[EntryW-1:0]));
      assume (narrow(u_exact.g_way[w].u_ram.free_b[EntryW-1:0]));
      if (first_q) begin
        assume (narrow(word[w][EntryW-1:0]));
        assume (narrow(u_exact.u_engine.entry_q[w]));
        assume (narrow(u_exact.u_engine.u_read.raw_q[w][EntryW-1:0]));
      end
    end
  end

  always_comb begin
    if (first_q) begin
      assume (narrow(u_exact.u_engine.new_entry));
      for (int s = 0; s < StashEntries; s++) begin
        assume (narrow(stash[s]));
      end
      for (int i = 0; i < MaxMoves; i++) begin
        assume (narrow(path_entry[i]));
      end
    end
  end

  // no scrub steps, and the tracked key is neither inserted again nor deleted
  always_comb begin
    assume (!scrub_valid_i);
    assume (!((tbl_req_i.op == TblInsert || tbl_req_i.op == TblDelete) && tbl_req_i.key == key_q));
  end

  // the second cycle closes the induction, and the lookup of the first
  // cycle is checked when its result comes
  always_comb begin
    if (check_q[0]) begin
      if (!writing) begin
        assert (legal);
        if (searching) assert (req_ok);
      end else if (START_WRITE) begin
        assert (path_ok && legal_writing);
      end
    end
    if (check_q[LookupLatency-1]) begin
      assert (res_valid && res_hit && res_action == action_q && res_data == data_q);
    end
  end

  // a move of the tracked key on a path of eight moves, a key that changes
  // its way, a drain of the tracked key from the stash, and outside a write
  // phase the search of that drain and the cycle that clears its stash entry
  logic [NumWays-1:0] way_copy_q;

  always_ff @(posedge clk_i) begin
    way_copy_q <= way_copy;
  end

  always_comb begin
    if (START_WRITE) begin
      cover (first_q && writing && moves == MovesW'(MaxMoves) && expected == 4'd2);
      cover (check_q[0] && way_copy_q != '0 && way_copy != '0 && way_copy != way_copy_q);
      cover (first_q && writing && draining && req.key == key_q && step == '0);
    end else begin
      cover (first_q && searching && draining && req.key == key_q);
      cover (first_q && way_copy != '0 && (stash_copy & stash_leaving) != '0);
    end
  end

  logic unused;
  assign unused = ^{res_dbe, seed_a, seed_b, tbl_rsp, ecc_evt, word_sbe};

endmodule
