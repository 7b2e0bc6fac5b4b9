`include "lgs_assert.svh"

module lgs_parse_fetch
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            admit_valid_i,
    input  logic              [     CtxW-1:0]               admit_ctx_i,
    input  logic              [    PortW-1:0]               admit_port_i,
    input  logic              [FrameLenW-1:0]               admit_len_i,
    input  logic              [ BufAddrW-1:0]               admit_ptr_i,
    output logic              [ NumPorts-1:0]               fetch_req_o,
    output logic              [ NumPorts-1:0][BufAddrW-1:0] fetch_addr_o,
    input  logic              [ NumPorts-1:0][BufBanks-1:0] fetch_allow_i,
    input  logic              [ NumPorts-1:0]               fetch_rvalid_i,
    input  logic              [ NumPorts-1:0][BufWordW-1:0] fetch_rdata_i,
    output lgs_parse_win_wr_t [ NumPorts-1:0]               win_wr_o
);

  localparam int unsigned FetchLatency = 2;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [BufAddrW-1:0] ptr;
    logic [WordIdxW-1:0] last;
  } job_t;

  typedef struct packed {
    logic                valid;
    logic [CtxW-1:0]     ctx;
    logic [WordIdxW-1:0] word;
  } pending_t;

  job_t admit_job;
  logic [CursorW-1:0] admit_limit;

  always_comb begin
    admit_limit   = (admit_len_i > FrameLenW'(WindowBytes)) ? CursorW'(WindowBytes)
                                                            : CursorW'(admit_len_i);
    admit_job.ctx = admit_ctx_i;
    admit_job.ptr = admit_ptr_i;
    admit_job.last = WordIdxW'((admit_limit - 1'b1) >> $clog2(BufWordBytes));
  end

  // a request is raised only when no other port has one for the same engine, lower ports
  // first, and held until taken, so an engine gets at most one window word per cycle
  logic [NumPorts-1:0]              want;
  logic [NumPorts-1:0]              held_q;
  logic [NumPorts-1:0][EngineW-1:0] target;
  logic [NumPorts-1:0]              raise;
  logic [NumPorts-1:0]              taken;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      raise[p] = want[p];
      for (int q = 0; q < NumPorts; q++) begin
        if ((q != p) && (target[q] == target[p]) && (held_q[q] || (q < p && want[q]))) begin
          raise[p] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= fetch_req_o & ~taken;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    job_t                        head;
    logic                        empty;
    logic                        full;
    logic                        push;
    logic                        pop;
    logic     [    WordIdxW-1:0] word_q;
    pending_t [FetchLatency-1:0] pending_q;

    assign push = admit_valid_i && (admit_port_i == PortW'(p));
    assign pop  = taken[p] && (word_q == head.last);

    // the job count is not needed, the overflow assertion covers the bound
    /* verilator lint_off PINCONNECTEMPTY */
    lgs_fifo #(
        .WIDTH($bits(job_t)),
        .DEPTH(NumCtx)
    ) u_jobs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push),
        .wdata_i(admit_job),
        .full_o (full),
        .pop_i  (pop),
        .rdata_o(head),
        .empty_o(empty),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // requests, held until the buffer allows their bank
    assign want[p]         = !empty && !held_q[p];
    assign target[p]       = head.ctx[CtxW-1:LocalW];
    assign fetch_req_o[p]  = held_q[p] || raise[p];
    assign fetch_addr_o[p] = head.ptr + BufAddrW'(word_q);
    assign taken[p]        = fetch_req_o[p] && fetch_allow_i[p][fetch_addr_o[p][0]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q    <= '0;
        pending_q <= '0;
      end else begin
        if (taken[p]) begin
          word_q <= pop ? '0 : word_q + 1'b1;
        end
        pending_q[0].valid <= taken[p];
        pending_q[0].ctx   <= head.ctx;
        pending_q[0].word  <= word_q;
        for (int s = 1; s < FetchLatency; s++) begin
          pending_q[s] <= pending_q[s-1];
        end
      end
    end

    // read data into the window
    assign win_wr_o[p].valid = fetch_rvalid_i[p];
    assign win_wr_o[p].ctx   = pending_q[FetchLatency-1].ctx;
    assign win_wr_o[p].word  = pending_q[FetchLatency-1].word;
    assign win_wr_o[p].data  = fetch_rdata_i[p];

    `LGS_ASSERT_NEVER(JobOverflow_A, push && full, clk_i, !rst_ni)
    `LGS_ASSERT(ReadMatchesGrant_A, fetch_rvalid_i[p] == pending_q[FetchLatency-1].valid, clk_i,
                !rst_ni)
    `LGS_ASSERT(RequestHeld_A,
                fetch_req_o[p] && !taken[p] |=> fetch_req_o[p] && $stable(fetch_addr_o[p]), clk_i,
                !rst_ni)

    for (genvar q = p + 1; q < NumPorts; q++) begin : g_pair
      `LGS_ASSERT_NEVER(OneRequestPerEngine_A,
                        fetch_req_o[p] && fetch_req_o[q] && (target[p] == target[q]), clk_i,
                        !rst_ni)
    end
  end

endmodule
