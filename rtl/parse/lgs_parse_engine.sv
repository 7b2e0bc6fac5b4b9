`include "lgs_assert.svh"

module lgs_parse_engine
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  logic               [     EngineW-1:0]                                 engine_i,
    input  logic                                                                  alloc_valid_i,
    input  logic               [      LocalW-1:0]                                 alloc_ctx_i,
    input  lgs_parse_admit_t                                                      alloc_i,
    input  lgs_parse_init_t    [             1:0]                                 init_i,
    input  lgs_parse_win_ann_t [    NumPorts-1:0]                                 win_ann_i,
    input  lgs_parse_win_wr_t  [    NumPorts-1:0]                                 win_wr_i,
    input  logic               [             1:0][ParseTcamEntries-1:0]           entry_valid_i,
    input  logic               [             1:0][ParseTcamEntries-1:0][KeyW-1:0] entry_value_i,
    input  logic               [             1:0][ParseTcamEntries-1:0][KeyW-1:0] entry_mask_i,
    input  lgs_parse_action_t  [             1:0][ParseTcamEntries-1:0]           entry_action_i,
    output logic               [ ParseStateW-1:0]                                 policy_state_o,
    output logic                                                                  policy_bank_o,
    input  lgs_policy_e                                                           policy_i,
    output logic               [CtxPerEngine-1:0]                                 active_o,
    output logic               [CtxPerEngine-1:0]                                 done_o,
    output logic               [CtxPerEngine-1:0]                                 late_o,
    output logic               [CtxPerEngine-1:0][           PortW-1:0]           port_o,
    output logic               [CtxPerEngine-1:0]                                 free_o,
    input  logic               [    NumPorts-1:0][            SeqW-1:0]           head_seq_i,
    input  logic               [    NumPorts-1:0]                                 over_share_i,
    output logic               [    NumPorts-1:0][     EngineSlotW-1:0]           first_o,
    output lgs_parse_offer_t                                                      offer_o,
    output lgs_parse_result_t                                                     result_o,
    input  logic                                                                  taken_i
);

  lgs_parse_ctx_view_t [CtxPerEngine-1:0]                       view;
  lgs_parse_loop_t     [CtxPerEngine-1:0]                       loop;
  logic                [CtxPerEngine-1:0][WindowBytes-1:0][7:0] window;
  logic                                                         pick_valid;
  logic                [      LocalW-1:0]                       pick;
  lgs_parse_key_t                                               key;
  lgs_parse_read_t                                              read;
  lgs_parse_step_t                                              step;
  logic                                                         kill;
  logic                [      LocalW-1:0]                       kill_ctx;
  logic                [ WindowBytes-1:0][            7:0]      step_window;
  logic                [ RunMaxBytes-1:0][            7:0]      run_data;
  lgs_parse_apply_t                                             checked;
  lgs_parse_apply_t                                             apply;
  lgs_parse_update_t                                            update;
  lgs_parse_write_t                                             write;

  // window word addressed to this engine, at most one per cycle because the fetch unit never
  // has two requests for one engine outstanding
  logic                [    NumPorts-1:0]                       win_writers;
  logic                [    NumPorts-1:0]                       ann_writers;
  lgs_parse_win_wr_t                                            win;
  lgs_parse_win_ann_t                                           ann;

  always_comb begin
    win = '0;
    ann = '0;
    for (int p = 0; p < NumPorts; p++) begin
      win_writers[p] = win_wr_i[p].valid && (win_wr_i[p].ctx[TagW-1:LocalW] == engine_i);
      ann_writers[p] = win_ann_i[p].valid && (win_ann_i[p].ctx[TagW-1:LocalW] == engine_i);
      if (win_writers[p]) begin
        win = win_wr_i[p];
      end
      if (ann_writers[p]) begin
        ann = win_ann_i[p];
      end
    end
  end

  // a frame can be offered in the cycle its last step is written, because its result is
  // read one cycle later
  logic [CtxPerEngine-1:0] done;

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      done_o[l] = done[l] || (update.valid && update.last && (update.ctx == LocalW'(l)));
    end
  end

  // key and compare
  lgs_parse_key u_key (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pick_valid_i (pick_valid),
      .pick_i       (pick),
      .loop_i       (loop),
      .view_i       (view),
      .window_i     (window),
      .entry_valid_i(entry_valid_i),
      .entry_value_i(entry_value_i),
      .entry_mask_i (entry_mask_i),
      .key_o        (key)
  );

  // first hit
  lgs_parse_hit u_hit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .key_i   (key),
      .action_i(entry_action_i),
      .read_o  (read)
  );

  // use of the entry and the loop-carried state
  lgs_parse_step u_step (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ctx_i  (alloc_ctx_i),
      .alloc_bank_i (alloc_i.epoch),
      .init_i       (init_i),
      .view_i       (view),
      .key_i        (key),
      .read_i       (read),
      .kill_i       (kill),
      .kill_ctx_i   (kill_ctx),
      .head_seq_i   (head_seq_i),
      .over_share_i (over_share_i),
      .pick_valid_o (pick_valid),
      .pick_o       (pick),
      .loop_o       (loop),
      .late_o       (late_o),
      .first_o      (first_o),
      .step_o       (step)
  );

  assign policy_state_o = step.state;
  assign policy_bank_o  = step.bank;

  // window of the stepping context, taken in the use cycle
  lgs_parse_window u_window (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (read.valid),
      .ctx_i   (read.ctx),
      .window_i(window),
      .window_o(step_window)
  );

  // checks, window reads and sums
  lgs_parse_extract u_extract (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (step),
      .window_i  (step_window),
      .kill_o    (kill),
      .kill_ctx_o(kill_ctx),
      .policy_i  (policy_i),
      .apply_o   (checked)
  );

  // run extract
  lgs_parse_run u_run (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (step.valid),
      .pos_i   (step.run_pos[7:0]),
      .window_i(step_window),
      .data_o  (run_data)
  );

  always_comb begin
    apply          = checked;
    apply.run_data = run_data;
  end

  // placement into the phv
  lgs_parse_place u_place (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .apply_i (apply),
      .update_o(update),
      .write_o (write)
  );

  // contexts
  logic              [CtxPerEngine-1:0]           free;
  logic              [CtxPerEngine-1:0][SeqW-1:0] seq;
  lgs_parse_result_t [CtxPerEngine-1:0]           result;

  for (genvar l = 0; l < CtxPerEngine; l++) begin : g_ctx
    lgs_parse_ctx u_ctx (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .alloc_i     (alloc_valid_i && (alloc_ctx_i == LocalW'(l))),
        .admit_i     (alloc_i),
        .win_ann_i   (ann.valid && (ann.ctx[LocalW-1:0] == LocalW'(l))),
        .win_we_i    (win.valid && (win.ctx[LocalW-1:0] == LocalW'(l))),
        .win_word_i  (win.word),
        .win_data_i  (win.data),
        .apply_i     (update.valid && update.apply && (update.ctx == LocalW'(l))),
        .last_i      (update.valid && update.last && (update.ctx == LocalW'(l))),
        .apply_data_i(update),
        .write_i     (write),
        .free_i      (free[l]),
        .active_o    (active_o[l]),
        .done_o      (done[l]),
        .view_o      (view[l]),
        .window_o    (window[l]),
        .port_o      (port_o[l]),
        .seq_o       (seq[l]),
        .result_o    (result[l])
    );
  end

  // finished frames, one offer at a time
  lgs_parse_finish u_finish (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_i  (done_o),
      .port_i  (port_o),
      .seq_i   (seq),
      .result_i(result),
      .taken_i (taken_i),
      .offer_o (offer_o),
      .result_o(result_o),
      .free_o  (free)
  );

  assign free_o = free;

  `LGS_ASSERT_KNOWN(EngineKnown_A, engine_i, clk_i, !rst_ni)
  `LGS_ASSERT(OneWindowWord_A, $onehot0(win_writers), clk_i, !rst_ni)
  `LGS_ASSERT(OneAnnounce_A, $onehot0(ann_writers), clk_i, !rst_ni)

endmodule
