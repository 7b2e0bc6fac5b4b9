`include "lgs_assert.svh"

module lgs_ctrl_stats
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input lgs_rx_drop_evt_t [  NumPorts-1:0] rx_drop_evt_i,
    input lgs_perr_evt_t                     perr_evt_i,
    input lgs_tx_drop_evt_t [  NumPorts-1:0] tx_drop_evt_i,
    input lgs_ecc_sum_t     [NUM_STAGES-1:0] ecc_sum_i,

    input  logic [AxilAddrW-1:0] wr_addr_i,
    output logic                 wr_hit_o,
    input  logic                 clear_i,

    input  logic                 rd_valid_i,
    input  logic [AxilAddrW-1:0] rd_addr_i,
    output logic                 rd_hit_o,
    output logic [AxilDataW-1:0] rd_data_o,

    output logic dbe_evt_o
);

  function automatic int unsigned word_offset(logic [AxilAddrW-1:0] addr);
    return (int'(addr) - int'(RegRxDropBase)) / 4;
  endfunction

  // counters are numbered by word offset from the rx drop base
  localparam int unsigned IdxRxDrop = 0;
  localparam int unsigned IdxPerr = word_offset(RegPerrBase);
  localparam int unsigned IdxTxDrop = word_offset(RegTxDropBase);
  localparam int unsigned IdxSbe = word_offset(RegEccSbe);
  localparam int unsigned IdxDbe = word_offset(RegEccDbe);
  localparam int unsigned IdxDbeLoc = word_offset(RegEccDbeLoc);
  localparam int unsigned NumCnt = IdxDbe + 1;
  localparam int unsigned CntIdxW = $clog2(IdxDbeLoc + 1);
  localparam int unsigned IncW = $clog2(NUM_STAGES * ((1 << EccCountW) - 1) + 1);
  localparam int unsigned CounterW = AxilDataW;
  localparam int unsigned WordAddrW = AxilAddrW - 2;

  typedef struct packed {
    logic          valid;
    logic [2:0]    rsvd_hi;
    logic [3:0]    stage;
    logic [4:0]    rsvd_lo;
    lgs_ecc_unit_e unit;
    logic [15:0]   index;
  } dbe_loc_t;

  logic [NumCnt-1:0][IncW-1:0] inc_d;
  logic [NumCnt-1:0][IncW-1:0] inc_q;
  logic [NumCnt-1:0][CounterW-1:0] cnt_q;
  logic [NumCnt-1:0] clear;
  logic dbe_any_q;
  dbe_loc_t loc_d;
  dbe_loc_t loc_q;
  dbe_loc_t loc_evt_q;
  logic unused_evt;

  logic wr_mapped;
  logic [CntIdxW-1:0] wr_idx;
  logic rd_mapped;
  logic [CntIdxW-1:0] rd_idx;

  function automatic logic idx_mapped(logic [WordAddrW-1:0] word);
    int unsigned offset;
    if (word < RegRxDropBase[AxilAddrW-1:2]) return 1'b0;
    offset = int'(word) - int'(RegRxDropBase[AxilAddrW-1:2]);
    if (offset > IdxDbeLoc) return 1'b0;
    return offset < IdxPerr + NumPerr || offset >= IdxTxDrop;
  endfunction

  function automatic logic [CntIdxW-1:0] idx_of(logic [CntIdxW-1:0] word);
    return word - RegRxDropBase[2+:CntIdxW];
  endfunction

  // the policy and address alignment do not matter for counting
  assign unused_evt = ^{perr_evt_i.policy, wr_addr_i[1:0], rd_addr_i[1:0]};

  // event increments
  always_comb begin
    inc_d = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (rx_drop_evt_i[p].valid) begin
        inc_d[IdxRxDrop+p*NumRxDrop+int'(rx_drop_evt_i[p].reason)] = IncW'(1);
      end
      if (tx_drop_evt_i[p].valid) begin
        inc_d[IdxTxDrop+p*NumTxDrop+int'(tx_drop_evt_i[p].reason[0])] = IncW'(1);
      end
    end
    if (perr_evt_i.valid && perr_evt_i.perr != PerrNone) begin
      inc_d[IdxPerr+int'(perr_evt_i.perr)] = IncW'(1);
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      inc_d[IdxSbe] = inc_d[IdxSbe] + IncW'(ecc_sum_i[s].sbe);
      inc_d[IdxDbe] = inc_d[IdxDbe] + IncW'(ecc_sum_i[s].dbe);
    end
  end

  // last double-bit error, highest stage wins within a cycle
  always_comb begin
    loc_d = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (ecc_sum_i[s].dbe_valid) begin
        loc_d.valid = 1'b1;
        loc_d.stage = 4'(s);
        loc_d.unit  = ecc_sum_i[s].dbe_unit;
        loc_d.index = ecc_sum_i[s].dbe_index;
      end
    end
  end

  assign wr_mapped = idx_mapped(wr_addr_i[AxilAddrW-1:2]);
  assign wr_idx = idx_of(wr_addr_i[2+:CntIdxW]);
  assign wr_hit_o = wr_mapped;

  always_comb begin
    clear = '0;
    if (clear_i && wr_mapped && int'(wr_idx) < NumCnt) begin
      clear[wr_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
      dbe_any_q <= 1'b0;
      loc_evt_q <= '0;
    end else begin
      inc_q <= inc_d;
      dbe_any_q <= loc_d.valid;
      loc_evt_q <= loc_d;
    end
  end

  // saturating counters, a clear keeps an event of the same cycle
  for (genvar i = 0; i < NumCnt; i++) begin : g_cnt
    logic [CounterW:0] sum;
    assign sum = {1'b0, cnt_q[i]} + (CounterW + 1)'(inc_q[i]);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[i] <= '0;
      end else if (clear[i]) begin
        cnt_q[i] <= CounterW'(inc_q[i]);
      end else if (sum[CounterW]) begin
        cnt_q[i] <= '1;
      end else begin
        cnt_q[i] <= sum[CounterW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_q <= '0;
    end else if (loc_evt_q.valid) begin
      loc_q <= loc_evt_q;
    end
  end

  assign dbe_evt_o = dbe_any_q;

  // read port
  assign rd_mapped = idx_mapped(rd_addr_i[AxilAddrW-1:2]);
  assign rd_idx = idx_of(rd_addr_i[2+:CntIdxW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hit_o  <= 1'b0;
      rd_data_o <= '0;
    end else if (rd_valid_i) begin
      rd_hit_o <= rd_mapped;
      if (!rd_mapped) begin
        rd_data_o <= '0;
      end else if (int'(rd_idx) == IdxDbeLoc) begin
        rd_data_o <= loc_q;
      end else if (int'(rd_idx) < NumCnt) begin
        rd_data_o <= cnt_q[rd_idx];
      end else begin
        rd_data_o <= '0;
      end
    end
  end

  `LGS_ASSERT_INIT(LocFits_A, $bits(dbe_loc_t) == AxilDataW)
  `LGS_ASSERT_INIT(PerrFits_A, IdxPerr + NumPerr <= IdxTxDrop)
  `LGS_ASSERT_INIT(StageFits_A, NUM_STAGES <= (1 << $bits(loc_d.stage)))
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_ecc_chk
    `LGS_ASSERT(EccLocValid_A, ecc_sum_i[s].dbe_valid == (ecc_sum_i[s].dbe != '0), clk_i, !rst_ni)
  end
  for (genvar p = 0; p < NumPorts; p++) begin : g_evt_chk
    `LGS_ASSERT_NEVER(TxReasonRange_A,
                      tx_drop_evt_i[p].valid && int'(tx_drop_evt_i[p].reason) >= NumTxDrop, clk_i,
                      !rst_ni)
  end

endmodule
