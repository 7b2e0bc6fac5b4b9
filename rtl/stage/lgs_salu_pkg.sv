package lgs_salu_pkg;

  import lgs_pkg::*;

  // stateful alu
  localparam int unsigned SaluHalfW = 32;
  localparam int unsigned SaluWordW = 2 * SaluHalfW;
  localparam int unsigned SaluCodeW = SaluWordW + lgs_secded_check_bits(SaluWordW);
  localparam int unsigned SaluPrograms = 4;
  localparam int unsigned SaluProgW = 2;
  localparam int unsigned SaluProgChunks = 3;
  localparam int unsigned SaluIndexW = 16;
  localparam int unsigned SaluLatency = 3;

  typedef enum logic [2:0] {
    CmpNever  = 3'd0,
    CmpAlways = 3'd1,
    CmpEq     = 3'd2,
    CmpNe     = 3'd3,
    CmpLtu    = 3'd4,
    CmpGeu    = 3'd5,
    CmpLts    = 3'd6,
    CmpGes    = 3'd7
  } lgs_salu_func_e;

  // values above OpndConst also select the constant
  typedef enum logic [2:0] {
    OpndLo    = 3'd0,
    OpndHi    = 3'd1,
    OpndPhv0  = 3'd2,
    OpndPhv1  = 3'd3,
    OpndConst = 3'd4
  } lgs_salu_opnd_e;

  typedef enum logic [2:0] {
    UpdKeep = 3'd0,
    UpdSet  = 3'd1,
    UpdAdd  = 3'd2,
    UpdSub  = 3'd3,
    UpdMin  = 3'd4,
    UpdMax  = 3'd5,
    UpdOr   = 3'd6,
    UpdAnd  = 3'd7
  } lgs_salu_upd_op_e;

  typedef enum logic [1:0] {
    SrcPhv0 = 2'd0,
    SrcPhv1 = 2'd1,
    SrcK0   = 2'd2,
    SrcK1   = 2'd3
  } lgs_salu_src_e;

  typedef enum logic [2:0] {
    OutOldLo = 3'd0,
    OutOldHi = 3'd1,
    OutNewLo = 3'd2,
    OutNewHi = 3'd3,
    OutK0    = 3'd4,
    OutK1    = 3'd5,
    OutCmp   = 3'd6,
    OutZero  = 3'd7
  } lgs_salu_out_e;

  typedef struct packed {
    lgs_salu_opnd_e bsel;
    lgs_salu_opnd_e asel;
    lgs_salu_func_e func;
  } lgs_salu_cmp_t;

  typedef struct packed {
    lgs_salu_out_e    out;
    lgs_salu_src_e    hi_src;
    lgs_salu_upd_op_e hi_op;
    lgs_salu_src_e    lo_src;
    lgs_salu_upd_op_e lo_op;
  } lgs_salu_upd_t;

  typedef struct packed {
    lgs_salu_upd_t [3:0]       upd;
    lgs_salu_cmp_t [1:0]       cmp;
    logic [1:0][SaluHalfW-1:0] k;
    logic [1:0][SaluHalfW-1:0] cconst;
  } lgs_salu_prog_t;

  localparam int unsigned SaluProgEntryW = $bits(lgs_salu_prog_t);

  typedef struct packed {
    logic [SaluHalfW-1:0] hi;
    logic [SaluHalfW-1:0] lo;
  } lgs_salu_word_t;

  // old value as seen by an operation, after forwarding
  typedef struct packed {
    lgs_salu_word_t word;
    logic           sbe;
    logic           dbe;
  } lgs_salu_old_t;

  // in-flight write, kept until the ram returns it
  typedef struct packed {
    logic                  valid;
    logic                  we;
    logic                  dbe;
    logic [SaluIndexW-1:0] index;
    lgs_salu_word_t        word;
  } lgs_salu_fwd_t;

endpackage
