// way ram of the hitless proof. the word at the tracked address is kept, and
// a read of any other address returns a free word, so the proof covers every
// content of the rest of the ram.
module lgs_ram_dp #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input  logic             a_re_i,
    input  logic [AddrW-1:0] a_addr_i,
    output logic [WIDTH-1:0] a_rdata_o,

    input  logic             b_req_i,
    input  logic             b_we_i,
    input  logic [AddrW-1:0] b_addr_i,
    input  logic [WIDTH-1:0] b_wdata_i,
    output logic [WIDTH-1:0] b_rdata_o
);

  // the proof pins the address, and the free words are left undriven, which
  // the proof script turns into new free values in every cycle
  logic [AddrW-1:0] track_addr;
  logic [WIDTH-1:0] free_a;
  logic [WIDTH-1:0] free_b;

  logic [WIDTH-1:0] track_q;
  logic [WIDTH-1:0] a_rdata_q;
  logic [WIDTH-1:0] b_rdata_q;
  logic             b_free_q;

  // read-first on both ports
  always_ff @(posedge clk_i) begin
    if (a_re_i) begin
      a_rdata_q <= (a_addr_i == track_addr) ? track_q : free_a;
    end
    if (b_req_i && !b_we_i) begin
      b_rdata_q <= (b_addr_i == track_addr) ? track_q : free_b;
      b_free_q  <= b_addr_i != track_addr;
    end
    if (b_req_i && b_we_i && b_addr_i == track_addr) begin
      track_q <= b_wdata_i;
    end
  end

  assign a_rdata_o = a_rdata_q;
  assign b_rdata_o = b_rdata_q;

endmodule
