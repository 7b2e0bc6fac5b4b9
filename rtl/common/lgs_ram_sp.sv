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
  logic [WIDTH-1:0] mem_q[DEPTH]  /* verilator public_flat_rw */;
  logic [WIDTH-1:0] rdata_q;

`ifdef LGS_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = WIDTH * DEPTH > MaxFlopBits;

  localparam int unsigned NumMacros = 9;
  localparam int unsigned MacroDepth[NumMacros] = '{256, 64, 256, 256, 256, 256, 128, 2048, 512};
  localparam int unsigned MacroWidth[NumMacros] = '{256, 256, 128, 64, 32, 34, 64, 39, 8};
  localparam int unsigned MacroArea[NumMacros] = '{2752, 1517, 1376, 688, 344, 365, 344, 3354, 172};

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
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef LGS_MACROS
  // the macros are taken to hold rd_out through write cycles and idle cycles,
  // as the behavioural model does. their timing views carry no such promise.
  if (UseMacro) begin : g_macro
    localparam int unsigned Macro = pick_macro();
    localparam int unsigned TileDepth = MacroDepth[Macro];
    localparam int unsigned TileWidth = MacroWidth[Macro];
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileWidth;

    logic [TileAddrW-1:0]           tile_addr;
    logic [     RowW-1:0]           row;
    logic [     RowW-1:0]           read_row_q;
    logic [     PadW-1:0]           wdata_pad;
    logic [     Rows-1:0][PadW-1:0] row_rdata;

    assign tile_addr = TileAddrW'(addr_i);
    assign wdata_pad = PadW'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign row = addr_i[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    // tile array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && row == RowW'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        if (Macro == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Macro == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Macro == 2) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Macro == 3) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Macro == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Macro == 5) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Macro == 6) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Macro == 7) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end

    // read row select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end
`endif

  `LGS_ASSERT_INIT(DepthPow2_A, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT_NORESET(AddrKnown_A, req_i |-> !$isunknown({we_i, addr_i}), clk_i)

endmodule
