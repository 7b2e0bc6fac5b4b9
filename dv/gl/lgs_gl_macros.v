// Simulation models of the platform's RAM macros, with the behaviour that the
// RAM wrappers assume: a single-port macro holds rd_out through write and idle
// cycles, and a register file returns the old word when one address is read
// and written in the same cycle. Contents start unknown.

module lgs_gl_sp #(
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:(1<<ADDR_W)-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module lgs_gl_regfile #(
    parameter WIDTH = 64,
    parameter ADDR_W = 7
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:(1<<ADDR_W)-1];

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

endmodule

`define LGS_GL_SP(name, width, addr_w) \
module name ( \
    input                 clk, \
    input                 ce_in, \
    input                 we_in, \
    input  [addr_w-1:0]   addr_in, \
    input  [ width-1:0]   wd_in, \
    output [ width-1:0]   rd_out \
); \
  lgs_gl_sp #(.WIDTH(width), .ADDR_W(addr_w)) u_ram ( \
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), \
      .rd_out(rd_out)); \
endmodule

`define LGS_GL_REGFILE(name, width, addr_w) \
module name ( \
    input                 rclk, \
    input                 ren_in, \
    input  [addr_w-1:0]   raddr_in, \
    output [ width-1:0]   rdata_out, \
    input                 wclk, \
    input                 wen_in, \
    input  [addr_w-1:0]   waddr_in, \
    input  [ width-1:0]   wdata_in, \
    input  [ width-1:0]   wmask_in \
); \
  lgs_gl_regfile #(.WIDTH(width), .ADDR_W(addr_w)) u_ram ( \
      .rclk(rclk), .ren_in(ren_in), .raddr_in(raddr_in), .rdata_out(rdata_out), \
      .wclk(wclk), .wen_in(wen_in), .waddr_in(waddr_in), .wdata_in(wdata_in), \
      .wmask_in(wmask_in)); \
endmodule

`LGS_GL_SP(fakeram7_256x256, 256, 8)
`LGS_GL_SP(fakeram7_64x256, 256, 6)
`LGS_GL_SP(fakeram_256x128, 128, 8)
`LGS_GL_SP(fakeram_256x64, 64, 8)
`LGS_GL_SP(fakeram7_256x32, 32, 8)
`LGS_GL_SP(fakeram7_256x34, 34, 8)
`LGS_GL_SP(fakeram7_128x64, 64, 7)
`LGS_GL_SP(fakeram7_2048x39, 39, 11)
`LGS_GL_SP(fakeram_512x8, 8, 9)
`LGS_GL_REGFILE(fakeregfile_128x64, 64, 7)
`LGS_GL_REGFILE(fakeregfile_64x64, 64, 6)
`LGS_GL_REGFILE(fakeregfile_32x46, 46, 5)
