// every unit of the stage takes the constants it needs from here, so a single
// unit build leaves the others unused
/* verilator lint_off UNUSEDPARAM */
package lgs_stage_pkg;

  import lgs_pkg::*;

  // pipeline positions, counted from the cycle the slot is on slot_i
  localparam int unsigned StageLatency = 16;
  localparam int unsigned XbarLatency = 3;
  localparam int unsigned ExactLatency = 4;
  localparam int unsigned TcamLatency = 2;
  localparam int unsigned SaluLatency = 3;
  // the meter colour needs five cycles after its request (lgs_cntmtr), and
  // every stateful result is merged in the cycle the colour arrives
  localparam int unsigned StatefulLatency = 5;
  localparam int unsigned SaluDelay = StatefulLatency - SaluLatency;
  localparam int unsigned ExactCycle = XbarLatency;
  localparam int unsigned ResolveCycle = ExactCycle + ExactLatency;
  localparam int unsigned TcamCycle = ResolveCycle - TcamLatency;
  localparam int unsigned WordCycle = ResolveCycle + 2;
  localparam int unsigned RequestCycle = WordCycle + 1;
  localparam int unsigned MergeCycle = RequestCycle + StatefulLatency;

  // key
  localparam int unsigned KeyBytes = 64;
  localparam int unsigned KeyW = 8 * KeyBytes;
  localparam int unsigned ExactKeyBytes = ExactKeyW / 8;
  localparam int unsigned TcamKeyBase = ExactKeyBytes;
  localparam int unsigned TcamKeyBytes = TcamKeyW / 8;
  localparam int unsigned HashPartBytes = 16;
  localparam int unsigned HashParts = KeyBytes / HashPartBytes;
  localparam int unsigned XbarEntryBytes = 8;
  localparam int unsigned XbarEntries = KeyBytes / XbarEntryBytes;

  typedef logic [PhvByteW-1:0] lgs_phv_byte_t;

  localparam int unsigned LookupKeyBytes = ExactKeyBytes + TcamKeyBytes;

  // stage policy
  // reserved bits 95:83 of the entry are not kept
  typedef struct packed {
    logic                   tcam_off;
    logic                   exact_off;
    logic                   tcam_first;
    logic [ActionIdxW-1:0]  error_action;
    logic [ActionDataW-1:0] error_data;
    logic [ActionIdxW-1:0]  default_action;
    logic [ActionDataW-1:0] default_data;
  } lgs_stage_policy_t;

  // tcam entry, laid out as the CtrlTcamWrite operand
  typedef struct packed {
    logic                   valid;
    logic [ActionDataW-1:0] data;
    logic [ActionIdxW-1:0]  action;
    logic [TcamKeyW-1:0]    mask;
    logic [TcamKeyW-1:0]    value;
  } lgs_tcam_entry_t;

  // action word
  localparam int unsigned NumOps = 32;
  localparam int unsigned ActionWords = 256;
  localparam int unsigned ActionAddrW = $clog2(ActionWords);
  localparam int unsigned ActionChunks = 24;
  localparam int unsigned ActionWordW = ActionChunks * CfgDataW;
  localparam int unsigned ActionSegW = 256;
  localparam int unsigned ActionSegs = ActionWordW / ActionSegW;
  localparam int unsigned ActionSegCodeW = ActionSegW + lgs_secded_check_bits(ActionSegW);
  localparam int unsigned ActionCodeW = ActionSegs * ActionSegCodeW;
  localparam int unsigned ActionCopies = 3;
  localparam int unsigned CopyShadow = 0;
  localparam int unsigned CopyBank0 = 1;

  typedef enum logic [3:0] {
    AluNop = 4'd0,
    AluSet = 4'd1,
    AluAdd = 4'd2,
    AluSub = 4'd3,
    AluAnd = 4'd4,
    AluOr  = 4'd5,
    AluXor = 4'd6,
    AluNot = 4'd7,
    AluShl = 4'd8,
    AluShr = 4'd9,
    AluMin = 4'd10,
    AluMax = 4'd11
  } lgs_alu_op_e;

  typedef enum logic [2:0] {
    SrcContainer  = 3'd0,
    SrcActionData = 3'd1,
    SrcImmediate  = 3'd2,
    SrcHash0      = 3'd3,
    SrcHash1      = 3'd4
  } lgs_src_kind_e;

  typedef struct packed {
    logic [2:0]    reserved;
    logic [31:0]   src;
    lgs_src_kind_e src_kind;
    logic [4:0]    width_m1;
    logic [4:0]    lsb;
    lgs_cnt_id_t   dst;
    lgs_alu_op_e   opcode;
  } lgs_alu_slot_t;

  localparam int unsigned SrcShiftLsb = 8;

  typedef enum logic [1:0] {
    IdxHash0      = 2'd0,
    IdxHash1      = 2'd1,
    IdxContainer  = 2'd2,
    IdxActionData = 2'd3
  } lgs_index_kind_e;

  typedef struct packed {
    logic [4:0]      shift;
    lgs_cnt_id_t     cnt;
    lgs_index_kind_e kind;
  } lgs_index_sel_t;

  typedef struct packed {
    logic [4:0]     reserved;
    lgs_cnt_id_t    out_dst;
    logic           out_en;
    lgs_cnt_id_t    opnd1;
    lgs_cnt_id_t    opnd0;
    lgs_index_sel_t index;
    logic [1:0]     prog;
    logic           enable;
  } lgs_salu_ctl_t;

  typedef struct packed {
    logic [14:0]    reserved;
    lgs_cnt_id_t    color_dst;
    logic           color_en;
    lgs_cnt_id_t    color_src;
    lgs_index_sel_t mtr_index;
    logic           mtr_en;
    lgs_index_sel_t cnt_index;
    logic           cnt_en;
  } lgs_cntmtr_ctl_t;

  localparam int unsigned NumSalu = 2;

  typedef struct packed {
    logic [95:0]                 reserved;
    lgs_cntmtr_ctl_t             cntmtr;
    lgs_salu_ctl_t [NumSalu-1:0] salu;
    logic [NumHeaders-1:0]       hdr_clear;
    logic [NumHeaders-1:0]       hdr_set;
    lgs_alu_slot_t [NumOps-1:0]  ops;
  } lgs_action_word_t;

  // counters and meters
  localparam int unsigned CntIndexW = 10;
  localparam int unsigned MtrIndexW = 9;
  localparam int unsigned ColorW = 2;
  localparam int unsigned CntmtrOperandW = 129;

  // stateful requests formed from the action word
  typedef struct packed {
    logic             valid;
    logic [1:0]       prog;
    logic [15:0]      index;
    logic [1:0][31:0] opnd;
  } lgs_salu_req_t;

  typedef struct packed {
    logic                 valid;
    logic                 cnt_en;
    logic [CntIndexW-1:0] cnt_index;
    logic                 mtr_en;
    logic [MtrIndexW-1:0] mtr_index;
    logic [ColorW-1:0]    color_in;
  } lgs_cntmtr_req_t;

  // phv destinations of the stateful results, carried to the stage output
  typedef struct packed {
    logic [NumSalu-1:0]        salu_en;
    lgs_cnt_id_t [NumSalu-1:0] salu_dst;
    logic                      color_en;
    lgs_cnt_id_t               color_dst;
  } lgs_stateful_dest_t;

  // output register slices, each holding the same range of every container class
  localparam int unsigned OutSlices = 4;
  localparam int unsigned OutSliceW = $clog2(OutSlices);
  localparam int unsigned OutSliceCnts = NumW / OutSlices;

  typedef struct packed {
    logic [OutSliceCnts-1:0][31:0] w;
    logic [OutSliceCnts-1:0][15:0] h;
    logic [OutSliceCnts-1:0][7:0]  b;
  } lgs_phv_slice_t;

  // ecc event sources of one stage, each at most one event per cycle; the
  // highest source with a double-bit error gives the location of the cycle
  localparam int unsigned EccExactPorts = 8;
  localparam int unsigned EccSrcExact = 0;
  localparam int unsigned EccSrcAction = EccSrcExact + EccExactPorts;
  localparam int unsigned EccSrcSalu = EccSrcAction + ActionCopies;
  localparam int unsigned EccSrcCounter = EccSrcSalu + NumSalu;
  localparam int unsigned EccSrcMeter = EccSrcCounter + 1;
  localparam int unsigned EccSources = EccSrcMeter + 1;

  function automatic logic [31:0] lgs_index_source(
      lgs_index_kind_e kind, logic [4:0] shift, logic [31:0] hash0, logic [31:0] hash1,
      logic [31:0] cnt_value, logic [31:0] action_data);
    logic [31:0] value;
    unique case (kind)
      IdxHash0:     value = hash0;
      IdxHash1:     value = hash1;
      IdxContainer: value = cnt_value;
      default:      value = action_data;
    endcase
    return value >> shift;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
