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

  // checksum steps on the image pipeline (ipv4 headers, inner l4, outer l4),
  // each starting on the image that the previous one writes in its last stage
  localparam int unsigned CsumIpStage = 1;
  localparam int unsigned CsumInnerStage = CsumIpStage + CsumRegionLatency;
  localparam int unsigned CsumOuterStage = CsumInnerStage + CsumRegionLatency + 1;
  localparam int unsigned CsumDoneStage = CsumOuterStage + CsumRegionLatency + 1;
  localparam int unsigned CsumPosW = 9;
  // the addresses (up to 32 bytes) and an ipv4 header (up to 60 bytes) span at
  // most 31 words, which is what their sums fold the image down to
  localparam int unsigned CsumWindowWords = 32;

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
