module lgs_parse_arbiter_sva
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter  int unsigned WAIT_BOUND = 4,
    localparam int unsigned WaitW      = $clog2(WAIT_BOUND + 2)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [NumCtx-1:0]            done_i,
    input logic [NumCtx-1:0][PortW-1:0] port_i,
    input logic [NumCtx-1:0][ SeqW-1:0] seq_i,
    input logic [NumCtx-1:0]            free_i,
    input logic                         release_valid_i,
    input logic [ PortW-1:0]            release_port_i,
    input logic                         ctrl_req_valid_i
);

  // next sequence number of each port to leave, numbered from zero after
  // reset as the dispatcher numbers admissions
  logic [NumPorts-1:0][ SeqW-1:0] left_seq_q;
  logic [NumPorts-1:0][WaitW-1:0] wait_q;
  logic [NumPorts-1:0]            oldest_done;
  logic [NumPorts-1:0]            released;
  logic                           free_ok;
  logic                           order_ok;

  always_comb begin
    oldest_done = '0;
    released    = '0;
    free_ok     = 1'b1;
    order_ok    = 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      if (done_i[c] && seq_i[c] == left_seq_q[port_i[c]]) begin
        oldest_done[port_i[c]] = 1'b1;
      end
      if (free_i[c]) begin
        released[port_i[c]] = 1'b1;
        free_ok = free_ok && done_i[c] && release_valid_i && release_port_i == port_i[c];
        order_ok = order_ok && seq_i[c] == left_seq_q[port_i[c]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_seq_q <= '0;
      wait_q     <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (released[p]) begin
          left_seq_q[p] <= left_seq_q[p] + 1'b1;
        end

        // cycles taken by control slots are not counted
        if (!oldest_done[p] || released[p]) begin
          wait_q[p] <= '0;
        end else if (!ctrl_req_valid_i && wait_q[p] <= WaitW'(WAIT_BOUND)) begin
          wait_q[p] <= wait_q[p] + 1'b1;
        end
      end
    end
  end

  logic wait_ok;

  always_comb begin
    wait_ok = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      wait_ok = wait_ok && wait_q[p] <= WaitW'(WAIT_BOUND);
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  ReleaseOne_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      (free_i & (free_i - 1'b1)) == '0 && release_valid_i == |free_i)
  else $error("%m: ReleaseOne_A");

  ReleaseDone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) free_ok)
  else $error("%m: ReleaseDone_A");

  ReleaseOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) order_ok)
  else $error("%m: ReleaseOrder_A");

  ReleaseWait_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) wait_ok)
  else $error("%m: ReleaseWait_A");

endmodule
