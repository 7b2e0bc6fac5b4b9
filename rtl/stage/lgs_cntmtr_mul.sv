`include "lgs_assert.svh"

module lgs_cntmtr_mul
  import lgs_pkg::*;
  import lgs_cntmtr_pkg::*;
(
    input  logic                clk_i,
    input  logic [   TimeW-1:0] time_i,
    input  logic [   TimeW-1:0] last_i,
    input  logic [MtrRateW-1:0] rate_i,
    output logic [MtrBucketW:0] product_o
);

  localparam int unsigned ProductW = MtrProductW;
  localparam int unsigned Rows = 2 * MtrRateW + 1;

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned n;
    n = Rows;
    for (int unsigned i = 0; i < level; i++) begin
      n = 2 * (n / 3) + n % 3;
    end
    return n;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned level;
    int unsigned n;
    level = 0;
    n = Rows;
    while (n > 2) begin
      n = 2 * (n / 3) + n % 3;
      level++;
    end
    return level;
  endfunction

  localparam int unsigned Levels = tree_levels();

  // The elapsed time is never formed: (time - last) mod 2^32 times the rate is
  // time*rate + ~last*rate + rate, less rate << 32 when time >= last, so the
  // subtraction costs only extra rows in the tree instead of a carry chain ahead of it.
  // The correction waits for a 32-bit compare and joins in the next cycle.
  logic [TimeW-1:0] last_inv;
  logic [ProductW-1:0] correction;
  logic [Rows-1:0][ProductW-1:0] rows;

  assign last_inv   = ~last_i;
  assign correction = (time_i >= last_i) ? -(ProductW'(rate_i) << TimeW) : '0;

  for (genvar j = 0; j < MtrRateW; j++) begin : g_rows
    assign rows[j]          = rate_i[j] ? ProductW'(time_i) << j : '0;
    assign rows[MtrRateW+j] = rate_i[j] ? ProductW'(last_inv) << j : '0;
  end

  assign rows[2*MtrRateW] = ProductW'(rate_i);

  // carry-save tree
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    logic [rows_at(l)-1:0][ProductW-1:0] row;

    if (l == 0) begin : g_first
      assign row = rows;
    end else begin : g_reduce
      localparam int unsigned Groups = rows_at(l - 1) / 3;
      localparam int unsigned Rest = rows_at(l - 1) % 3;

      for (genvar g = 0; g < Groups; g++) begin : g_csa
        logic [ProductW-1:0] a;
        logic [ProductW-1:0] b;
        logic [ProductW-1:0] c;

        assign a          = g_level[l-1].row[3*g];
        assign b          = g_level[l-1].row[3*g+1];
        assign c          = g_level[l-1].row[3*g+2];
        assign row[2*g]   = a ^ b ^ c;
        assign row[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 0; r < Rest; r++) begin : g_pass
        assign row[2*Groups+r] = g_level[l-1].row[3*Groups+r];
      end
    end
  end

  // cycle 1: tree into carry-save registers
  logic [ProductW-1:0] sum_q;
  logic [ProductW-1:0] carry_q;
  logic [ProductW-1:0] correction_q;

  always_ff @(posedge clk_i) begin
    sum_q        <= g_level[Levels].row[0];
    carry_q      <= g_level[Levels].row[1];
    correction_q <= correction;
  end

  // cycle 2: correction and carry chain, clamped above any bucket size
  logic [ProductW-1:0] product;
  logic [MtrBucketW:0] product_q;

  assign product = sum_q + carry_q + correction_q;

  always_ff @(posedge clk_i) begin
    if (|product[ProductW-1:MtrBucketW]) begin
      product_q <= {1'b1, MtrBucketW'(0)};
    end else begin
      product_q <= {1'b0, product[MtrBucketW-1:0]};
    end
  end

  assign product_o = product_q;

  `LGS_ASSERT_INIT(ProductWidth_A, MtrProductW == TimeW + MtrRateW)
  `LGS_ASSERT_INIT(TreeEnds_A, rows_at(Levels) == 2)

endmodule
