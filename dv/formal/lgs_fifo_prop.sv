module lgs_fifo_prop #(
    parameter  int unsigned WIDTH  = 2,
    parameter  int unsigned DEPTH  = 3,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             pop_i,
    input logic             track_i
);

  logic              full;
  logic [ WIDTH-1:0] rdata;
  logic              empty;
  logic [CountW-1:0] count;

  lgs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .full_o (full),
      .pop_i  (pop_i),
      .rdata_o(rdata),
      .empty_o(empty),
      .count_o(count)
  );

  lgs_fifo_sva #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sva (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .full_i (full),
      .pop_i  (pop_i),
      .rdata_i(rdata),
      .empty_i(empty),
      .count_i(count),
      .track_i(track_i)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // no push when full and no pop when empty (PushFull_A and PopEmpty_A of
  // lgs_fifo, checked at every instance)
  always_comb begin
    if (rst_ni) begin
      assume (!(push_i && full));
      assume (!(pop_i && empty));
    end
  end

endmodule
