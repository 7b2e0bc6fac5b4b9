module lgs_parse_arbiter_prop
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter int unsigned WAIT_BOUND = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0]           admit_i,
    input logic [NumPorts-1:0][CtxW-1:0] admit_ctx_i,
    input logic [  NumCtx-1:0]           finish_i,

    input logic          ctrl_req_valid_i,
    input lgs_ctrl_req_t ctrl_req_i
);

  // contexts: a context is taken at admission with the next sequence number
  // of its port, finishes at any time and holds until the arbiter frees it.
  // every port may admit in the same cycle, which reaches deep states in
  // fewer steps than the dispatcher's one admission per cycle
  logic              [  NumCtx-1:0]            busy_q;
  logic              [  NumCtx-1:0]            done_q;
  logic              [  NumCtx-1:0][PortW-1:0] port_q;
  logic              [  NumCtx-1:0][ SeqW-1:0] seq_q;
  logic              [NumPorts-1:0][ SeqW-1:0] admit_seq_q;
  logic              [  NumCtx-1:0]            done;
  lgs_parse_result_t [  NumCtx-1:0]            result;
  logic              [  NumCtx-1:0]            free;
  logic                                        release_valid;
  logic              [   PortW-1:0]            release_port;
  logic                                        ctrl_req_ready;
  lgs_slot_t                                   slot;
  lgs_perr_evt_t                               perr_evt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      done_q      <= '0;
      port_q      <= '0;
      seq_q       <= '0;
      admit_seq_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (free[c]) begin
          busy_q[c] <= 1'b0;
          done_q[c] <= 1'b0;
        end else if (busy_q[c] && finish_i[c]) begin
          done_q[c] <= 1'b1;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (admit_i[p]) begin
          busy_q[admit_ctx_i[p]] <= 1'b1;
          port_q[admit_ctx_i[p]] <= PortW'(p);
          seq_q[admit_ctx_i[p]]  <= admit_seq_q[p];
          admit_seq_q[p]         <= admit_seq_q[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    result = '0;
    for (int c = 0; c < NumCtx; c++) begin
      done[c]        = busy_q[c] && done_q[c];
      result[c].port = port_q[c];
    end
  end

  lgs_parse_arbiter u_arbiter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .done_i          (done),
      .port_i          (port_q),
      .seq_i           (seq_q),
      .result_i        (result),
      .free_o          (free),
      .release_valid_o (release_valid),
      .release_port_o  (release_port),
      .ctrl_req_valid_i(ctrl_req_valid_i),
      .ctrl_req_i      (ctrl_req_i),
      .ctrl_req_ready_o(ctrl_req_ready),
      .slot_o          (slot),
      .perr_evt_o      (perr_evt)
  );

  lgs_parse_arbiter_sva #(
      .WAIT_BOUND(WAIT_BOUND)
  ) u_sva (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .done_i          (done),
      .port_i          (port_q),
      .seq_i           (seq_q),
      .free_i          (free),
      .release_valid_i (release_valid),
      .release_port_i  (release_port),
      .ctrl_req_valid_i(ctrl_req_valid_i)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // free and distinct contexts only, and a control request only while the
  // arbiter takes it
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        assume (!admit_i[p] || !busy_q[admit_ctx_i[p]]);
        for (int q = p + 1; q < NumPorts; q++) begin
          assume (!(admit_i[p] && admit_i[q]) || admit_ctx_i[p] != admit_ctx_i[q]);
        end
      end
      assume (!ctrl_req_valid_i || ctrl_req_ready);
    end
  end

endmodule
