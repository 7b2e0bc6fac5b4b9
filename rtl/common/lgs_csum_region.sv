`include "lgs_assert.svh"

module lgs_csum_region
  import lgs_pkg::*;
#(
    // a caller whose unmasked bytes always lie within this many consecutive
    // words can ask for a smaller adder
    parameter int unsigned WINDOW_WORDS = ImageBytes / 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic [ImageBytes-1:0][7:0] image_i,
    input  logic [ImageBytes-1:0]      count_i,
    input  logic [          15:0]      addend_i,
    input  logic [           7:0]      start_i,
    input  logic                       skip_en_i,
    input  logic [           7:0]      skip_i,
    output logic                       valid_o,
    output logic [          15:0]      sum_o
);

  localparam int unsigned Words = ImageBytes / 2;
  localparam int unsigned CoreLatency = 2;

  localparam int unsigned Folds = Words / WINDOW_WORDS;

  // rows left after each carry-save level, three rows becoming two, from the window words
  // and the addend
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows = WINDOW_WORDS + 1;
    for (int unsigned l = 0; l < levels; l++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();
  // the pipeline register follows this level, which balances the first cycle
  // against the remaining levels and the final add
  localparam int unsigned SplitLevel = (Levels + 1) / 2;
  localparam int unsigned SplitRows = rows_after(SplitLevel);

  typedef logic [Words-1:0][15:0] rows_t;

  // byte mask and word rows
  logic  [  ImageBytes-1:0]       keep;
  rows_t                          words;
  logic  [WINDOW_WORDS-1:0][15:0] window;
  logic  [            15:0]       addend;

  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      keep[k] = count_i[k] && (8'(k) >= start_i);
      if (skip_en_i && (skip_i == 8'(k) || (k > 0 && skip_i == 8'(k - 1)))) begin
        keep[k] = 1'b0;
      end
    end
    for (int unsigned j = 0; j < Words; j++) begin
      words[j] = {keep[2*j] ? image_i[2*j] : 8'h00, keep[2*j+1] ? image_i[2*j+1] : 8'h00};
    end
    // words that share a position in the window are never both nonzero
    window = '0;
    for (int unsigned j = 0; j < Words; j++) begin
      window[j%WINDOW_WORDS] |= words[j];
    end
    // the swap of an odd start below turns the addend back
    addend = start_i[0] ? {addend_i[7:0], addend_i[15:8]} : addend_i;
  end

  // Carry-save levels modulo 2^16-1: the carry out of bit 15 is worth one, so
  // it wraps to bit 0 and every row stays 16 bits wide.
  logic [SplitRows-1:0][15:0] split_q;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned Rows = rows_after(l);
    localparam int unsigned Groups = Rows / 3;
    localparam int unsigned NextRows = rows_after(l + 1);

    logic [    Rows-1:0][15:0] in_rows;
    logic [NextRows-1:0][15:0] out_rows;

    if (l == 0) begin : g_first
      assign in_rows = {addend, window};
    end else if (l == SplitLevel) begin : g_registered
      assign in_rows = split_q;
    end else begin : g_chained
      assign in_rows = g_level[l-1].out_rows;
    end

    for (genvar g = 0; g < Groups; g++) begin : g_csa
      logic [15:0] a;
      logic [15:0] b;
      logic [15:0] c;
      logic [15:0] carry;

      assign a = in_rows[3*g];
      assign b = in_rows[3*g+1];
      assign c = in_rows[3*g+2];
      assign carry = (a & b) | (a & c) | (b & c);
      assign out_rows[2*g] = a ^ b ^ c;
      assign out_rows[2*g+1] = {carry[14:0], carry[15]};
    end

    for (genvar r = 2 * Groups; r < NextRows; r++) begin : g_pass
      assign out_rows[r] = in_rows[r+Groups];
    end
  end

  // end-around-carry add and the swap of an odd start
  logic        odd_q;
  logic        stage_valid_q;
  logic [16:0] pair;
  logic [15:0] folded;
  logic [15:0] sum_d;
  logic [15:0] sum_q;
  logic        core_valid_q;

  assign pair   = {1'b0, g_level[Levels-1].out_rows[0]} + {1'b0, g_level[Levels-1].out_rows[1]};
  assign folded = pair[15:0] + 16'(pair[16]);
  assign sum_d  = odd_q ? {folded[7:0], folded[15:8]} : folded;

  // an idle cycle leaves a zero sum, which the parser sends as the sum of a level without
  // an l4 header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      core_valid_q  <= 1'b0;
      sum_q         <= '0;
    end else begin
      stage_valid_q <= valid_i;
      core_valid_q  <= stage_valid_q;
      sum_q         <= stage_valid_q ? sum_d : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    split_q <= g_level[SplitLevel-1].out_rows[SplitRows-1:0];
    odd_q   <= start_i[0];
  end

  // padding when the package asks for more cycles than the adder needs
  localparam int unsigned PadStages = CsumRegionLatency - CoreLatency;

  if (PadStages == 0) begin : g_no_pad
    assign valid_o = core_valid_q;
    assign sum_o   = sum_q;
  end else begin : g_pad
    logic [PadStages-1:0]       pad_valid_q;
    logic [PadStages-1:0][15:0] pad_sum_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pad_valid_q <= '0;
      end else begin
        pad_valid_q <= PadStages'({pad_valid_q, core_valid_q});
      end
    end

    always_ff @(posedge clk_i) begin
      pad_sum_q <= (PadStages * 16)'({pad_sum_q, sum_q});
    end

    assign valid_o = pad_valid_q[PadStages-1];
    assign sum_o   = pad_sum_q[PadStages-1];
  end

  logic [WINDOW_WORDS-1:0] overlap;

  always_comb begin
    for (int unsigned r = 0; r < WINDOW_WORDS; r++) begin
      logic [Folds-1:0] nonzero;
      for (int unsigned f = 0; f < Folds; f++) begin
        nonzero[f] = (words[f*WINDOW_WORDS+r] != '0);
      end
      overlap[r] = ($countones(nonzero) > 1);
    end
  end

  `LGS_ASSERT_NEVER(WindowOverlap_A, valid_i && overlap != '0, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(WindowDivides_A, Words % WINDOW_WORDS == 0)
  `LGS_ASSERT_INIT(LatencyCovered_A, CsumRegionLatency >= CoreLatency)
  `LGS_ASSERT_INIT(SplitInside_A, SplitLevel < Levels)
  `LGS_ASSERT_KNOWN(ValidKnown_A, valid_i, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(StartKnown_A, valid_i ? {start_i, skip_en_i} : '0, clk_i, !rst_ni)
  `LGS_ASSERT(ValidLatency_A, valid_o == $past(valid_i, CsumRegionLatency), clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(SumKnown_A, valid_o ? sum_o : '0, clk_i, !rst_ni)

endmodule
