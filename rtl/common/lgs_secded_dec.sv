`include "lgs_assert.svh"

module lgs_secded_dec
  import lgs_pkg::*;
#(
  parameter int unsigned DATA_W = 64,
  localparam int unsigned CheckW = lgs_secded_check_bits(DATA_W),
  localparam int unsigned CodeW = DATA_W + CheckW
) (
  input  logic [CodeW-1:0]  code_i,
  output logic [DATA_W-1:0] data_o,
  output logic              sbe_o,
  output logic              dbe_o
);

  localparam int unsigned HamW = CheckW - 1;

  typedef logic [HamW-1:0][DATA_W-1:0] masks_t;
  typedef logic [DATA_W-1:0][HamW-1:0] positions_t;

  function automatic masks_t parity_masks();
    masks_t masks;
    int unsigned pos;
    masks = '0;
    pos = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      for (int unsigned j = 0; j < HamW; j++) begin
        masks[j][i] = pos[j];
      end
      pos++;
    end
    return masks;
  endfunction

  function automatic positions_t data_positions();
    positions_t positions;
    int unsigned pos;
    pos = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      positions[i] = HamW'(pos);
      pos++;
    end
    return positions;
  endfunction

  localparam masks_t Masks = parity_masks();
  localparam positions_t Positions = data_positions();

  logic [DATA_W-1:0] data;
  logic [HamW-1:0]   hamming;
  logic [HamW-1:0]   syndrome;
  logic              overall;

  assign data    = code_i[DATA_W-1:0];
  assign hamming = code_i[DATA_W+:HamW];
  assign overall = ^code_i;

  for (genvar j = 0; j < HamW; j++) begin : g_syndrome
    assign syndrome[j] = hamming[j] ^ (^(data & Masks[j]));
  end

  // a single error flips overall parity; a double error leaves it even
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    assign data_o[i] = data[i] ^ (overall && (syndrome == Positions[i]));
  end

  assign sbe_o = overall;
  assign dbe_o = !overall && (syndrome != '0);

endmodule
