`include "lgs_assert.svh"

module lgs_fifo #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              push_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic              full_o,
  input  logic              pop_i,
  output logic [WIDTH-1:0]  rdata_o,
  output logic              empty_o,
  output logic [CountW-1:0] count_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= wdata_i;
    end
  end

  assign rdata_o = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountW'(DEPTH));
  assign count_o = count_q;

  `LGS_ASSERT_NEVER(PushFull_A, push_i && full_o, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PopEmpty_A, pop_i && empty_o, clk_i, !rst_ni)
  `LGS_ASSERT(CountRange_A, count_q <= CountW'(DEPTH), clk_i, !rst_ni)

endmodule
