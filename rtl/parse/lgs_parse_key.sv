`include "lgs_assert.svh"

module lgs_parse_key
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   pick_valid_i,
    input  logic                [      LocalW-1:0]                                 pick_i,
    input  lgs_parse_loop_t     [CtxPerEngine-1:0]                                 loop_i,
    // the key reads the limit of the picked context, the step its readiness and length
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_parse_ctx_view_t [CtxPerEngine-1:0]                                 view_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [CtxPerEngine-1:0][     WindowBytes-1:0][     7:0] window_i,
    input  logic                [             1:0][ParseTcamEntries-1:0]           entry_valid_i,
    input  logic                [             1:0][ParseTcamEntries-1:0][KeyW-1:0] entry_value_i,
    input  logic                [             1:0][ParseTcamEntries-1:0][KeyW-1:0] entry_mask_i,
    output lgs_parse_key_t                                                         key_o
);

  // lookahead pieces of the picked window, zero from the limit on
  logic [WindowBytes-1:0][7:0] window;
  logic [ParseStateW-1:0]      state;
  logic [       PosW-1:0]      pos0;
  logic [       PosW-1:0]      pos1;
  logic [       PosW-1:0]      limit;
  logic [            1:0][7:0] piece0;
  logic [            1:0][7:0] piece1;

  assign window = window_i[pick_i];
  assign state  = loop_i[pick_i].state;
  assign pos0   = loop_i[pick_i].pos0;
  assign pos1   = loop_i[pick_i].pos1;
  assign limit  = PosW'(view_i[pick_i].limit);

  // entries of the bank of the picked frame. the bank is a loop register of the context, so the
  // select settles beside the window read and stays off the lookahead path
  logic                                  bank;
  logic [ParseTcamEntries-1:0]           entry_valid;
  logic [ParseTcamEntries-1:0][KeyW-1:0] entry_value;
  logic [ParseTcamEntries-1:0][KeyW-1:0] entry_mask;

  assign bank        = loop_i[pick_i].bank;
  assign entry_valid = entry_valid_i[bank];
  assign entry_value = entry_value_i[bank];
  assign entry_mask  = entry_mask_i[bank];

  lgs_parse_shift #(
      .OUT_BYTES(2)
  ) u_piece0 (
      .window_i(window),
      .pos_i   (pos0[7:0]),
      .data_o  (piece0)
  );

  lgs_parse_shift #(
      .OUT_BYTES(2)
  ) u_piece1 (
      .window_i(window),
      .pos_i   (pos1[7:0]),
      .data_o  (piece1)
  );

  lgs_parse_key_t            key_d;
  lgs_parse_key_t            key_q;
  logic           [KeyW-1:0] key;

  always_comb begin
    key_d = '0;
    key_d.valid = pick_valid_i;
    key_d.ctx = pick_i;
    key_d.bank = bank;
    key_d.lookahead = {
      (pos0 >= limit) ? 8'h00 : piece0[0],
      ((pos0 + PosW'(1)) >= limit) ? 8'h00 : piece0[1],
      (pos1 >= limit) ? 8'h00 : piece1[0],
      ((pos1 + PosW'(1)) >= limit) ? 8'h00 : piece1[1]
    };
    key_d.trunc0 = (pos0 + PosW'(2)) > limit;
    key_d.trunc1 = (pos1 + PosW'(2)) > limit;
    key = {state, key_d.lookahead};

    // compare only, the priority among hits is the next cycle's read
    for (int i = 0; i < ParseTcamEntries; i++) begin
      key_d.hits[i] = entry_valid[i] && (((entry_value[i] ^ key) & entry_mask[i]) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else begin
      key_q <= key_d;
    end
  end

  assign key_o = key_q;

  `LGS_ASSERT_KNOWN(KeyValidKnown_A, key_q.valid, clk_i, !rst_ni)
  `LGS_ASSERT(PickReady_A, pick_valid_i |-> view_i[pick_i].ready, clk_i, !rst_ni)

endmodule
