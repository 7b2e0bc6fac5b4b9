// slot hash of the hitless proof. the tracked key has fixed slots and every
// other key gets free slots at every evaluation, which covers any hash
// function and any seed.
module lgs_exact_hash
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
(
    input  logic              [ExactKeyW-1:0] key_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [    TermW-1:0] term_a_i,
    input  logic              [    TermW-1:0] term_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lgs_exact_fields_t                 fields_o
);

  // pinned by the proof
  logic              [ExactKeyW-1:0] track_key;
  lgs_exact_fields_t                 track_fields;

  // free
  lgs_exact_fields_t                 other_fields;

  assign fields_o = (key_i == track_key) ? track_fields : other_fields;

endmodule
