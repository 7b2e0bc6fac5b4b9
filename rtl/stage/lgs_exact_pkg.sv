package lgs_exact_pkg;

  import lgs_pkg::*;

  localparam int unsigned NumWays = 4;
  localparam int unsigned WayW = 2;
  localparam int unsigned StashEntries = 8;
  localparam int unsigned StashIdxW = 3;
  localparam int unsigned MaxMoves = 8;
  localparam int unsigned MovesW = 4;
  localparam int unsigned PathSlots = MaxMoves + 1;
  localparam int unsigned SlotFieldW = 12;
  localparam int unsigned TermW = 2 * SlotFieldW;
  localparam int unsigned KeyBytes = ExactKeyW / 8;

  // widest slot index, used in ecc event indices
  localparam int unsigned MaxSlotW = 12;

  // scrub corrections that lose port b are marked per group of 16 slots
  localparam int unsigned FixGroupW = 4;

  // a drain chained to an insert searches at most this many levels in total
  localparam int unsigned ChainLevels = MaxMoves - 1;

  typedef struct packed {
    logic                   valid;
    logic [ExactKeyW-1:0]   key;
    logic [ActionIdxW-1:0]  action;
    logic [ActionDataW-1:0] data;
  } lgs_exact_entry_t;

  localparam int unsigned EntryW = $bits(lgs_exact_entry_t);
  localparam int unsigned EntryCodeW = EntryW + lgs_secded_check_bits(EntryW);

  // 12-bit slot field of every way, before reduction to the depth
  typedef logic [NumWays-1:0][SlotFieldW-1:0] lgs_exact_fields_t;

  typedef struct packed {
    logic                valid;
    logic                dbe;
    logic [WayW-1:0]     way;
    logic [MaxSlotW-1:0] slot;
  } lgs_exact_err_t;

  function automatic lgs_exact_fields_t lgs_exact_split(logic [TermW-1:0] crc_a,
                                                        logic [TermW-1:0] crc_b);
    lgs_exact_fields_t fields;
    fields[0] = crc_a[11:0];
    fields[1] = crc_a[23:12];
    fields[2] = crc_b[11:0];
    fields[3] = crc_b[23:12];
    return fields;
  endfunction

  function automatic logic [ExactKeyW-1:0] lgs_exact_reverse(logic [ExactKeyW-1:0] key);
    logic [ExactKeyW-1:0] reversed;
    for (int unsigned i = 0; i < KeyBytes; i++) begin
      reversed[8*i+:8] = key[8*(KeyBytes-1-i)+:8];
    end
    return reversed;
  endfunction

  function automatic lgs_ecc_evt_t lgs_exact_evt(lgs_exact_err_t err);
    lgs_ecc_evt_t evt;
    evt.valid = err.valid;
    evt.dbe   = err.dbe;
    evt.unit  = EccExact;
    evt.index = {2'b00, err.way, err.slot};
    return evt;
  endfunction

endpackage
