package lgs_parse_pkg;

  import lgs_pkg::*;

  // contexts and step slots
  localparam int unsigned CtxPerEngine = 8;
  localparam int unsigned StepSlots = 3;
  localparam int unsigned EngineLoadMax = 2 * StepSlots;
  localparam int unsigned YieldSteps = 8;
  localparam int unsigned LateSteps = YieldSteps - 2;
  localparam int unsigned NumCtx = NumEngines * CtxPerEngine;
  localparam int unsigned LocalW = $clog2(CtxPerEngine);
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned TagW = EngineW + LocalW;
  localparam int unsigned CtxCountW = $clog2(NumCtx + 1);
  localparam int unsigned LocalCountW = $clog2(CtxPerEngine + 1);
  localparam int unsigned LoadW = $clog2(EngineLoadMax + 1);
  localparam int unsigned SeqW = 8;

  // reorder store, one per port, addressed by the low bits of the sequence number
  localparam int unsigned ReorderDepth = 64;
  localparam int unsigned ReorderAddrW = $clog2(ReorderDepth);
  localparam int unsigned InFlightW = $clog2(ReorderDepth + 1);

  // step slots of all engines and the share of one port
  localparam int unsigned NumStepSlots = NumEngines * StepSlots;
  // an eight-step port at line rate holds six slots, and one more as a frame starts before
  // another ends, so the share leaves it two over the even split
  localparam int unsigned PortStepShare = NumStepSlots / NumPorts + 2;
  localparam int unsigned SlotCountW = $clog2(NumStepSlots + 1);
  localparam int unsigned EngineSlotW = $clog2(StepSlots + 1);
  localparam int unsigned CreditW = $clog2(LaneCreditsMax + 1);

  // window and positions
  localparam int unsigned WindowWords = WindowBytes / BufWordBytes;
  localparam int unsigned WordIdxW = $clog2(WindowWords);
  localparam int unsigned WordCountW = $clog2(WindowWords + 1);
  localparam int unsigned CursorW = 9;
  localparam int unsigned PosW = 10;
  localparam int unsigned StepW = $clog2(ParseBudget + 1);
  localparam int unsigned ShiftW = 20;
  localparam int unsigned LenFieldW = 16;

  // context store slices, byte lanes of every window word and bytes of the phv image (w, h,
  // then b containers)
  localparam int unsigned CtxWinLanes = 32;
  localparam int unsigned CtxWinSlices = BufWordBytes / CtxWinLanes;
  localparam int unsigned CtxPhvBytes = ImageBytes + 2 * NumH + NumB;
  localparam int unsigned CtxPhvSliceBytes = 32;
  localparam int unsigned CtxPhvSlices = CtxPhvBytes / CtxPhvSliceBytes;

  // entry actions
  localparam int unsigned NumFieldExtracts = 4;
  localparam int unsigned NumMarks = 2;
  localparam int unsigned NumStacks = 4;
  localparam int unsigned StackIdW = $clog2(NumStacks);
  localparam int unsigned DepthW = 4;
  localparam int unsigned RunMaxBytes = 64;
  localparam int unsigned RunLenW = 7;
  localparam int unsigned DstW = 12;
  localparam int unsigned LookaheadW = 32;
  localparam int unsigned KeyW = ParseStateW + LookaheadW;
  localparam int unsigned EntryIdxW = $clog2(ParseTcamEntries);
  localparam int unsigned BlockEntries = 16;
  localparam int unsigned NumBlocks = ParseTcamEntries / BlockEntries;
  localparam int unsigned BlockW = $clog2(NumBlocks);
  localparam int unsigned EntryChunks = 3;
  localparam int unsigned EntryW = EntryChunks * CfgDataW;
  localparam int unsigned NumStates = 1 << ParseStateW;
  localparam int unsigned ShareW = 6;
  localparam int unsigned ShareReset = NumCtx / 2;
  localparam int unsigned CsumRawW = 20;
  localparam int unsigned CsumLevelW = $clog2(CsumLevels);

  // address bytes from the cursor, read as one span from the source address on
  localparam int unsigned CsumIpv6Off = 8;
  localparam int unsigned CsumIpv4Off = 12;
  localparam int unsigned CsumAddrBytes = 32;
  localparam int unsigned CsumAddrWords = CsumAddrBytes / 2;
  localparam int unsigned CsumIpv4Words = 4;
  localparam int unsigned CsumPairs = CsumAddrWords / 2;

  // bytes a checksum role needs inside the limit
  localparam int unsigned CsumIpv4Span = 20;
  localparam int unsigned CsumIpv6Span = 40;
  localparam int unsigned CsumL4Span = 4;

  typedef enum logic [2:0] {
    CsumNone = 3'd0,
    CsumIpv4 = 3'd1,
    CsumIpv6 = 3'd2,
    CsumTcp  = 3'd3,
    CsumUdp  = 3'd4
  } lgs_csum_role_e;

  typedef enum logic [1:0] {
    FieldSize1 = 2'd0,
    FieldSize2 = 2'd1,
    FieldSize4 = 2'd2,
    FieldSize4Alt = 2'd3
  } lgs_field_size_e;

  typedef struct packed {
    logic            en;
    logic [7:0]      off;
    lgs_field_size_e size;
    lgs_cnt_id_t     dst;
  } lgs_field_extract_t;

  typedef struct packed {
    logic              en;
    logic [HdrIdW-1:0] id;
  } lgs_hdr_mark_t;

  typedef struct packed {
    logic [5:0]                                reserved;
    lgs_field_extract_t [NumFieldExtracts-1:0] fx;
    lgs_hdr_mark_t [NumMarks-1:0]              mark;
    logic [2:0]                                csum;
    logic [DepthW-1:0]                         stack_max;
    logic [7:0]                                stack_stride;
    logic [StackIdW-1:0]                       stack_id;
    logic                                      stack_en;
    logic [7:0]                                run_dst;
    logic [RunLenW-1:0]                        run_len;
    logic [7:0]                                run_off;
    logic [7:0]                                lc_add;
    logic [7:0]                                lc_off;
    logic                                      lc_en;
    logic [7:0]                                len_min;
    logic [1:0]                                len_scale;
    logic [3:0]                                len_width_m1;
    logic [4:0]                                len_pos;
    logic [7:0]                                shift;
    logic                                      shift_len;
    logic [7:0]                                next_off1;
    logic [7:0]                                next_off0;
    logic [ParseStateW-1:0]                    next_state;
    logic                                      accept;
    logic [LookaheadW-1:0]                     mask_la;
    logic [LookaheadW-1:0]                     value_la;
    logic [ParseStateW-1:0]                    mask_state;
    logic [ParseStateW-1:0]                    value_state;
    logic                                      valid;
  } lgs_parse_entry_t;

  typedef struct packed {
    logic [7:0]             off1;
    logic [7:0]             off0;
    logic [ParseStateW-1:0] state;
  } lgs_parse_init_t;

  typedef struct packed {
    logic [NumPorts-1:0][ShareW-1:0] share;
    lgs_parse_init_t                 init;
  } lgs_parse_global_t;

  // admission record handed to an engine
  typedef struct packed {
    logic [PortW-1:0]     port;
    logic [SeqW-1:0]      seq;
    logic                 epoch;
    logic [TimeW-1:0]     ts_ingress;
    logic [FrameLenW-1:0] len;
    logic [BufAddrW-1:0]  ptr;
  } lgs_parse_admit_t;

  // window word from the fetch unit
  typedef struct packed {
    logic                valid;
    logic [TagW-1:0]     ctx;
    logic [WordIdxW-1:0] word;
    logic [BufWordW-1:0] data;
  } lgs_parse_win_wr_t;

  // window word that arrives in the next cycle
  typedef struct packed {
    logic            valid;
    logic [TagW-1:0] ctx;
  } lgs_parse_win_ann_t;

  // finished context as seen by the output arbiter. csum[k].l4_sum holds the address sum of
  // level k here, and the output stage adds the region sum to it
  typedef struct packed {
    lgs_slot_kind_e        kind;
    logic                  epoch;
    logic [PortW-1:0]      port;
    lgs_policy_e           policy;
    logic [NumHeaders-1:0] hdr_valid;
    lgs_perr_e             perr;
    logic [8:0]            payload_off;
    logic [FrameLenW-1:0]  frame_len;
    logic [BufAddrW-1:0]   buf_ptr;
    logic [TimeW-1:0]      ts_ingress;
    lgs_csum_info_t        csum;
    lgs_phv_t              phv;
  } lgs_parse_result_t;

  // finished frame that an engine offers to the reorder store of its port
  typedef struct packed {
    logic             valid;
    logic [PortW-1:0] port;
    logic [SeqW-1:0]  seq;
  } lgs_parse_offer_t;

  // access of one reorder store in the next cycle: a write from an engine or a release read
  typedef struct packed {
    logic                    req;
    logic                    we;
    logic [ReorderAddrW-1:0] addr;
    logic [EngineW-1:0]      engine;
  } lgs_parse_store_op_t;

  // entry fields that act on a step, as read out of the tcam for one engine
  typedef struct packed {
    logic [1:0]                                la_used;
    lgs_field_extract_t [NumFieldExtracts-1:0] fx;
    lgs_hdr_mark_t [NumMarks-1:0]              mark;
    logic [2:0]                                csum;
    logic [DepthW-1:0]                         stack_max;
    logic [7:0]                                stack_stride;
    logic [StackIdW-1:0]                       stack_id;
    logic                                      stack_en;
    logic [7:0]                                run_dst;
    logic [RunLenW-1:0]                        run_len;
    logic [7:0]                                run_off;
    logic [7:0]                                lc_add;
    logic [7:0]                                lc_off;
    logic                                      lc_en;
    logic [7:0]                                len_min;
    logic [1:0]                                len_scale;
    logic [3:0]                                len_width_m1;
    logic [4:0]                                len_pos;
    logic [7:0]                                shift;
    logic                                      shift_len;
    logic [7:0]                                next_off1;
    logic [7:0]                                next_off0;
    logic [ParseStateW-1:0]                    next_state;
    logic                                      accept;
  } lgs_parse_action_t;

  // static context registers that the step datapath reads
  typedef struct packed {
    logic                 ready;
    logic [PortW-1:0]     port;
    logic [SeqW-1:0]      seq;
    logic [CursorW-1:0]   limit;
    logic [FrameLenW-1:0] frame_len;
  } lgs_parse_ctx_view_t;

  // loop-carried state of one context, held by the step leaf
  typedef struct packed {
    logic [ParseStateW-1:0]           state;
    logic [CursorW-1:0]               cursor;
    logic [PosW-1:0]                  pos0;
    logic [PosW-1:0]                  pos1;
    logic [StepW-1:0]                 steps;
    logic [NumStacks-1:0][DepthW-1:0] depth;
    logic                             bank;
  } lgs_parse_loop_t;

  // key cycle result: the lookahead and the compare of every entry
  typedef struct packed {
    logic                        valid;
    logic [LocalW-1:0]           ctx;
    logic                        bank;
    logic [LookaheadW-1:0]       lookahead;
    logic                        trunc0;
    logic                        trunc1;
    logic [ParseTcamEntries-1:0] hits;
  } lgs_parse_key_t;

  // read cycle result: the first matching entry
  typedef struct packed {
    logic                  valid;
    logic [LocalW-1:0]     ctx;
    logic [LookaheadW-1:0] lookahead;
    logic                  trunc0;
    logic                  trunc1;
    logic                  hit;
    lgs_parse_action_t     action;
  } lgs_parse_read_t;

  // step leaving the use cycle, whose checks are completed in the first extract stage
  typedef struct packed {
    logic                                  valid;
    logic [LocalW-1:0]                     ctx;
    logic                                  last;
    logic                                  bank;
    lgs_perr_e                             perr;
    logic [ParseStateW-1:0]                state;
    logic [CursorW-1:0]                    cursor;
    logic [PosW:0]                         next_cursor;
    logic                                  shift_over;
    logic [CursorW-1:0]                    limit;
    logic                                  trunc0;
    logic                                  trunc1;
    logic [LenFieldW-1:0]                  field;
    logic [FrameLenW-1:0]                  frame_len;
    logic [DepthW-1:0]                     depth;
    logic [PosW-1:0]                       run_pos;
    logic [RunLenW-1:0]                    run_bytes;
    logic [NumFieldExtracts-1:0][PosW-1:0] fx_pos;
    logic [PosW-1:0]                       lc_pos;
    logic [7:0]                            addr_pos;
    lgs_parse_action_t                     action;
  } lgs_parse_step_t;

  // results of one step in compact form, placed into the phv at the context write
  typedef struct packed {
    logic                               valid;
    logic [LocalW-1:0]                  ctx;
    logic                               apply;
    logic                               last;
    lgs_perr_e                          perr;
    lgs_policy_e                        policy;
    logic [8:0]                         payload_off;
    logic [RunMaxBytes-1:0][7:0]        run_data;
    logic [RunLenW-1:0]                 run_bytes;
    logic [DstW-1:0]                    dst;
    logic [NumFieldExtracts-1:0]        fx_en;
    lgs_cnt_id_t [NumFieldExtracts-1:0] fx_dst;
    logic [NumFieldExtracts-1:0][31:0]  fx_value;
    logic [NumHeaders-1:0]              hdr_mask;
    lgs_csum_role_e                     csum_role;
    logic [7:0]                         csum_off;
    logic [CsumRawW-1:0]                csum_raw;
  } lgs_parse_apply_t;

  // step results that the context records beside the placed bytes
  typedef struct packed {
    logic                  valid;
    logic [LocalW-1:0]     ctx;
    logic                  apply;
    logic                  last;
    lgs_perr_e             perr;
    lgs_policy_e           policy;
    logic [8:0]            payload_off;
    logic [NumHeaders-1:0] hdr_mask;
    lgs_csum_role_e        csum_role;
    logic [7:0]            csum_off;
    logic [CsumRawW-1:0]   csum_raw;
  } lgs_parse_update_t;

  // byte and container writes of one step
  typedef struct packed {
    logic [ImageBytes-1:0]      img_en;
    logic [ImageBytes-1:0][7:0] img_data;
    logic [NumH-1:0]            h_en;
    logic [NumH-1:0][15:0]      h_data;
    logic [NumB-1:0]            b_en;
    logic [NumB-1:0][7:0]       b_data;
  } lgs_parse_write_t;

  function automatic logic [15:0] lgs_csum_fold(logic [CsumRawW-1:0] raw);
    logic [16:0] once;
    once = 17'(raw[15:0]) + 17'(raw[CsumRawW-1:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // result fields above the phv, which the output arbiter's metadata leaf takes
  typedef struct packed {
    lgs_slot_kind_e        kind;
    logic                  epoch;
    logic [PortW-1:0]      port;
    lgs_policy_e           policy;
    logic [NumHeaders-1:0] hdr_valid;
    lgs_perr_e             perr;
    logic [8:0]            payload_off;
    logic [FrameLenW-1:0]  frame_len;
    logic [BufAddrW-1:0]   buf_ptr;
    logic [TimeW-1:0]      ts_ingress;
    lgs_csum_info_t        csum;
  } lgs_parse_info_t;

  // result path slices, each a leaf of its own. 69 bits cut the result into 55 slices with
  // no padding, and a store slice of 128 bits fills exactly two 64-bit RAM macros
  localparam int unsigned ResultW = $bits(lgs_parse_result_t);
  localparam int unsigned FinishSliceW = 69;
  localparam int unsigned FinishSlices = (ResultW + FinishSliceW - 1) / FinishSliceW;
  localparam int unsigned ReorderSliceW = 128;
  localparam int unsigned ReorderSlices = (ResultW + ReorderSliceW - 1) / ReorderSliceW;
  localparam int unsigned ArbiterSliceW = 128;
  localparam int unsigned ArbiterSlices = (PhvW + ArbiterSliceW - 1) / ArbiterSliceW;

  // checksum unit leaves: the header id map and sent mask by image bytes, and the phv held
  // beside the region sums
  localparam int unsigned CsumSentBytes = 64;
  localparam int unsigned CsumSentSlices = ImageBytes / CsumSentBytes;
  localparam int unsigned CsumSentSliceW = $clog2(CsumSentSlices);
  localparam int unsigned CsumHoldW = 512;
  localparam int unsigned CsumHoldSlices = PhvW / CsumHoldW;

  // region sum request of one checksum level
  typedef struct packed {
    logic        valid;
    logic [7:0]  start;
    logic [7:0]  skip;
    logic [15:0] addr_sum;
  } lgs_csum_req_t;

endpackage
