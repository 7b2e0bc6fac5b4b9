`include "lgs_assert.svh"

module lgs_cntmtr_mtr
  import lgs_pkg::*;
  import lgs_cntmtr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 sweep_i,
    input logic [MtrIndexW-1:0] sweep_index_i,

    input logic                         op_valid_i,
    input lgs_mtr_op_e                  op_i,
    input logic         [MtrIndexW-1:0] index_i,
    input logic         [CntBytesW-1:0] bytes_i,
    input logic         [          1:0] color_in_i,
    input logic         [    TimeW-1:0] time_i,
    input lgs_mtr_cfg_t                 cfg_i,

    output logic                     res_valid_o,
    output lgs_mtr_op_e              res_op_o,
    output lgs_color_e               res_color_o,
    output logic         [1:0][31:0] res_levels_o,
    output logic                     res_dbe_o,
    output lgs_ecc_evt_t             evt_o
);

  localparam int unsigned HistoryDepth = 3;

  typedef struct packed {
    logic                 valid;
    lgs_mtr_op_e          op;
    logic [MtrIndexW-1:0] index;
    logic [TimeW-1:0]     time_stamp;
    logic [CntBytesW-1:0] bytes;
    logic [1:0]           color_in;
    lgs_mtr_cfg_t         cfg;
    logic                 dbe;
    logic                 old_dbe;
  } ctx_t;

  typedef struct packed {
    logic [MtrBucketW-1:0] tp;
    logic [MtrBucketW-1:0] tc;
  } buckets_t;

  typedef struct packed {
    logic                 valid;
    logic [MtrIndexW-1:0] index;
    buckets_t             buckets;
  } bucket_rec_t;

  typedef struct packed {
    logic [MtrBucketW-1:0] cap;
    logic [MtrBucketW-1:0] cap_less_cost;
    logic                  cap_covers_cost;
  } limit_t;

  function automatic logic [MtrBucketW-1:0] to_units(logic [31:0] bytes);
    return {bytes, MtrFracW'(0)};
  endfunction

  function automatic limit_t limit(logic [31:0] size, logic [MtrBucketW-1:0] cost);
    limit_t lim;
    lim.cap             = to_units(size);
    lim.cap_less_cost   = lim.cap - cost;
    lim.cap_covers_cost = lim.cap >= cost;
    return lim;
  endfunction

  // m0: request and ram read
  ctx_t                           m0_ctx;
  ctx_t                           m1_q;
  logic           [ MtrCodeW-1:0] ram_rdata;
  logic           [ MtrCodeW-1:0] ram_wdata;
  logic                           ram_we;
  logic           [MtrIndexW-1:0] ram_waddr;
  lgs_mtr_state_t                 ram_wstate;

  // reads and scrubs refill with a zero-length packet
  always_comb begin
    m0_ctx            = '0;
    m0_ctx.valid      = op_valid_i;
    m0_ctx.op         = op_i;
    m0_ctx.index      = index_i;
    m0_ctx.time_stamp = time_i;
    m0_ctx.cfg        = cfg_i;
    if (op_i == MtrOpPkt) begin
      m0_ctx.bytes    = bytes_i;
      m0_ctx.color_in = color_in_i;
    end
  end

  lgs_ram_1r1w #(
      .WIDTH(MtrCodeW),
      .DEPTH(NumMeters)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (op_valid_i),
      .raddr_i(index_i),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // m1: decode, forward configuration and time from m3 to h1
  lgs_mtr_state_t             ram_state;
  logic                       ram_sbe;
  logic                       ram_dbe;
  ctx_t                       m2_q;
  ctx_t                       m3_q;
  ctx_t                       m4_q;
  ctx_t                       m5_q;
  lgs_mtr_cfg_t               m1_cfg;
  logic           [TimeW-1:0] m1_last;
  logic                       m1_dbe;
  logic                       m1_from_ram;
  lgs_mtr_cfg_t               m2_cfg_q;
  logic           [TimeW-1:0] m2_last_q;
  logic                       m2_dbe_q;
  logic                       m2_from_ram_q;
  logic                       m2_sbe_q;
  buckets_t                   m2_ram_buckets_q;
  logic                       m2_near_q;

  // h1 is read for configuration and time only
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                       h1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lgs_secded_dec #(
      .DATA_W(MtrStateW)
  ) u_dec (
      .code_i(ram_rdata),
      .data_o(ram_state),
      .sbe_o (ram_sbe),
      .dbe_o (ram_dbe)
  );

  always_comb begin
    m1_cfg      = ram_state.cfg;
    m1_last     = ram_state.last;
    m1_dbe      = ram_dbe;
    m1_from_ram = 1'b1;
    if (m3_q.valid && (m3_q.index == m1_q.index)) begin
      {m1_cfg, m1_last, m1_dbe, m1_from_ram} = {m3_q.cfg, m3_q.time_stamp, m3_q.dbe, 1'b0};
    end else if (m4_q.valid && (m4_q.index == m1_q.index)) begin
      {m1_cfg, m1_last, m1_dbe, m1_from_ram} = {m4_q.cfg, m4_q.time_stamp, m4_q.dbe, 1'b0};
    end else if (m5_q.valid && (m5_q.index == m1_q.index)) begin
      {m1_cfg, m1_last, m1_dbe, m1_from_ram} = {m5_q.cfg, m5_q.time_stamp, m5_q.dbe, 1'b0};
    end else if (h1_q.valid && (h1_q.index == m1_q.index)) begin
      {m1_cfg, m1_last, m1_dbe, m1_from_ram} = {h1_q.cfg, h1_q.time_stamp, h1_q.dbe, 1'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_q             <= '0;
      m2_q             <= '0;
      m2_cfg_q         <= '0;
      m2_last_q        <= '0;
      m2_dbe_q         <= 1'b0;
      m2_from_ram_q    <= 1'b0;
      m2_sbe_q         <= 1'b0;
      m2_ram_buckets_q <= '0;
      m2_near_q        <= 1'b0;
    end else begin
      m1_q             <= m0_ctx;
      m2_q             <= m1_q;
      m2_cfg_q         <= m1_cfg;
      m2_last_q        <= m1_last;
      m2_dbe_q         <= m1_dbe;
      m2_from_ram_q    <= m1_from_ram;
      m2_sbe_q         <= ram_sbe;
      m2_ram_buckets_q <= '{tp: ram_state.tp, tc: ram_state.tc};
      m2_near_q        <= m2_q.valid && (m2_q.index == m1_q.index);
    end
  end

  // m2: old configuration and the state this op leaves, refill products start
  lgs_mtr_cfg_t                m2_old_cfg;
  logic         [   TimeW-1:0] m2_old_last;
  logic                        m2_old_dbe;
  logic                        m2_sbe;
  ctx_t                        m2_out;
  logic                        m3_from_ram_q;
  buckets_t                    m3_ram_buckets_q;
  lgs_ecc_evt_t                evt_q;
  logic         [MtrBucketW:0] product_c;
  logic         [MtrBucketW:0] product_p;

  always_comb begin
    {m2_old_cfg, m2_old_last, m2_old_dbe} = {m2_cfg_q, m2_last_q, m2_dbe_q};
    if (m2_near_q) begin
      {m2_old_cfg, m2_old_last, m2_old_dbe} = {m3_q.cfg, m3_q.time_stamp, m3_q.dbe};
    end
  end

  assign m2_sbe = m2_from_ram_q && !m2_near_q && m2_sbe_q;

  always_comb begin
    m2_out = m2_q;
    m2_out.old_dbe = m2_old_dbe;
    if (m2_q.op == MtrOpCfg) begin
      m2_out.dbe = 1'b0;
    end else begin
      m2_out.cfg = m2_old_cfg;
      m2_out.dbe = m2_old_dbe;
    end
  end

  lgs_cntmtr_mul u_mul_c (
      .clk_i    (clk_i),
      .time_i   (m2_q.time_stamp),
      .last_i   (m2_old_last),
      .rate_i   (m2_old_cfg.cir),
      .product_o(product_c)
  );

  lgs_cntmtr_mul u_mul_p (
      .clk_i    (clk_i),
      .time_i   (m2_q.time_stamp),
      .last_i   (m2_old_last),
      .rate_i   (m2_old_cfg.pir),
      .product_o(product_p)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m3_q             <= '0;
      m3_from_ram_q    <= 1'b0;
      m3_ram_buckets_q <= '0;
      evt_q            <= '0;
    end else begin
      m3_q             <= m2_out;
      m3_from_ram_q    <= m2_from_ram_q && !m2_near_q;
      m3_ram_buckets_q <= m2_ram_buckets_q;
      evt_q.valid      <= m2_q.valid && (m2_sbe || m2_old_dbe);
      evt_q.dbe        <= m2_old_dbe;
      evt_q.unit       <= EccMeter;
      evt_q.index      <= 16'(m2_q.index);
    end
  end

  // m3: bucket limits and far forwarding of the buckets
  bucket_rec_t                    m5_rec_q;
  bucket_rec_t [HistoryDepth-1:0] hist_q;
  logic        [  MtrBucketW-1:0] m3_cost;
  logic        [  HistoryDepth:0] m3_far_hit;
  buckets_t                       m3_base;
  buckets_t                       m4_base_q;
  logic                           m4_near_q;
  limit_t                         m4_limit_c_q;
  limit_t                         m4_limit_p_q;
  logic        [  MtrBucketW-1:0] m4_cost_q;

  assign m3_cost = to_units(32'(m3_q.bytes));

  assign m3_far_hit[0] = m5_rec_q.valid && (m5_rec_q.index == m3_q.index);
  for (genvar h = 0; h < HistoryDepth; h++) begin : g_far_hit
    assign m3_far_hit[h+1] = hist_q[h].valid && (hist_q[h].index == m3_q.index);
  end

  always_comb begin
    m3_base = m3_ram_buckets_q;
    if (!m3_from_ram_q) begin
      m3_base = '0;
      for (int h = HistoryDepth - 1; h >= 0; h--) begin
        if (m3_far_hit[h+1]) begin
          m3_base = hist_q[h].buckets;
        end
      end
      if (m3_far_hit[0]) begin
        m3_base = m5_rec_q.buckets;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m4_q         <= '0;
      m4_base_q    <= '0;
      m4_near_q    <= 1'b0;
      m4_limit_c_q <= '0;
      m4_limit_p_q <= '0;
      m4_cost_q    <= '0;
    end else begin
      m4_q         <= m3_q;
      m4_base_q    <= m3_base;
      m4_near_q    <= m4_q.valid && (m4_q.index == m3_q.index);
      m4_limit_c_q <= limit(m3_q.cfg.cbs, m3_cost);
      m4_limit_p_q <= limit(m3_q.cfg.pbs, m3_cost);
      m4_cost_q    <= m3_cost;
    end
  end

  // m4: bucket loop
  buckets_t                    m4_old;
  logic       [MtrBucketW-1:0] refilled_c;
  logic       [MtrBucketW-1:0] refilled_p;
  logic       [MtrBucketW-1:0] after_c;
  logic       [MtrBucketW-1:0] after_p;
  logic                        enough_c;
  logic                        enough_p;
  logic                        red_in;
  logic                        yellow_in;
  buckets_t                    m4_new;
  lgs_color_e                  m4_color;

  assign m4_old = m4_near_q ? m5_rec_q.buckets : m4_base_q;

  lgs_cntmtr_bucket u_bucket_c (
      .level_i          (m4_old.tc),
      .product_i        (product_c),
      .cap_i            (m4_limit_c_q.cap),
      .cost_i           (m4_cost_q),
      .cap_less_cost_i  (m4_limit_c_q.cap_less_cost),
      .cap_covers_cost_i(m4_limit_c_q.cap_covers_cost),
      .refilled_o       (refilled_c),
      .after_o          (after_c),
      .enough_o         (enough_c)
  );

  lgs_cntmtr_bucket u_bucket_p (
      .level_i          (m4_old.tp),
      .product_i        (product_p),
      .cap_i            (m4_limit_p_q.cap),
      .cost_i           (m4_cost_q),
      .cap_less_cost_i  (m4_limit_p_q.cap_less_cost),
      .cap_covers_cost_i(m4_limit_p_q.cap_covers_cost),
      .refilled_o       (refilled_p),
      .after_o          (after_p),
      .enough_o         (enough_p)
  );

  assign red_in    = m4_q.cfg.aware && m4_q.color_in[1];
  assign yellow_in = m4_q.cfg.aware && (m4_q.color_in == 2'(ColorYellow));

  always_comb begin
    m4_color = ColorGreen;
    m4_new   = '{tp: after_p, tc: after_c};
    if (m4_q.op == MtrOpCfg) begin
      m4_new = '{tp: m4_limit_p_q.cap, tc: m4_limit_c_q.cap};
    end else if (m4_q.dbe) begin
      m4_color = ColorRed;
      m4_new   = m4_old;
    end else if (red_in || !enough_p) begin
      m4_color = ColorRed;
      m4_new   = '{tp: refilled_p, tc: refilled_c};
    end else if (yellow_in || !enough_c) begin
      m4_color = ColorYellow;
      m4_new   = '{tp: after_p, tc: refilled_c};
    end
  end

  // m5: write-back and results
  lgs_color_e m5_color_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m5_q       <= '0;
      h1_q       <= '0;
      m5_rec_q   <= '0;
      hist_q     <= '0;
      m5_color_q <= ColorGreen;
    end else begin
      m5_q       <= m4_q;
      h1_q       <= m5_q;
      m5_rec_q   <= '{valid: m4_q.valid, index: m4_q.index, buckets: m4_new};
      hist_q     <= {hist_q[HistoryDepth-2:0], m5_rec_q};
      m5_color_q <= m4_color;
    end
  end

  assign ram_wstate = '{
          last: m5_q.time_stamp,
          tp: m5_rec_q.buckets.tp,
          tc: m5_rec_q.buckets.tc,
          cfg: m5_q.cfg
      };
  assign ram_we = sweep_i || (m5_q.valid && !m5_q.dbe);
  assign ram_waddr = sweep_i ? sweep_index_i : m5_q.index;

  lgs_secded_enc #(
      .DATA_W(MtrStateW)
  ) u_enc (
      .data_i(sweep_i ? '0 : ram_wstate),
      .code_o(ram_wdata)
  );

  assign res_valid_o     = m5_q.valid;
  assign res_op_o        = m5_q.op;
  assign res_color_o     = m5_color_q;
  assign res_levels_o[0] = m5_rec_q.buckets.tc[MtrBucketW-1:MtrFracW];
  assign res_levels_o[1] = m5_rec_q.buckets.tp[MtrBucketW-1:MtrFracW];
  assign res_dbe_o       = m5_q.old_dbe;
  assign evt_o           = evt_q;

  // assertions
  `LGS_ASSERT_NEVER(OpDuringSweep_A, op_valid_i && sweep_i, clk_i, !rst_ni)
  `LGS_ASSERT(NearForward_A,
              m4_q.valid |-> m4_near_q == (m5_rec_q.valid && m5_rec_q.index == m4_q.index), clk_i,
              !rst_ni)
  `LGS_ASSERT(ConfigForward_A,
              m2_q.valid |-> m2_near_q == (m3_q.valid && m3_q.index == m2_q.index), clk_i, !rst_ni)
  `LGS_ASSERT(
      SourcesAgree_A,
      m3_q.valid && m3_from_ram_q |-> m3_far_hit == '0 && !(m4_q.valid && m4_q.index == m3_q.index),
      clk_i, !rst_ni)
  `LGS_ASSERT(
      FarSourceExists_A,
      m3_q.valid && !m3_from_ram_q |-> m3_far_hit != '0 || (m4_q.valid && m4_q.index == m3_q.index),
      clk_i, !rst_ni)
  `LGS_COVER(BucketNear_C, m4_q.valid && m4_q.op == MtrOpPkt && m4_near_q, clk_i, !rst_ni)
  `LGS_COVER(BucketFar_C, m3_q.valid && m3_far_hit[HistoryDepth], clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(WriteAfterDbe_A, ram_we && !sweep_i && m5_q.dbe, clk_i, !rst_ni)

endmodule
