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

  logic [WIDTH-1:0] mem_q[DEPTH]  /* verilator public_flat_rw */;
  logic [WIDTH-1:0] rdata_q;

`ifdef LGS_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = WIDTH * DEPTH > MaxFlopBits;

  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroDepth[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroWidth[NumMacros] = '{64, 64, 46};
  localparam int unsigned MacroArea[NumMacros] = '{275, 229, 82};

  // cheapest tiling by macro area
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_area = 0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      int unsigned rows = (DEPTH + MacroDepth[m] - 1) / MacroDepth[m];
      int unsigned cols = (WIDTH + MacroWidth[m] - 1) / MacroWidth[m];
      int unsigned area = rows * cols * MacroArea[m];
      if (m == 0 || area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flop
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
  end

`ifdef LGS_MACROS
  // the register file macros are taken to hold rdata_out between reads and to
  // return the old word when one address is read and written in one cycle, as
  // the behavioural model does. their timing views carry no such promise.
  if (UseMacro) begin : g_macro
    localparam int unsigned Macro = pick_macro();
    localparam int unsigned TileDepth = MacroDepth[Macro];
    localparam int unsigned TileWidth = MacroWidth[Macro];
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileWidth;

    logic [TileAddrW-1:0]           tile_raddr;
    logic [TileAddrW-1:0]           tile_waddr;
    logic [     RowW-1:0]           read_row;
    logic [     RowW-1:0]           write_row;
    logic [     RowW-1:0]           read_row_q;
    logic [     PadW-1:0]           wdata_pad;
    logic [     Rows-1:0][PadW-1:0] row_rdata;

    assign tile_raddr = TileAddrW'(raddr_i);
    assign tile_waddr = TileAddrW'(waddr_i);
    assign wdata_pad  = PadW'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign read_row  = raddr_i[AddrW-1:TileAddrW];
      assign write_row = waddr_i[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // tile array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re_i && read_row == RowW'(r);
      assign row_we = we_i && write_row == RowW'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        if (Macro == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (Macro == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
      end
    end

    // read row select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end
`endif

  `LGS_ASSERT_INIT(DepthPow2_A, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT_NORESET(RaddrKnown_A, re_i |-> !$isunknown(raddr_i), clk_i)
  `LGS_ASSERT_NORESET(WaddrKnown_A, we_i |-> !$isunknown(waddr_i), clk_i)

endmodule
