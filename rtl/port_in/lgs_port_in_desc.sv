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

  // order of the entries: head register, ram output register, ram, write register
  logic                         head_valid_q;
  lgs_frame_desc_t              head_q;
  logic                         next_valid_q;
  lgs_frame_desc_t              next;
  logic                         wr_valid_q;
  lgs_frame_desc_t              wr_desc_q;
  logic            [  PtrW-1:0] wr_ptr_q;
  logic            [  PtrW-1:0] rd_ptr_q;
  logic            [CountW-1:0] stored_q;

  logic                         head_free;
  logic                         take_next;
  logic                         take_write;
  logic                         take_push;
  logic                         read;
  logic                         write;

  // A frame that finds the queue empty goes straight to the head register, so
  // its descriptor is seen in the cycle after its check. A descriptor still in
  // the write register when the head frees is taken from there and not written.
  assign head_free  = !head_valid_q || pop_i;
  assign take_next  = head_free && next_valid_q;
  assign take_write = head_free && !next_valid_q && (stored_q == '0) && wr_valid_q;
  assign take_push  = head_free && !next_valid_q && (stored_q == '0) && !wr_valid_q && push_i;
  assign write      = wr_valid_q && !take_write;
  assign read       = (stored_q != '0) && (!next_valid_q || take_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      wr_valid_q   <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
    end else begin
      if (head_free) begin
        head_valid_q <= take_next || take_write || take_push;
      end
      if (read) begin
        next_valid_q <= 1'b1;
      end else if (take_next) begin
        next_valid_q <= 1'b0;
      end
      wr_valid_q <= push_i && !take_push;
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CountW'(write) - CountW'(read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_next) begin
      head_q <= next;
    end else if (take_write) begin
      head_q <= wr_desc_q;
    end else if (take_push) begin
      head_q <= desc_i;
    end
    if (push_i) begin
      wr_desc_q <= desc_i;
    end
  end

  // the ram output register holds the next entry between reads
  lgs_ram_1r1w #(
      .WIDTH($bits(lgs_frame_desc_t)),
      .DEPTH(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(next),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_desc_q)
  );

  assign valid_o = head_valid_q;
  assign desc_o  = head_q;

  `LGS_ASSERT_NEVER(Overflow_A, write && (stored_q == CountW'(Depth)), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(Underflow_A, pop_i && !head_valid_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(WriteOverrun_A, push_i && wr_valid_q, clk_i, !rst_ni)
  `LGS_ASSERT(StoredRange_A, stored_q <= CountW'(Depth), clk_i, !rst_ni)

endmodule
