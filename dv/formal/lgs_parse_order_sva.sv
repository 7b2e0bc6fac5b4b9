module lgs_parse_order_sva
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter  int unsigned DEPTH        = ReorderDepth,
    parameter  int unsigned WAIT_BOUND   = 4,
    parameter  bit          CHECK_INPUTS = 1'b1,
    localparam int unsigned AddrW        = $clog2(DEPTH),
    localparam int unsigned WaitW        = $clog2(WAIT_BOUND + 2)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input lgs_parse_offer_t    [NumEngines-1:0]           offer_i,
    input logic                [NumEngines-1:0]           taken_i,
    input lgs_parse_store_op_t [  NumPorts-1:0]           op_i,
    input logic                [  NumPorts-1:0][SeqW-1:0] head_seq_i,
    input logic                                           release_valid_i,
    input logic                [     PortW-1:0]           release_port_i,
    input logic                                           ctrl_req_valid_i,
    input logic                                           ctrl_req_ready_i,
    input logic                                           out_valid_i,
    input logic                [     PortW-1:0]           out_port_i,
    input logic                                           ctrl_valid_i,
    input logic                [     PortW-1:0]           track_port_i,
    input logic                [     AddrW-1:0]           track_addr_i
);

  // store accesses of this cycle
  logic [NumPorts-1:0] read;
  logic [NumPorts-1:0] write;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      read[p]  = op_i[p].req && !op_i[p].we;
      write[p] = op_i[p].req && op_i[p].we;
    end
  end

  // next sequence number of each port to be read, numbered from zero after
  // reset as the dispatcher numbers admissions
  logic             [  NumPorts-1:0][SeqW-1:0] released_q;
  logic             [NumEngines-1:0]           taken_q;
  lgs_parse_offer_t [NumEngines-1:0]           offer_q;
  logic             [  NumPorts-1:0][SeqW-1:0] head_seq_q;
  logic                                        read_valid_q;
  logic             [     PortW-1:0]           read_port_q;
  logic             [           1:0]           ctrl_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q   <= '0;
      taken_q      <= '0;
      offer_q      <= '0;
      head_seq_q   <= '0;
      read_valid_q <= 1'b0;
      read_port_q  <= '0;
      ctrl_taken_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (read[p]) begin
          released_q[p] <= released_q[p] + 1'b1;
        end
      end
      taken_q      <= taken_i;
      offer_q      <= offer_i;
      head_seq_q   <= head_seq_i;
      read_valid_q <= release_valid_i;
      read_port_q  <= release_port_i;
      ctrl_taken_q <= {ctrl_taken_q[0], ctrl_req_valid_i && ctrl_req_ready_i};
    end
  end

  function automatic logic [AddrW-1:0] entry(logic [SeqW-1:0] seq);
    return seq[AddrW-1:0];
  endfunction

  // per-port and per-engine checks
  lgs_parse_offer_t writer;
  logic             read_ok;
  logic             head_ok;
  logic             write_ok;
  logic             taken_ok;
  logic             offer_hold_ok;
  logic             head_first_ok;

  always_comb begin
    writer        = '0;
    read_ok       = 1'b1;
    head_ok       = 1'b1;
    write_ok      = 1'b1;
    taken_ok      = 1'b1;
    offer_hold_ok = 1'b1;
    head_first_ok = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      writer = offer_i[op_i[p].engine];
      read_ok = read_ok && (!read[p] || op_i[p].addr == ReorderAddrW'(entry(released_q[p])));
      head_ok = head_ok && head_seq_i[p] == released_q[p] + SeqW'(read[p]);
      write_ok = write_ok && (!write[p] || (taken_i[op_i[p].engine] && writer.valid &&
                                            writer.port == PortW'(p) &&
                                            op_i[p].addr == ReorderAddrW'(entry(writer.seq))));
    end
    for (int e = 0; e < NumEngines; e++) begin
      taken_ok = taken_ok && (!taken_i[e] || (offer_i[e].valid && write[offer_i[e].port] &&
                                              op_i[offer_i[e].port].engine == EngineW'(e)));
      offer_hold_ok = offer_hold_ok &&
          (!offer_q[e].valid || taken_q[e] || offer_i[e] == offer_q[e]);
      head_first_ok = head_first_ok &&
          (!offer_q[e].valid || taken_q[e] || offer_q[e].seq != head_seq_q[offer_q[e].port] ||
           read[offer_q[e].port] || taken_i[e]);
    end
  end

  // one tracked store entry, chosen in reset. it holds the sequence number of
  // its port's window that maps onto it, and a new one after every read
  logic [     PortW-1:0] track_port_q;
  logic [     AddrW-1:0] track_addr_q;
  logic [      SeqW-1:0] track_seq;
  logic                  track_write;
  logic                  track_read;
  logic                  track_head;
  logic [NumEngines-1:0] onto_track;
  logic [     EngineW:0] track_offers;
  logic                  stray_offer;
  logic                  stored_q;
  logic [     WaitW-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_port_q <= track_port_i;
      track_addr_q <= track_addr_i;
    end
  end

  always_comb begin
    track_seq = released_q[track_port_q] +
        SeqW'(AddrW'(track_addr_q - entry(released_q[track_port_q])));
    track_write = write[track_port_q] && op_i[track_port_q].addr == ReorderAddrW'(track_addr_q);
    track_head = entry(released_q[track_port_q]) == track_addr_q;
    track_read = read[track_port_q] && track_head;
    for (int e = 0; e < NumEngines; e++) begin
      onto_track[e] = offer_i[e].valid && offer_i[e].port == track_port_q &&
          entry(offer_i[e].seq) == track_addr_q;
    end
    track_offers = '0;
    stray_offer  = 1'b0;
    for (int e = 0; e < NumEngines; e++) begin
      if (onto_track[e]) begin
        track_offers += (EngineW + 1)'(offer_i[e].seq == track_seq);
        stray_offer |= offer_i[e].seq != track_seq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= 1'b0;
      wait_q   <= '0;
    end else begin
      if (track_write) begin
        stored_q <= 1'b1;
      end else if (track_read) begin
        stored_q <= 1'b0;
      end

      // cycles that carry a control request are not counted
      if (!(stored_q && track_head) || track_read) begin
        wait_q <= '0;
      end else if (!ctrl_req_valid_i && wait_q <= WaitW'(WAIT_BOUND)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  // inputs as the finish leaves give them. the proof harness makes its offers
  // by the same rules and leaves these checks out, because they would have to
  // be proved through the whole order invariant
  if (CHECK_INPUTS) begin : g_inputs
    OfferHold_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) offer_hold_ok)
    else $error("%m: OfferHold_A");

    // an offer onto the tracked entry carries the sequence number of the
    // window, which the in-flight limit of the dispatcher gives
    OfferWindow_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) !stray_offer)
    else $error("%m: OfferWindow_A");

    OfferOnce_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        track_offers <= (EngineW + 1)'(!stored_q))
    else $error("%m: OfferOnce_A");
  end

  // store accesses
  OrderReadOne_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      read == ({NumPorts{release_valid_i}} & (NumPorts'(1) << release_port_i)))
  else $error("%m: OrderReadOne_A");

  OrderReadSeq_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) read_ok)
  else $error("%m: OrderReadSeq_A");

  OrderHead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) head_ok)
  else $error("%m: OrderHead_A");

  OrderWrite_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) write_ok)
  else $error("%m: OrderWrite_A");

  OrderTaken_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) taken_ok)
  else $error("%m: OrderTaken_A");

  // an offer of the head frame is taken in the cycle after it is seen, unless its port is
  // read in that cycle
  OrderHeadFirst_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) head_first_ok)
  else $error("%m: OrderHeadFirst_A");

  OrderTakenTwice_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) (taken_i & taken_q) == '0)
  else $error("%m: OrderTakenTwice_A");

  // releases and slots
  OrderPortTwice_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(release_valid_i && read_valid_q && release_port_i == read_port_q))
  else $error("%m: OrderPortTwice_A");

  OrderOut_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      out_valid_i == read_valid_q && (!out_valid_i || out_port_i == read_port_q))
  else $error("%m: OrderOut_A");

  OrderCtrl_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      ctrl_valid_i == ctrl_taken_q[1])
  else $error("%m: OrderCtrl_A");

  OrderSlotOne_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(out_valid_i && ctrl_valid_i))
  else $error("%m: OrderSlotOne_A");

  // tracked entry
  OrderEntryKept_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) !(track_write && stored_q))
  else $error("%m: OrderEntryKept_A");

  OrderEntryWritten_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) !(track_read && !stored_q))
  else $error("%m: OrderEntryWritten_A");

  OrderEntryWait_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) wait_q <= WaitW'(WAIT_BOUND))
  else $error("%m: OrderEntryWait_A");

endmodule
