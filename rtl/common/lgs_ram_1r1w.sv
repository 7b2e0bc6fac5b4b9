`include "lgs_assert.svh"

module lgs_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [WIDTH-1:0] rdata_o,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [WIDTH-1:0] wdata_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // read-first: a read and a write to one address return the old word
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = rdata_q;

  `LGS_ASSERT_INIT(DepthPow2_A, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT(RaddrKnown_A, re_i |-> !$isunknown(raddr_i), clk_i, 1'b0)
  `LGS_ASSERT(WaddrKnown_A, we_i |-> !$isunknown(waddr_i), clk_i, 1'b0)

endmodule
