module lgs_parse_order_prop
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned WAIT_BOUND = 4,
    localparam int unsigned AddrW      = $clog2(DEPTH),
    localparam int unsigned WaitW      = $clog2(WAIT_BOUND + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input lgs_parse_offer_t [NumEngines-1:0] next_offer_i,

    input logic          ctrl_req_valid_i,
    input lgs_ctrl_req_t ctrl_req_i,

    input logic [PortW-1:0] track_port_i,
    input logic [AddrW-1:0] track_addr_i
);

  // engines: an offer holds until it is taken, and any frame of any port may
  // follow it in the next cycle
  lgs_parse_offer_t    [NumEngines-1:0]            offer_q;
  logic                [NumEngines-1:0]            load;
  logic                [  NumPorts-1:0][ SeqW-1:0] released_q;
  logic                [  NumPorts-1:0][DEPTH-1:0] offered_q;
  logic                [NumEngines-1:0]            taken;
  lgs_parse_store_op_t [  NumPorts-1:0]            op;
  logic                [  NumPorts-1:0][ SeqW-1:0] head_seq;
  logic                                            release_valid;
  logic                [     PortW-1:0]            release_port;
  logic                                            ctrl_req_ready;
  logic                                            out_valid;
  logic                [     PortW-1:0]            out_port;
  logic                                            ctrl_valid;
  lgs_ctrl_req_t                                   ctrl;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      load[e] = !offer_q[e].valid || taken[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q    <= '0;
      released_q <= '0;
      offered_q  <= '0;
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        if (load[e]) begin
          offer_q[e] <= next_offer_i[e];
          if (next_offer_i[e].valid) begin
            offered_q[next_offer_i[e].port][next_offer_i[e].seq[AddrW-1:0]] <= 1'b1;
          end
        end
      end
      if (release_valid) begin
        released_q[release_port] <= released_q[release_port] + 1'b1;
        offered_q[release_port][released_q[release_port][AddrW-1:0]] <= 1'b0;
      end
    end
  end

  lgs_parse_order #(
      .DEPTH(DEPTH)
  ) u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offer_i         (offer_q),
      .taken_o         (taken),
      .op_o            (op),
      .head_seq_o      (head_seq),
      .release_valid_o (release_valid),
      .release_port_o  (release_port),
      .ctrl_req_valid_i(ctrl_req_valid_i),
      .ctrl_req_i      (ctrl_req_i),
      .ctrl_req_ready_o(ctrl_req_ready),
      .out_valid_o     (out_valid),
      .out_port_o      (out_port),
      .ctrl_valid_o    (ctrl_valid),
      .ctrl_o          (ctrl)
  );

  lgs_parse_order_sva #(
      .DEPTH       (DEPTH),
      .WAIT_BOUND  (WAIT_BOUND),
      .CHECK_INPUTS(1'b0)
  ) u_sva (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offer_i         (offer_q),
      .taken_i         (taken),
      .op_i            (op),
      .head_seq_i      (head_seq),
      .release_valid_i (release_valid),
      .release_port_i  (release_port),
      .ctrl_req_valid_i(ctrl_req_valid_i),
      .ctrl_req_ready_i(ctrl_req_ready),
      .out_valid_i     (out_valid),
      .out_port_i      (out_port),
      .ctrl_valid_i    (ctrl_valid),
      .track_port_i    (track_port_i),
      .track_addr_i    (track_addr_i)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // a new offer names a frame of its port's window that no engine has
  // offered yet, so a port never has more than DEPTH frames in flight, and a
  // control request is made only while the leaf takes it
  always_comb begin
    if (rst_ni) begin
      for (int e = 0; e < NumEngines; e++) begin
        if (load[e] && next_offer_i[e].valid) begin
          assume (next_offer_i[e].seq - released_q[next_offer_i[e].port] < SeqW'(DEPTH));
          assume (!offered_q[next_offer_i[e].port][next_offer_i[e].seq[AddrW-1:0]]);
          for (int f = e + 1; f < NumEngines; f++) begin
            assume (!(load[f] && next_offer_i[f].valid &&
                      next_offer_i[f].port == next_offer_i[e].port &&
                      next_offer_i[f].seq == next_offer_i[e].seq));
          end
        end
      end
      assume (!ctrl_req_valid_i || ctrl_req_ready);
    end
  end

  // inductive strengthening
  logic [NumPorts-1:0][DEPTH-1:0] held;
  logic [NumPorts-1:0][DEPTH-1:0] reading;
  logic [NumPorts-1:0]            mask;
  logic [   PortW-1:0]            track_port;
  logic [   PortW-1:0]            ahead;
  logic                           waiting;

  always_comb begin
    held    = '0;
    reading = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (offer_q[e].valid && !u_order.taken_q[e]) begin
        held[offer_q[e].port][offer_q[e].seq[AddrW-1:0]] = 1'b1;
      end
    end
    if (release_valid) begin
      reading[release_port][released_q[release_port][AddrW-1:0]] = 1'b1;
    end

    // ports that the release arbiter serves before the tracked one
    mask       = u_order.u_release_arb.mask_q;
    track_port = u_sva.track_port_q;
    ahead      = '0;
    for (int p = 0; p < NumPorts; p++) begin
      ahead += PortW'((mask[p] && !mask[track_port]) ||
                      (mask[p] == mask[track_port] && PortW'(p) < track_port));
    end
    waiting = u_sva.stored_q && u_sva.track_head && !u_sva.track_read;
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_sva.armed_q);
      for (int p = 0; p < NumPorts; p++) begin
        assert (released_q[p] == u_sva.released_q[p]);
        for (int a = 0; a < DEPTH; a++) begin
          assert (u_order.finished_q[p][a] == (offered_q[p][a] && !held[p][a] && !reading[p][a]));
          assert (!(held[p][a] && reading[p][a]));
        end
      end
      for (int e = 0; e < NumEngines; e++) begin
        assert (!offer_q[e].valid || offered_q[offer_q[e].port][offer_q[e].seq[AddrW-1:0]]);
        for (int f = e + 1; f < NumEngines; f++) begin
          assert (!(offer_q[e].valid && offer_q[f].valid && offer_q[e].port == offer_q[f].port &&
                    offer_q[e].seq[AddrW-1:0] == offer_q[f].seq[AddrW-1:0]));
        end
      end
      assert (u_sva.stored_q == (u_order.finished_q[track_port][u_sva.track_addr_q] &&
                                 !u_sva.track_write || u_sva.track_read));
      assert (((mask << 1) & ~mask) == '0);
      assert (!waiting || int'(u_sva.wait_q) + int'(ahead) < WAIT_BOUND);
      assert (u_sva.wait_q == '0 || u_sva.stored_q && u_sva.track_head);
      assert (u_order.read_ctrl_valid_q == u_sva.ctrl_taken_q[0]);
      assert (!(u_order.release_valid_q && u_order.read_ctrl_valid_q));
    end
  end

  // the tracked entry waits out the full bound, and is read again a lap later
  always_comb begin
    if (rst_ni) begin
      cover (u_sva.track_read && u_sva.wait_q == WaitW'(WAIT_BOUND));
      cover (u_sva.track_read && u_sva.released_q[track_port] >= SeqW'(DEPTH));
      cover (u_order.head_first[0] && !u_order.release_gnt[0] &&
             (u_order.turn_gnt[0] & u_order.head_pick[0]) == '0);
    end
  end

endmodule
