`include "lgs_assert.svh"

module lgs_ram_dp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,

  // read port
  input  logic             a_re_i,
  input  logic [AddrW-1:0] a_addr_i,
  output logic [WIDTH-1:0] a_rdata_o,

  // read-write port
  input  logic             b_req_i,
  input  logic             b_we_i,
  input  logic [AddrW-1:0] b_addr_i,
  input  logic [WIDTH-1:0] b_wdata_i,
  output logic [WIDTH-1:0] b_rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH]  /* verilator public_flat_rw */;
  logic [WIDTH-1:0] a_rdata_q;
  logic [WIDTH-1:0] b_rdata_q;

`ifdef LGS_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = WIDTH * DEPTH > MaxFlopBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flop
    // read-first on both ports
    always_ff @(posedge clk_i) begin
      if (a_re_i) begin
        a_rdata_q <= mem_q[a_addr_i];
      end
      if (b_req_i && !b_we_i) begin
        b_rdata_q <= mem_q[b_addr_i];
      end
      if (b_req_i && b_we_i) begin
        mem_q[b_addr_i] <= b_wdata_i;
      end
    end

    assign a_rdata_o = a_rdata_q;
    assign b_rdata_o = b_rdata_q;
  end else begin : g_macro
    logic write;

    assign write = b_req_i && b_we_i;

    // two register file copies, both written from port b
    lgs_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_copy_a (
        .clk_i  (clk_i),
        .re_i   (a_re_i),
        .raddr_i(a_addr_i),
        .rdata_o(a_rdata_o),
        .we_i   (write),
        .waddr_i(b_addr_i),
        .wdata_i(b_wdata_i)
    );

    lgs_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_copy_b (
        .clk_i  (clk_i),
        .re_i   (b_req_i && !b_we_i),
        .raddr_i(b_addr_i),
        .rdata_o(b_rdata_o),
        .we_i   (write),
        .waddr_i(b_addr_i),
        .wdata_i(b_wdata_i)
    );
  end

  `LGS_ASSERT_INIT(DepthPow2_A, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT_NORESET(AaddrKnown_A, a_re_i |-> !$isunknown(a_addr_i), clk_i)
  `LGS_ASSERT_NORESET(BaddrKnown_A, b_req_i |-> !$isunknown({b_we_i, b_addr_i}), clk_i)

endmodule
