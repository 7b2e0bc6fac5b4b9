package lgs_deparse_pkg;

  import lgs_pkg::*;

  localparam int unsigned BeatBytes = AxisDataW / 8;
  localparam int unsigned HdrLenW = $clog2(ImageBytes + 1);
  localparam int unsigned HdrRowW = ImageBytes * 8;
  localparam int unsigned ShiftW = $clog2(BeatBytes);
  localparam int unsigned HalvesW = FrameLenW - ShiftW + 1;
  localparam int unsigned WordCountW = 8;
  localparam int unsigned BeatCountW = FrameLenW - ShiftW + 1;
  localparam int unsigned HdrIdsPerEntry = CfgDataW / HdrIdW;
  localparam int unsigned HdrIdEntries = ImageBytes / HdrIdsPerEntry;
  // configuration banks, one per epoch bit
  localparam int unsigned CfgBanks = 2;

  // checksum steps on the image pipeline (ipv4 headers, inner l4, outer l4),
  // each starting on the image that the previous one writes in its last stage
  localparam int unsigned CsumIpStage = 1;
  localparam int unsigned CsumInnerStage = CsumIpStage + CsumRegionLatency + 1;
  localparam int unsigned CsumOuterStage = CsumInnerStage + CsumRegionLatency + 1;
  localparam int unsigned CsumDoneStage = CsumOuterStage + CsumRegionLatency + 1;
  localparam int unsigned CsumPosW = 9;

  // slot stages of the lane entry and the header row, which follows two
  // compaction steps on the finished image
  localparam int unsigned EntryStage = 4;
  localparam int unsigned RowStage = CsumDoneStage + 2;
  localparam int unsigned ShiftStage = CsumDoneStage - 3;
  // the addresses (up to 32 bytes) and an ipv4 header (up to 60 bytes) span at
  // most 31 words, which is what their sums fold the image down to
  localparam int unsigned CsumWindowWords = 32;

  typedef logic [ImageBytes-1:0][7:0] lgs_image_t;

  // a checksum result to be written into the image
  typedef struct packed {
    logic                en;
    logic [CsumPosW-1:0] pos;
    logic [15:0]         value;
  } lgs_csum_patch_t;

  // the l4 region sum asked of its own leaf
  typedef struct packed {
    logic       valid;
    logic [7:0] start;
    logic       skip_en;
    logic [7:0] skip;
  } lgs_region_req_t;

  // what an l4 checksum update needs besides the region sum
  typedef struct packed {
    logic                valid;
    logic [15:0]         pair;
    logic [15:0]         addr_sum;
    lgs_l4_kind_e        kind;
    logic                keep_zero;
    logic [CsumPosW-1:0] pos;
  } lgs_l4_part_t;

  typedef struct packed {
    logic [CfgDataW-12-1:0] reserved;
    logic [3:0]             cpu_queue;
    logic [7:0]             cpu_port;
  } lgs_deparse_global_t;

  typedef struct packed {logic [HdrIdsPerEntry-1:0][HdrIdW-1:0] hdr_id;} lgs_deparse_hdr_entry_t;

  // what the streamer needs of one frame
  typedef struct packed {
    logic                  discard;
    lgs_tx_drop_e          reason;
    lgs_tx_user_t          user;
    logic [BeatCountW-1:0] last_beat;
    logic [BeatCountW-1:0] first_payload_beat;
    logic [ShiftW:0]       last_bytes;
    logic [HdrLenW-1:0]    hdr_len;
    logic [ShiftW-1:0]     shift;
    logic                  has_payload;
    logic                  extra_half;
    logic [HalvesW-1:0]    halves;
    logic [BufAddrW:0]     free_blocks;
  } lgs_stream_info_t;

  // what the payload reader needs besides
  typedef struct packed {
    lgs_stream_info_t      info;
    logic [BufAddrW-1:0]   word_first;
    logic [WordCountW-1:0] word_count;
    logic                  first_skip;
    logic                  last_skip;
  } lgs_lane_entry_t;

  // the 16-bit value written big-endian at byte pos
  function automatic lgs_image_t put_word(lgs_image_t image, logic en, logic [CsumPosW-1:0] pos,
                                          logic [15:0] value);
    lgs_image_t out = image;
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      if (en && CsumPosW'(k) == pos) begin
        out[k] = value[15:8];
      end
      if (en && CsumPosW'(k) == pos + 1'b1) begin
        out[k] = value[7:0];
      end
    end
    return out;
  endfunction

  // rfc 1624 equation 3 with the udp rules
  function automatic lgs_csum_patch_t l4_patch(logic region_valid, logic [15:0] region_sum,
                                               lgs_l4_part_t part);
    lgs_csum_patch_t patch;
    logic [15:0] partial;
    logic [15:0] carry;
    logic [15:0] total;
    partial = part.pair ^ region_sum ^ part.addr_sum;
    carry = (part.pair & region_sum) | (part.pair & part.addr_sum) | (region_sum & part.addr_sum);
    total = ones_add(partial, {carry[14:0], carry[15]});
    patch.value = ~total;
    patch.en = region_valid && part.valid && (part.kind != L4None) && !part.keep_zero;
    patch.pos = part.pos;
    if (part.kind == L4Udp && patch.value == '0) begin
      patch.value = 16'hFFFF;
    end
    return patch;
  endfunction

  // payload halves a lane holds
  localparam int unsigned LaneHalves = 16;
  localparam int unsigned LaneHalfPtrW = $clog2(LaneHalves);
  localparam int unsigned LaneHalfCountW = LaneHalfPtrW + 1;
  // The port buffer refuses a payload read at most twice in a row, and at most
  // once when the read was expected, so after the first word a read is taken
  // at least every other cycle, which is the rate of the stream. Three halves
  // at hand then carry a frame over the read latency without a gap.
  localparam int unsigned LaneStartHalves = 3;

  // whether a lane sends a beat this cycle; the lane control and its beat
  // datapath each decide it from the same registers
  function automatic logic lane_send(
      logic active, logic discard, logic out_valid, logic tready, logic [BeatCountW-1:0] beat,
      logic [LaneHalfCountW-1:0] half_count, logic [HalvesW-1:0] halves, logic payload, logic last,
      logic extra_half);
    logic [1:0] need;
    logic       start_ok;
    need = !payload ? 2'd0 : (last && !extra_half) ? 2'd1 : 2'd2;
    start_ok = (beat != '0) || (half_count >= LaneHalfCountW'(LaneStartHalves))
               || (HalvesW'(half_count) >= halves);
    return active && !discard && (!out_valid || tready) && start_ok
           && (half_count >= LaneHalfCountW'(need));
  endfunction

  localparam int unsigned GroupBytes = 16;
  localparam int unsigned GroupCountW = $clog2(GroupBytes + 1);

  // one's-complement add with end-around carry
  function automatic logic [15:0] ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] pair;
    pair = {1'b0, a} + {1'b0, b};
    return pair[15:0] + 16'(pair[16]);
  endfunction

  // inclusive running count of set bits, as a log-depth scan
  function automatic logic [GroupBytes-1:0][GroupCountW-1:0] group_scan(
      logic [GroupBytes-1:0] bits);
    logic [$clog2(GroupBytes):0][GroupBytes-1:0][GroupCountW-1:0] level;
    for (int unsigned i = 0; i < GroupBytes; i++) begin
      level[0][i] = GroupCountW'(bits[i]);
    end
    for (int unsigned l = 0; l < $clog2(GroupBytes); l++) begin
      for (int unsigned i = 0; i < GroupBytes; i++) begin
        level[l+1][i] = level[l][i];
        if (i >= (1 << l)) begin
          level[l+1][i] = level[l][i] + level[l][i-(1<<l)];
        end
      end
    end
    return level[$clog2(GroupBytes)];
  endfunction

  // sum of the group counts as a balanced tree
  function automatic logic [HdrLenW-1:0] group_total(
      logic [ImageBytes/GroupBytes-1:0][GroupCountW-1:0] counts);
    localparam int unsigned N = ImageBytes / GroupBytes;
    logic [$clog2(N):0][N-1:0][HdrLenW-1:0] level;
    for (int unsigned i = 0; i < N; i++) begin
      level[0][i] = HdrLenW'(counts[i]);
    end
    for (int unsigned l = 0; l < $clog2(N); l++) begin
      for (int unsigned i = 0; i < (N >> (l + 1)); i++) begin
        level[l+1][i] = level[l][2*i] + level[l][2*i+1];
      end
      for (int unsigned i = (N >> (l + 1)); i < N; i++) begin
        level[l+1][i] = '0;
      end
    end
    return level[$clog2(N)][0];
  endfunction

endpackage
