module lgs_exact_hitless_sva
  import lgs_pkg::*;
  import lgs_stage_pkg::EccExactPorts;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   lkp_valid_i,
    input logic [  ExactKeyW-1:0] lkp_key_i,
    input logic                   res_valid_i,
    input logic                   res_hit_i,
    input logic [ ActionIdxW-1:0] res_action_i,
    input logic [ActionDataW-1:0] res_data_i,

    input logic         tbl_req_valid_i,
    input logic         tbl_req_ready_i,
    input lgs_tbl_req_t tbl_req_i,
    input lgs_tbl_rsp_t tbl_rsp_i,

    input lgs_ecc_evt_t [EccExactPorts-1:0] ecc_evt_i,

    // track the key of this response's insert when no key is tracked
    input logic pick_i
);

  localparam int unsigned LookupLatency = 4;

  typedef struct packed {
    logic                   valid;
    logic [ActionIdxW-1:0]  action;
    logic [ActionDataW-1:0] data;
  } expect_t;

  // the tracked key is installed from its insert's response to its delete's
  // response, and a lookup in either response cycle sees the new set
  lgs_tbl_req_t                     cur_q;
  logic                             tracked_q;
  logic                             tracked_d;
  logic         [    ExactKeyW-1:0] key_q;
  logic         [    ExactKeyW-1:0] key_d;
  logic         [   ActionIdxW-1:0] action_q;
  logic         [   ActionIdxW-1:0] action_d;
  logic         [  ActionDataW-1:0] data_q;
  logic         [  ActionDataW-1:0] data_d;
  expect_t      [LookupLatency-1:0] expect_q;
  logic                             dbe_seen;
  logic                             rsp_ok;

  assign rsp_ok = tbl_rsp_i.valid && tbl_rsp_i.status == StOk;

  always_comb begin
    dbe_seen = 1'b0;
    for (int p = 0; p < EccExactPorts; p++) begin
      dbe_seen |= ecc_evt_i[p].valid && ecc_evt_i[p].dbe;
    end
  end

  always_comb begin
    tracked_d = tracked_q;
    key_d     = key_q;
    action_d  = action_q;
    data_d    = data_q;
    if (rsp_ok && cur_q.op == TblInsert && !tracked_q && pick_i) begin
      tracked_d = 1'b1;
      key_d     = cur_q.key;
      action_d  = cur_q.action;
      data_d    = cur_q.data;
    end
    if (rsp_ok && cur_q.op == TblDelete && tracked_q && cur_q.key == key_q) begin
      tracked_d = 1'b0;
    end

    // an uncorrectable entry may hide the key, so tracking stops
    if (dbe_seen) begin
      tracked_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q     <= '0;
      tracked_q <= 1'b0;
      key_q     <= '0;
      action_q  <= '0;
      data_q    <= '0;
      expect_q  <= '0;
    end else begin
      if (tbl_req_valid_i && tbl_req_ready_i) begin
        cur_q <= tbl_req_i;
      end
      tracked_q          <= tracked_d;
      key_q              <= key_d;
      action_q           <= action_d;
      data_q             <= data_d;
      expect_q[0].valid  <= lkp_valid_i && tracked_d && lkp_key_i == key_d;
      expect_q[0].action <= action_d;
      expect_q[0].data   <= data_d;
      for (int s = 1; s < LookupLatency; s++) begin
        expect_q[s] <= expect_q[s-1];
      end
      if (dbe_seen) begin
        expect_q <= '0;
      end
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  ExactInstalledHit_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !expect_q[LookupLatency-1].valid || dbe_seen ||
      (res_valid_i && res_hit_i && res_action_i == expect_q[LookupLatency-1].action &&
       res_data_i == expect_q[LookupLatency-1].data))
  else $error("%m: ExactInstalledHit_A");

endmodule
