module lgs_rr_arb_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned WaitW = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i,
    input logic [N-1:0] gnt_i
);

  logic [N-1:0][WaitW-1:0] wait_q;

  // turns given to others while a request is held
  for (genvar r = 0; r < N; r++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[r] <= '0;
      end else if (!req_i[r] || (advance_i && gnt_i[r])) begin
        wait_q[r] <= '0;
      end else if (advance_i && wait_q[r] < WaitW'(N)) begin
        wait_q[r] <= wait_q[r] + 1'b1;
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

  for (genvar r = 0; r < N; r++) begin : g_check
    ArbWaitBound_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) wait_q[r] < WaitW'(N))
    else $error("%m: ArbWaitBound_A");
  end

endmodule
