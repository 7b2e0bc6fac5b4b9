module lgs_deparse_credit_sva #(
    parameter  int unsigned HDR_ROWS = 64,
    localparam int unsigned CountW   = $clog2(HDR_ROWS) + 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              entry_valid_i,
    input logic              credit_return_i,
    input logic [CountW-1:0] frames_i
);

  // entries taken by the lane and not yet returned as credits
  logic [CountW:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (CountW + 1)'(entry_valid_i) - (CountW + 1)'(credit_return_i);
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  LaneReturnOwed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !credit_return_i || owed_q != '0)
  else $error("%m: LaneReturnOwed_A");

  LaneOwedBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      owed_q <= (CountW + 1)'(HDR_ROWS))
  else $error("%m: LaneOwedBound_A");

  // every frame the lane holds returns its credit once it has been sent or
  // discarded, and a credit is pending for one cycle after that
  LaneOwedFrames_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      owed_q == (CountW + 1)'(frames_i) + (CountW + 1)'(credit_return_i))
  else $error("%m: LaneOwedFrames_A");

endmodule
