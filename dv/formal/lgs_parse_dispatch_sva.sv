module lgs_parse_dispatch_sva
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter bit CHECK_INPUTS  = 1'b1,
    parameter bit STEADY_SHARES = 1'b0
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     epoch_i,
    input logic             [        1:0][NumPorts-1:0][ShareW-1:0] share_i,
    input logic             [ NumCtx-1:0]                           ctx_active_i,
    input logic             [ NumCtx-1:0][   PortW-1:0]             ctx_port_i,
    input logic                                                     release_valid_i,
    input logic             [  PortW-1:0]                           release_port_i,
    input logic                                                     admit_valid_i,
    input logic             [EngineW-1:0]                           admit_engine_i,
    input logic             [ LocalW-1:0]                           admit_local_i,
    input lgs_parse_admit_t                                         admit_i,
    input logic                                                     admit_bank_i
);

  // frames of each port admitted and not yet released, counted at the ports
  logic [NumPorts-1:0][InFlightW-1:0] flight_q;
  logic [NumPorts-1:0]                admit_port;
  logic [NumPorts-1:0]                release_port;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      admit_port[p]   = admit_valid_i && admit_i.port == PortW'(p);
      release_port[p] = release_valid_i && release_port_i == PortW'(p);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        flight_q[p] <= flight_q[p] + InFlightW'(admit_port[p]) - InFlightW'(release_port[p]);
      end
    end
  end

  // contexts that each port holds, with an admission of this cycle, against the share of the
  // epoch that the admission carries
  logic [NumPorts-1:0][CtxCountW-1:0] held;
  logic                               flight_ok;
  logic                               share_ok;
  logic                               release_ok;
  logic                               steady_ok;
  logic                               ctx_free_ok;

  always_comb begin
    held = '0;
    for (int c = 0; c < NumCtx; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        held[p] += CtxCountW'(ctx_active_i[c] && ctx_port_i[c] == PortW'(p));
      end
    end
    flight_ok  = 1'b1;
    share_ok   = 1'b1;
    release_ok = 1'b1;
    steady_ok  = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      flight_ok = flight_ok && (!admit_port[p] || flight_q[p] < InFlightW'(ReorderDepth));
      share_ok   = share_ok && (!admit_port[p] ||
                                held[p] + 1'b1 <= CtxCountW'(share_i[admit_i.epoch][p]));
      release_ok = release_ok && (!release_port[p] || flight_q[p] != '0);
      steady_ok  = steady_ok && held[p] + CtxCountW'(admit_port[p]) <=
                   CtxCountW'(share_i[epoch_i][p]);
    end
    ctx_free_ok = !admit_valid_i || !ctx_active_i[{admit_engine_i, admit_local_i}];
  end

  // an admission carries the epoch that epoch_i had two cycles before, which the dispatcher
  // registers and decides with, on admit_bank_o too. the dispatcher has no commit input, so no
  // commit holds up an admission
  logic epoch_q1;
  logic epoch_q2;
  logic bank_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q1 <= 1'b0;
      epoch_q2 <= 1'b0;
    end else begin
      epoch_q1 <= epoch_i;
      epoch_q2 <= epoch_q1;
    end
  end

  always_comb begin
    bank_ok = !admit_valid_i || (admit_i.epoch == epoch_q2 && admit_bank_i == admit_i.epoch);
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  // a release is for a frame in flight. the proof assumes it of the order leaf, and the
  // parser testbench checks it
  if (CHECK_INPUTS) begin : g_inputs
    DispatchReleaseOwed_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) release_ok)
    else $error("%m: DispatchReleaseOwed_A");
  end

  DispatchFlight_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) flight_ok)
  else $error("%m: DispatchFlight_A");

  // while the epoch and the shares never change, the contexts of a port never exceed its
  // share, which keeps the induction of the share proof short
  if (STEADY_SHARES) begin : g_steady
    DispatchShareHeld_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) steady_ok)
    else $error("%m: DispatchShareHeld_A");
  end

  DispatchShare_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) share_ok)
  else $error("%m: DispatchShare_A");

  DispatchCtxFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) ctx_free_ok)
  else $error("%m: DispatchCtxFree_A");

  DispatchBank_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) bank_ok)
  else $error("%m: DispatchBank_A");

endmodule
