`include "lgs_assert.svh"

module lgs_ram_sp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [WIDTH-1:0] wdata_i,
  output logic [WIDTH-1:0] rdata_o
);

  // behavioral model; synthesis maps it onto the platform macros
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `LGS_ASSERT_INIT(DepthPow2_A, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT(AddrKnown_A, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b0)

endmodule
