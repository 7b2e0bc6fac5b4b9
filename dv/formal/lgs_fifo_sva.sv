module lgs_fifo_sva #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_i,
    input logic [ WIDTH-1:0] wdata_i,
    input logic              full_i,
    input logic              pop_i,
    input logic [ WIDTH-1:0] rdata_i,
    input logic              empty_i,
    input logic [CountW-1:0] count_i,
    input logic              track_i
);

  logic [CountW-1:0] count_q;
  logic              tracking_q;
  logic [ WIDTH-1:0] token_q;
  logic [CountW-1:0] ahead_q;
  logic              take;

  // the token leaves with the pop that finds it at the head
  assign take = tracking_q && pop_i && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      tracking_q <= 1'b0;
      token_q    <= '0;
      ahead_q    <= '0;
    end else begin
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
      if (!tracking_q && push_i && track_i) begin
        tracking_q <= 1'b1;
        token_q    <= wdata_i;
        ahead_q    <= count_q - CountW'(pop_i);
      end else if (take) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && pop_i) begin
        ahead_q <= ahead_q - 1'b1;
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

  FifoCount_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) count_i == count_q)
  else $error("%m: FifoCount_A");

  FifoEmpty_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) empty_i == (count_q == '0))
  else $error("%m: FifoEmpty_A");

  FifoFull_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      full_i == (count_q == CountW'(DEPTH)))
  else $error("%m: FifoFull_A");

  FifoTokenInside_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !tracking_q || ahead_q < count_q)
  else $error("%m: FifoTokenInside_A");

  FifoTokenOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(tracking_q && ahead_q == '0) || rdata_i == token_q)
  else $error("%m: FifoTokenOrder_A");

endmodule
