package lgs_pkg;

  // build parameters (defaults; lgs_top overrides)
  localparam int unsigned NumStagesDefault = 8;
  localparam int unsigned ExactDepthDefault = 1024;
  localparam int unsigned TcamEntriesDefault = 128;
  localparam int unsigned SaluDepthDefault = 4096;
  localparam int unsigned MaxStages = 12;

  // ports and frames
  localparam int unsigned NumPorts = 4;
  localparam int unsigned PortW = 2;
  localparam int unsigned AxisDataW = 256;
  localparam int unsigned AxisKeepW = AxisDataW / 8;
  localparam int unsigned MinFrameBytes = 60;
  localparam int unsigned MtuBytes = 9216;
  localparam int unsigned FrameLenW = 14;

  // port buffer: two banks of 256 words of 512 bits, word-interleaved
  localparam int unsigned BufWordW = 512;
  localparam int unsigned BufWordBytes = BufWordW / 8;
  localparam int unsigned BufWords = 512;
  localparam int unsigned BufAddrW = 9;
  localparam int unsigned BufBanks = 2;
  localparam int unsigned BufBankWords = BufWords / BufBanks;

  // parser window and budget
  localparam int unsigned WindowBytes = 256;
  localparam int unsigned ParseBudget = 32;
  localparam int unsigned NumEngines = 8;
  localparam int unsigned EngineW = $clog2(NumEngines);
  localparam int unsigned ParseTcamEntries = 128;
  localparam int unsigned ParseStateW = 8;
  // lane credits and header rows cover the admission-to-streamer round trip
  localparam int unsigned LaneCreditsMax = 128;

  function automatic int unsigned lgs_lane_credits(int unsigned num_stages);
    return (num_stages > 8) ? 128 : 64;
  endfunction

  // control plane
  localparam int unsigned EpochW = 16;
  localparam int unsigned TimeW = 32;
  localparam int unsigned StageW = 4;
  localparam int unsigned CfgDataW = 96;
  localparam int unsigned CfgChunkW = 5;
  localparam int unsigned CfgIndexW = 16;
  localparam int unsigned CtrlOperandW = 256;
  localparam int unsigned CtrlResultW = 128;
  localparam int unsigned ActionDataW = 32;
  localparam int unsigned ActionIdxW = 8;
  localparam int unsigned ExactKeyW = 128;
  localparam int unsigned TcamKeyW = 64;

  // axi4-lite
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;

  // ---------------------------------------------------------------------------
  // packet header vector
  // ---------------------------------------------------------------------------

  localparam int unsigned NumB = 64;
  localparam int unsigned NumH = 64;
  localparam int unsigned NumW = 64;
  localparam int unsigned NumHeaders = 64;
  localparam int unsigned HdrIdW = 6;
  localparam int unsigned ImageBytes = NumW * 4;
  localparam int unsigned PhvBytes = NumB + 2 * NumH + 4 * NumW;
  localparam int unsigned PhvByteW = 9;

  // phv byte numbering for the crossbar: B0..B63 are bytes 0..63, Hi is bytes
  // 64+2i (high) and 65+2i (low), Wi is bytes 192+4i (high) to 195+4i (low).
  // image byte k is phv byte 192+k.
  localparam int unsigned PhvByteBase_H = NumB;
  localparam int unsigned PhvByteBase_W = NumB + 2 * NumH;

  typedef struct packed {
    logic [NumW-1:0][31:0] w;
    logic [NumH-1:0][15:0] h;
    logic [NumB-1:0][7:0]  b;
  } lgs_phv_t;

  localparam int unsigned PhvW = $bits(lgs_phv_t);

  // container id: class in [7:6], index in [5:0]
  typedef enum logic [1:0] {
    CntB = 2'd0,
    CntH = 2'd1,
    CntW = 2'd2
  } lgs_cnt_class_e;

  typedef struct packed {
    lgs_cnt_class_e cls;
    logic [5:0]     idx;
  } lgs_cnt_id_t;

  // intrinsic metadata containers, written by the parser
  localparam int unsigned CntIngressPort = 0;   // B0
  localparam int unsigned CntParseError = 1;    // B1
  localparam int unsigned CntEgressPort = 2;    // B2, default ingress port
  localparam int unsigned CntEgressQueue = 3;   // B3
  localparam int unsigned CntEgressFlags = 4;   // B4, bit 0 drop, bit 1 mirror
  localparam int unsigned CntMirrorSession = 5; // B5
  localparam int unsigned CntFrameLen = 0;      // H0
  localparam int unsigned CntIngressTimeLo = 1; // H1
  localparam int unsigned CntIngressTimeHi = 2; // H2
  localparam int unsigned EgressFlagDrop = 0;
  localparam int unsigned EgressFlagMirror = 1;

  // control slot operand and result containers
  localparam int unsigned CtrlOperandW0 = 0;  // W0..W7
  localparam int unsigned CtrlResultW0 = 8;   // W8..W11

  // ---------------------------------------------------------------------------
  // slot metadata
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    SlotNone  = 3'd0,
    SlotPkt   = 3'd1,
    SlotDrop  = 3'd2,
    SlotPunt  = 3'd3,
    SlotCtrl  = 3'd4,
    SlotScrub = 3'd5
  } lgs_slot_kind_e;

  typedef enum logic [2:0] {
    PerrNone     = 3'd0,
    PerrTrunc    = 3'd1,
    PerrLenMin   = 3'd2,
    PerrLenMatch = 3'd3,
    PerrStack    = 3'd4,
    PerrBudget   = 3'd5,
    PerrMiss     = 3'd6
  } lgs_perr_e;

  localparam int unsigned NumPerr = 7;

  typedef enum logic [1:0] {
    PolicyDrop     = 2'd0,
    PolicyContinue = 2'd1,
    PolicyCpu      = 2'd2
  } lgs_policy_e;

  typedef enum logic [1:0] {
    IpNone = 2'd0,
    IpV4   = 2'd1,
    IpV6   = 2'd2
  } lgs_ip_kind_e;

  typedef enum logic [1:0] {
    L4None = 2'd0,
    L4Tcp  = 2'd1,
    L4Udp  = 2'd2
  } lgs_l4_kind_e;

  // checksum bookkeeping recorded by the parser, one level per ip header;
  // offsets are image bytes
  typedef struct packed {
    lgs_ip_kind_e ip_kind;
    logic [7:0]   ip_off;
    lgs_l4_kind_e l4_kind;
    logic [7:0]   l4_off;
    logic [15:0]  l4_sum;
  } lgs_csum_level_t;

  localparam int unsigned CsumLevels = 2;
  localparam int unsigned CsumOuter = 0;
  localparam int unsigned CsumInner = 1;

  typedef lgs_csum_level_t [CsumLevels-1:0] lgs_csum_info_t;

  // one's-complement sum of an image region (lgs_csum_region)
  localparam int unsigned CsumRegionLatency = 2;

  typedef enum logic [3:0] {
    CtrlNop       = 4'd0,
    CtrlRegRead   = 4'd1,
    CtrlRegWrite  = 4'd2,
    CtrlCntRead   = 4'd3,
    CtrlMeterCfg  = 4'd4,
    CtrlTcamWrite = 4'd5,
    CtrlMeterRead = 4'd6,
    CtrlScrub     = 4'd7
  } lgs_ctrl_op_e;

  typedef enum logic [3:0] {
    StOk        = 4'd0,
    StDup       = 4'd1,
    StFull      = 4'd2,
    StMissing   = 4'd3,
    StBadIndex  = 4'd4,
    StBadStage  = 4'd5,
    StBadOpcode = 4'd6,
    StReserved  = 4'd7,
    StBusy      = 4'd8,
    StArgError  = 4'd9,
    StEccError  = 4'd10,
    StLocked    = 4'd11,
    StBadArray  = 4'd12
  } lgs_status_e;

  typedef struct packed {
    logic [StageW-1:0] stage;
    lgs_ctrl_op_e      op;
    logic              array;
    logic              clear;
    logic [15:0]       index;
    lgs_status_e       status;
  } lgs_ctrl_slot_t;

  typedef struct packed {
    lgs_slot_kind_e          kind;
    logic                    epoch;
    logic [PortW-1:0]        port;
    logic [NumHeaders-1:0]   hdr_valid;
    lgs_perr_e               perr;
    logic [8:0]              payload_off;
    logic [FrameLenW-1:0]    frame_len;
    logic [BufAddrW-1:0]     buf_ptr;
    logic [TimeW-1:0]        ts_ingress;
    logic [TimeW-1:0]        ts_pipe;
    lgs_csum_info_t          csum;
    lgs_ctrl_slot_t          ctrl;
  } lgs_meta_t;

  typedef struct packed {
    lgs_meta_t meta;
    lgs_phv_t  phv;
  } lgs_slot_t;

  // ---------------------------------------------------------------------------
  // streams
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic err;
    logic sop;
  } lgs_rx_user_t;

  typedef struct packed {
    logic [2:0]       reserved;
    lgs_perr_e        perr;
    logic [TimeW-1:0] ts_ingress;
    logic [PortW-1:0] ingress_port;
    logic [7:0]       mirror_session;
    logic             mirror;
    logic             drop;
    logic [3:0]       queue;
    logic [7:0]       egress_port;
    logic             sof;
  } lgs_tx_user_t;

  localparam int unsigned TxUserW = $bits(lgs_tx_user_t);

  // ---------------------------------------------------------------------------
  // port buffer and parser hand-off
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [FrameLenW-1:0] len;
    logic [BufAddrW-1:0]  ptr;
  } lgs_frame_desc_t;

  typedef enum logic [2:0] {
    RxDropRunt     = 3'd0,
    RxDropOversize = 3'd1,
    RxDropFcs      = 3'd2,
    RxDropKeep     = 3'd3,
    RxDropKeepLast = 3'd4,
    RxDropNoSop    = 3'd5,
    RxDropNoEop    = 3'd6,
    RxDropBufFull  = 3'd7
  } lgs_rx_drop_e;

  localparam int unsigned NumRxDrop = 8;

  typedef struct packed {
    logic         valid;
    lgs_rx_drop_e reason;
  } lgs_rx_drop_evt_t;

  typedef enum logic [1:0] {
    TxDropParse  = 2'd0,
    TxDropAction = 2'd1
  } lgs_tx_drop_e;

  localparam int unsigned NumTxDrop = 2;

  typedef struct packed {
    logic             valid;
    logic [PortW-1:0] port;
    lgs_tx_drop_e     reason;
  } lgs_tx_drop_evt_t;

  typedef struct packed {
    logic      valid;
    lgs_perr_e perr;
    lgs_policy_e policy;
  } lgs_perr_evt_t;

  // ---------------------------------------------------------------------------
  // configuration bus, commit, control slots and table channel
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    CfgParseEntry   = 5'd0,
    CfgParsePolicy  = 5'd1,
    CfgParseGlobal  = 5'd2,
    CfgDeparseHdrId = 5'd3,
    CfgDeparseGlobal = 5'd4,
    CfgXbarSelect   = 5'd5,
    CfgHashCfg      = 5'd6,
    CfgStagePolicy  = 5'd7,
    CfgActionWord   = 5'd8,
    CfgSaluProgram  = 5'd9
  } lgs_cfg_target_e;

  typedef struct packed {
    logic                 valid;
    logic [StageW-1:0]    stage;
    lgs_cfg_target_e      target;
    logic [CfgIndexW-1:0] index;
    logic [CfgChunkW-1:0] chunk;
    logic                 last;
    logic [CfgDataW-1:0]  data;
  } lgs_cfg_wr_t;

  // load copies the shadow into bank in the stages and the deparser, parse_load into bank in
  // the parser, and switch moves admission to the new epoch
  typedef struct packed {
    logic parse_load;
    logic load;
    logic bank;
    logic switch_epoch;
  } lgs_commit_t;

  typedef struct packed {
    logic              scrub;
    logic [StageW-1:0] stage;
    lgs_ctrl_op_e      op;
    logic              array;
    logic              clear;
    logic [15:0]       index;
    logic [CtrlOperandW-1:0] operand;
  } lgs_ctrl_req_t;

  typedef struct packed {
    logic                   valid;
    lgs_status_e            status;
    logic [CtrlResultW-1:0] data;
  } lgs_ctrl_rsp_t;

  typedef enum logic [1:0] {
    TblInsert = 2'd0,
    TblDelete = 2'd1,
    TblSeed   = 2'd2
  } lgs_tbl_op_e;

  typedef struct packed {
    lgs_tbl_op_e            op;
    logic [ExactKeyW-1:0]   key;
    logic [ActionIdxW-1:0]  action;
    logic [ActionDataW-1:0] data;
  } lgs_tbl_req_t;

  typedef struct packed {
    logic        valid;
    lgs_status_e status;
    logic [3:0]  moves;
  } lgs_tbl_rsp_t;

  typedef enum logic [2:0] {
    EccExact   = 3'd0,
    EccAction  = 3'd1,
    EccSalu0   = 3'd2,
    EccSalu1   = 3'd3,
    EccCounter = 3'd4,
    EccMeter   = 3'd5
  } lgs_ecc_unit_e;

  typedef struct packed {
    logic          valid;
    logic          dbe;
    lgs_ecc_unit_e unit;
    logic [15:0]   index;
  } lgs_ecc_evt_t;

  // every ecc event of one stage in one cycle, counted, with the location of
  // the double-bit error of the highest source
  localparam int unsigned EccCountW = 4;

  typedef struct packed {
    logic [EccCountW-1:0] sbe;
    logic [EccCountW-1:0] dbe;
    logic                 dbe_valid;
    lgs_ecc_unit_e        dbe_unit;
    logic [15:0]          dbe_index;
  } lgs_ecc_sum_t;

  // ---------------------------------------------------------------------------
  // command descriptors
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    OpArg         = 8'h01,
    OpCfgWrite    = 8'h02,
    OpCommit      = 8'h03,
    OpExactInsert = 8'h04,
    OpExactDelete = 8'h05,
    OpTcamWrite   = 8'h06,
    OpRegRead     = 8'h07,
    OpRegWrite    = 8'h08,
    OpCounterRead = 8'h09,
    OpMeterCfg    = 8'h0a,
    OpExactSeed   = 8'h0b,
    OpMeterRead   = 8'h0c
  } lgs_opcode_e;

  localparam int unsigned ArgSlots = 24;
  localparam int unsigned DescW = 128;

  // ---------------------------------------------------------------------------
  // helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned lgs_secded_check_bits(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

endpackage
