`include "lgs_assert.svh"

module lgs_xbar_crc
  import lgs_stage_pkg::*;
(
    input  logic                     clk_i,
    input  logic [KeyBytes-1:0][7:0] key_i,
    input  logic [KeyBytes-1:0]      mask_i,
    input  logic [        31:0]      seed_i,
    output logic [        31:0]      hash_o
);

  // partial crcs
  // every part is hashed from a zero register, and the parts are shifted
  // into place and joined with the seed term in the next cycle, which is
  // exact because the raw crc register is linear in its start value and data
  logic [ KeyBytes-1:0][ 7:0] masked;
  logic [HashParts-1:0][31:0] part_d;
  logic [HashParts-1:0][31:0] part_q;
  logic [         31:0]       zero_d;
  logic [         31:0]       zero_q;

  for (genvar i = 0; i < KeyBytes; i++) begin : g_mask
    assign masked[i] = mask_i[i] ? key_i[i] : 8'h00;
  end

  for (genvar p = 0; p < HashParts; p++) begin : g_part
    logic [31:0] raw;

    lgs_crc32 #(
        .BYTES(HashPartBytes)
    ) u_part (
        .data_i(masked[p*HashPartBytes+:HashPartBytes]),
        .seed_i(32'hffff_ffff),
        .crc_o (raw)
    );

    assign part_d[p] = ~raw;
  end

  // seed term, the crc of 64 zero bytes
  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_zero (
      .data_i('0),
      .seed_i(seed_i),
      .crc_o (zero_d)
  );

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
    zero_q <= zero_d;
  end

  // part p is shifted past the parts that follow it
  logic [HashParts-1:0][31:0] shifted;
  logic [         31:0]       hash_d;

  for (genvar p = 0; p < HashParts - 1; p++) begin : g_shift
    logic [31:0] zero_crc;

    lgs_crc32 #(
        .BYTES(HashPartBytes * (HashParts - 1 - p))
    ) u_shift (
        .data_i('0),
        .seed_i(~part_q[p]),
        .crc_o (zero_crc)
    );

    assign shifted[p] = ~zero_crc;
  end

  assign shifted[HashParts-1] = part_q[HashParts-1];

  always_comb begin
    hash_d = zero_q;
    for (int unsigned p = 0; p < HashParts; p++) begin
      hash_d ^= shifted[p];
    end
  end

  always_ff @(posedge clk_i) begin
    hash_o <= hash_d;
  end

  `LGS_ASSERT_INIT(PartsCoverKey_A, HashParts * HashPartBytes == KeyBytes)

endmodule
