`include "lgs_assert.svh"

module lgs_parse_fetch
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             admit_valid_i,
    input  logic               [     TagW-1:0]               admit_tag_i,
    input  logic               [    PortW-1:0]               admit_port_i,
    input  logic               [FrameLenW-1:0]               admit_len_i,
    input  logic               [ BufAddrW-1:0]               admit_ptr_i,
    output logic               [ NumPorts-1:0]               fetch_req_o,
    output logic               [ NumPorts-1:0][BufAddrW-1:0] fetch_addr_o,
    input  logic               [ NumPorts-1:0][BufBanks-1:0] fetch_allow_i,
    input  logic               [ NumPorts-1:0]               fetch_rvalid_i,
    input  logic               [ NumPorts-1:0][BufWordW-1:0] fetch_rdata_i,
    output lgs_parse_win_ann_t [ NumPorts-1:0]               win_ann_o,
    output lgs_parse_win_wr_t  [ NumPorts-1:0]               win_wr_o
);

  // the buffer answers a granted read two cycles later
  localparam int unsigned FetchLatency = 2;

  typedef struct packed {
    logic [TagW-1:0]     ctx;
    logic [BufAddrW-1:0] ptr;
    logic [WordIdxW-1:0] last;
  } job_t;

  typedef struct packed {
    logic                valid;
    logic [TagW-1:0]     ctx;
    logic [BufAddrW-1:0] addr;
    logic [WordIdxW-1:0] word;
    logic [WordIdxW-1:0] last;
  } req_t;

  typedef struct packed {
    logic                valid;
    logic [TagW-1:0]     ctx;
    logic [WordIdxW-1:0] word;
  } pending_t;

  job_t               admit_job;
  logic [CursorW-1:0] admit_limit;

  always_comb begin
    admit_limit    = (admit_len_i > FrameLenW'(WindowBytes)) ? CursorW'(WindowBytes)
                                                             : CursorW'(admit_len_i);
    admit_job.ctx = admit_tag_i;
    admit_job.ptr = admit_ptr_i;
    admit_job.last = WordIdxW'((admit_limit - 1'b1) >> $clog2(BufWordBytes));
  end

  // the request of each port is a register. a job is loaded into it only when no other port
  // keeps or loads a request for the same engine, lower ports first, so an engine gets at
  // most one window word per cycle. an admission meets an empty job queue in the same cycle
  req_t [NumPorts-1:0] req_q;
  req_t [NumPorts-1:0] req_d;
  job_t [NumPorts-1:0] queued;
  job_t [NumPorts-1:0] head;
  logic [NumPorts-1:0] push;
  logic [NumPorts-1:0] empty;
  logic [NumPorts-1:0] taken;
  logic [NumPorts-1:0] keep;
  logic [NumPorts-1:0] load;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      push[p]  = admit_valid_i && (admit_port_i == PortW'(p));
      head[p]  = empty[p] ? admit_job : queued[p];
      taken[p] = req_q[p].valid && fetch_allow_i[p][req_q[p].addr[0]];
      keep[p]  = req_q[p].valid && !(taken[p] && (req_q[p].word == req_q[p].last));
    end
    for (int p = 0; p < NumPorts; p++) begin
      load[p] = !keep[p] && (!empty[p] || push[p]);
      for (int q = 0; q < NumPorts; q++) begin
        if ((q != p) && keep[q] && (req_q[q].ctx[TagW-1:LocalW] == head[p].ctx[TagW-1:LocalW]))
        begin
          load[p] = 1'b0;
        end
      end
      for (int q = 0; q < p; q++) begin
        if (load[q] && (head[q].ctx[TagW-1:LocalW] == head[p].ctx[TagW-1:LocalW])) begin
          load[p] = 1'b0;
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      req_d[p] = req_q[p];
      if (load[p]) begin
        req_d[p].valid = 1'b1;
        req_d[p].ctx   = head[p].ctx;
        req_d[p].addr  = head[p].ptr;
        req_d[p].word  = '0;
        req_d[p].last  = head[p].last;
      end else if (!keep[p]) begin
        req_d[p].valid = 1'b0;
      end else if (taken[p]) begin
        req_d[p].addr = req_q[p].addr + 1'b1;
        req_d[p].word = req_q[p].word + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_d;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic                        full;
    pending_t [FetchLatency-1:0] pending_q;

    // the job count is not needed, the overflow assertion covers the bound
    /* verilator lint_off PINCONNECTEMPTY */
    lgs_fifo #(
        .WIDTH($bits(job_t)),
        .DEPTH(NumCtx)
    ) u_jobs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[p] && !(load[p] && empty[p])),
        .wdata_i(admit_job),
        .full_o (full),
        .pop_i  (load[p] && !empty[p]),
        .rdata_o(queued[p]),
        .empty_o(empty[p]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign fetch_req_o[p]  = req_q[p].valid;
    assign fetch_addr_o[p] = req_q[p].addr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
      end else begin
        pending_q[0].valid <= taken[p];
        pending_q[0].ctx   <= req_q[p].ctx;
        pending_q[0].word  <= req_q[p].word;
        for (int s = 1; s < FetchLatency; s++) begin
          pending_q[s] <= pending_q[s-1];
        end
      end
    end

    // words that arrive in the next cycle, and the read data into the window
    assign win_ann_o[p].valid = pending_q[FetchLatency-2].valid;
    assign win_ann_o[p].ctx = pending_q[FetchLatency-2].ctx;

    assign win_wr_o[p].valid = fetch_rvalid_i[p];
    assign win_wr_o[p].ctx = pending_q[FetchLatency-1].ctx;
    assign win_wr_o[p].word = pending_q[FetchLatency-1].word;
    assign win_wr_o[p].data = fetch_rdata_i[p];

    `LGS_ASSERT_NEVER(JobOverflow_A, push[p] && full, clk_i, !rst_ni)
    `LGS_ASSERT(ReadMatchesGrant_A, fetch_rvalid_i[p] == pending_q[FetchLatency-1].valid, clk_i,
                !rst_ni)
    `LGS_ASSERT(RequestHeld_A,
                fetch_req_o[p] && !taken[p] |=> fetch_req_o[p] && $stable(fetch_addr_o[p]), clk_i,
                !rst_ni)

    for (genvar q = p + 1; q < NumPorts; q++) begin : g_pair
      `LGS_ASSERT_NEVER(OneRequestPerEngine_A,
                        fetch_req_o[p] && fetch_req_o[q] &&
                        (req_q[p].ctx[TagW-1:LocalW] == req_q[q].ctx[TagW-1:LocalW]),
                        clk_i, !rst_ni)
    end
  end

endmodule
