`include "lgs_assert.svh"

module lgs_port_in_desc
  import lgs_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            push_i,
    input  lgs_frame_desc_t desc_i,
    input  logic            pop_i,
    output logic            valid_o,
    output lgs_frame_desc_t desc_o
);

  localparam int unsigned Depth = BufWords;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;

  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] stored_q;
  logic              head_valid_q;
  logic              read;

  // the ram output register holds the head between reads
  assign read = (stored_q != '0) && (!head_valid_q || pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CountW'(push_i) - CountW'(read);
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  lgs_ram_1r1w #(
      .WIDTH($bits(lgs_frame_desc_t)),
      .DEPTH(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(desc_o),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(desc_i)
  );

  assign valid_o = head_valid_q;

  `LGS_ASSERT_NEVER(Overflow_A, push_i && (stored_q == CountW'(Depth)), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(Underflow_A, pop_i && !head_valid_q, clk_i, !rst_ni)
  `LGS_ASSERT(StoredRange_A, stored_q <= CountW'(Depth), clk_i, !rst_ni)

endmodule
