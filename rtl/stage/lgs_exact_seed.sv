`include "lgs_assert.svh"

module lgs_exact_seed
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        write_i,
    input logic [31:0] seed_a_i,
    input logic [31:0] seed_b_i,

    output logic [     31:0] seed_a_o,
    output logic [     31:0] seed_b_o,
    output logic [TermW-1:0] term_a_o,
    output logic [TermW-1:0] term_b_o
);

  logic [31:0] seed_a_q;
  logic [31:0] seed_b_q;
  logic [TermW-1:0] term_a_q;
  logic [TermW-1:0] term_b_q;

  // the way indices use crc bits [23:0] only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] zero_crc;
  logic [31:0] zero_crc_a;
  logic [31:0] zero_crc_b;
  /* verilator lint_on UNUSEDSIGNAL */

  // crc(key, seed) = crc(key, 0) ^ crc(zeros, seed) ^ crc(zeros, 0), so the
  // key hashes run with a zero seed and take the seed as a stored term
  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_zero_crc (
      .data_i('0),
      .seed_i('0),
      .crc_o (zero_crc)
  );

  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_zero_crc_a (
      .data_i('0),
      .seed_i(seed_a_i),
      .crc_o (zero_crc_a)
  );

  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_zero_crc_b (
      .data_i('0),
      .seed_i(seed_b_i),
      .crc_o (zero_crc_b)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_a_q <= '0;
      seed_b_q <= '0;
      term_a_q <= '0;
      term_b_q <= '0;
    end else if (write_i) begin
      seed_a_q <= seed_a_i;
      seed_b_q <= seed_b_i;
      term_a_q <= zero_crc_a[TermW-1:0] ^ zero_crc[TermW-1:0];
      term_b_q <= zero_crc_b[TermW-1:0] ^ zero_crc[TermW-1:0];
    end
  end

  assign seed_a_o = seed_a_q;
  assign seed_b_o = seed_b_q;
  assign term_a_o = term_a_q;
  assign term_b_o = term_b_q;

  `LGS_ASSERT_KNOWN(SeedWriteKnown_A, write_i, clk_i, !rst_ni)

endmodule
