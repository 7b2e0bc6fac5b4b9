`include "lgs_assert.svh"

module lgs_secded_enc
  import lgs_pkg::*;
#(
  parameter int unsigned DATA_W = 64,
  localparam int unsigned CheckW = lgs_secded_check_bits(DATA_W),
  localparam int unsigned CodeW = DATA_W + CheckW
) (
  input  logic [DATA_W-1:0] data_i,
  output logic [CodeW-1:0]  code_o
);

  localparam int unsigned HamW = CheckW - 1;

  typedef logic [HamW-1:0][DATA_W-1:0] masks_t;

  // data bit i takes the i-th hamming position that is not a power of two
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

  localparam masks_t Masks = parity_masks();

  logic [HamW-1:0] hamming;

  for (genvar j = 0; j < HamW; j++) begin : g_parity
    assign hamming[j] = ^(data_i & Masks[j]);
  end

  // overall parity on top
  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
