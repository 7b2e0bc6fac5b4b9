`include "lgs_assert.svh"

module lgs_exact_hash
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
(
    input  logic              [ExactKeyW-1:0] key_i,
    input  logic              [    TermW-1:0] term_a_i,
    input  logic              [    TermW-1:0] term_b_i,
    output lgs_exact_fields_t                 fields_o
);

  // the way indices use crc bits [23:0] only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] crc_a;
  logic [31:0] crc_b;
  /* verilator lint_on UNUSEDSIGNAL */

  // the seed enters as a precomputed term, so these instances see a constant
  // seed and reduce to the data matrix alone
  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_crc_a (
      .data_i(key_i),
      .seed_i('0),
      .crc_o (crc_a)
  );

  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_crc_b (
      .data_i(lgs_exact_reverse(key_i)),
      .seed_i('0),
      .crc_o (crc_b)
  );

  assign fields_o = lgs_exact_split(crc_a[TermW-1:0] ^ term_a_i, crc_b[TermW-1:0] ^ term_b_i);

endmodule
