package lgs_cntmtr_pkg;

  import lgs_pkg::*;

  // counters
  localparam int unsigned NumCounters = 1024;
  localparam int unsigned CntIndexW = 10;
  localparam int unsigned CntHalfW = 32;
  localparam int unsigned CntBytesW = 14;

  typedef struct packed {
    logic [CntHalfW-1:0] bytes;
    logic [CntHalfW-1:0] pkts;
  } lgs_cnt_half_t;

  localparam int unsigned CntHalfDataW = $bits(lgs_cnt_half_t);
  localparam int unsigned CntHalfCodeW = CntHalfDataW + lgs_secded_check_bits(CntHalfDataW);
  localparam int unsigned CntCodeW = 2 * CntHalfCodeW;

  typedef struct packed {
    lgs_cnt_half_t hi;
    lgs_cnt_half_t lo;
  } lgs_cnt_pair_t;

  typedef enum logic [1:0] {
    CntOpPkt   = 2'd0,
    CntOpRead  = 2'd1,
    CntOpScrub = 2'd2
  } lgs_cnt_op_e;

  // meters
  localparam int unsigned NumMeters = 512;
  localparam int unsigned MtrIndexW = 9;
  localparam int unsigned MtrRateW = 32;
  localparam int unsigned MtrFracW = 16;
  localparam int unsigned MtrBucketW = 48;
  localparam int unsigned MtrProductW = 64;
  localparam int unsigned CntMtrLatency = 5;

  typedef enum logic [1:0] {
    ColorGreen  = 2'd0,
    ColorYellow = 2'd1,
    ColorRed    = 2'd2
  } lgs_color_e;

  typedef struct packed {
    logic                aware;
    logic [31:0]         pbs;
    logic [MtrRateW-1:0] pir;
    logic [31:0]         cbs;
    logic [MtrRateW-1:0] cir;
  } lgs_mtr_cfg_t;

  localparam int unsigned MtrCfgW = $bits(lgs_mtr_cfg_t);

  typedef struct packed {
    logic [TimeW-1:0]      last;
    logic [MtrBucketW-1:0] tp;
    logic [MtrBucketW-1:0] tc;
    lgs_mtr_cfg_t          cfg;
  } lgs_mtr_state_t;

  typedef enum logic [1:0] {
    MtrOpPkt   = 2'd0,
    MtrOpCfg   = 2'd1,
    MtrOpRead  = 2'd2,
    MtrOpScrub = 2'd3
  } lgs_mtr_op_e;

  localparam int unsigned MtrStateW = $bits(lgs_mtr_state_t);
  localparam int unsigned MtrCodeW = MtrStateW + lgs_secded_check_bits(MtrStateW);

endpackage
