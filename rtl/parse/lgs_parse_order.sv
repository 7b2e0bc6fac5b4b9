`include "lgs_assert.svh"

module lgs_parse_order
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter  int unsigned DEPTH = ReorderDepth,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  lgs_parse_offer_t    [NumEngines-1:0]           offer_i,
    output logic                [NumEngines-1:0]           taken_o,
    output lgs_parse_store_op_t [  NumPorts-1:0]           op_o,
    output logic                [  NumPorts-1:0][SeqW-1:0] head_seq_o,
    output logic                                           release_valid_o,
    output logic                [     PortW-1:0]           release_port_o,
    input  logic                                           ctrl_req_valid_i,
    input  lgs_ctrl_req_t                                  ctrl_req_i,
    output logic                                           ctrl_req_ready_o,
    output logic                                           out_valid_o,
    output logic                [     PortW-1:0]           out_port_o,
    output logic                                           ctrl_valid_o,
    output lgs_ctrl_req_t                                  ctrl_o
);

  logic                                            live_q;
  logic                [  NumPorts-1:0][DEPTH-1:0] finished_q;
  logic                [  NumPorts-1:0][ SeqW-1:0] head_q;
  lgs_parse_store_op_t [  NumPorts-1:0]            op_q;
  logic                [NumEngines-1:0]            taken_q;
  logic                                            release_valid_q;
  logic                [     PortW-1:0]            release_port_q;
  logic                                            read_ctrl_valid_q;
  lgs_ctrl_req_t                                   read_ctrl_q;
  logic                                            out_valid_q;
  logic                [     PortW-1:0]            out_port_q;
  logic                                            ctrl_valid_q;
  lgs_ctrl_req_t                                   ctrl_q;

  // head entries
  logic                [  NumPorts-1:0][AddrW-1:0] head_addr;
  logic                [  NumPorts-1:0]            head_done;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      head_addr[p] = head_q[p][AddrW-1:0];
      head_done[p] = finished_q[p][head_addr[p]];
    end
  end

  // control slots first, then ports round-robin, never the port of the previous release
  logic                take_ctrl;
  logic [NumPorts-1:0] release_req;
  logic [NumPorts-1:0] release_gnt;
  logic [   PortW-1:0] release_idx;
  logic                take_release;

  assign take_ctrl = live_q && ctrl_req_valid_i;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      release_req[p] = head_done[p] && !take_ctrl &&
          !(release_valid_q && (release_port_q == PortW'(p)));
    end
  end

  lgs_rr_arb #(
      .N(NumPorts)
  ) u_release_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (release_req),
      .advance_i(take_release),
      .gnt_o    (release_gnt),
      .gnt_idx_o(release_idx)
  );

  assign take_release = release_req != '0;

  // a port that is read in the next cycle takes no write. an engine written in this cycle
  // still shows the offer it has just handed over, so it is left out
  logic [  NumPorts-1:0][NumEngines-1:0] write_req;
  logic [  NumPorts-1:0][NumEngines-1:0] write_gnt;
  logic [  NumPorts-1:0][   EngineW-1:0] write_idx;
  logic [  NumPorts-1:0]                 write_take;
  logic [  NumPorts-1:0][     AddrW-1:0] write_addr;
  logic [NumEngines-1:0]                 taken_d;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int e = 0; e < NumEngines; e++) begin
        write_req[p][e] = offer_i[e].valid && (offer_i[e].port == PortW'(p)) && !taken_q[e] &&
            !release_gnt[p];
      end
    end
  end

  // the head frame of a port is written ahead of the round-robin, because every release of
  // the port waits for it. the compare leaves out the late release grant, which only gates
  // the result
  logic [NumPorts-1:0][NumEngines-1:0] head_offer;
  logic [NumPorts-1:0][NumEngines-1:0] head_pick;
  logic [NumPorts-1:0][   EngineW-1:0] head_idx;
  logic [NumPorts-1:0]                 head_first;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      head_idx[p] = '0;
      for (int e = NumEngines - 1; e >= 0; e--) begin
        head_offer[p][e] = offer_i[e].valid && (offer_i[e].port == PortW'(p)) && !taken_q[e] &&
            (offer_i[e].seq == head_q[p]);
        if (head_offer[p][e]) head_idx[p] = EngineW'(e);
      end
      head_pick[p]  = head_offer[p] & (~head_offer[p] + 1'b1);
      head_first[p] = head_offer[p] != '0;
    end
  end

  logic [  NumPorts-1:0][NumEngines-1:0] turn_gnt;
  logic [  NumPorts-1:0][   EngineW-1:0] turn_idx;
  logic [  NumPorts-1:0][     AddrW-1:0] turn_addr;
  logic [NumEngines-1:0][     AddrW-1:0] offer_addr;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      offer_addr[e] = offer_i[e].seq[AddrW-1:0];
    end
  end

  // entry of the round-robin grant, taken from the one-hot grant to keep the index encode
  // off the path into the finished flags
  lgs_onehot_mux #(
      .WIDTH  (AddrW),
      .COUNT  (NumEngines),
      .OUTPUTS(NumPorts)
  ) u_turn_addr (
      .select_i(turn_gnt),
      .data_i  (offer_addr),
      .data_o  (turn_addr)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_write_arb
    lgs_rr_arb #(
        .N(NumEngines)
    ) u_write_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (write_req[p]),
        .advance_i(write_take[p] && !head_first[p]),
        .gnt_o    (turn_gnt[p]),
        .gnt_idx_o(turn_idx[p])
    );

    assign write_take[p] = write_req[p] != '0;
    assign write_gnt[p]  = head_first[p] ? (head_pick[p] & {NumEngines{!release_gnt[p]}}) :
        turn_gnt[p];
    assign write_idx[p] = head_first[p] ? head_idx[p] : turn_idx[p];
    assign write_addr[p] = head_first[p] ? head_addr[p] : turn_addr[p];
  end

  always_comb begin
    taken_d = '0;
    for (int p = 0; p < NumPorts; p++) begin
      taken_d |= write_gnt[p];
    end
  end

  // store access of the next cycle
  lgs_parse_store_op_t [NumPorts-1:0] op_d;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      op_d[p] = '0;
      if (release_gnt[p]) begin
        op_d[p].req  = 1'b1;
        op_d[p].addr = ReorderAddrW'(head_addr[p]);
      end else if (write_take[p]) begin
        op_d[p].req    = 1'b1;
        op_d[p].we     = 1'b1;
        op_d[p].addr   = ReorderAddrW'(write_addr[p]);
        op_d[p].engine = write_idx[p];
      end
    end
  end

  // a flag is set when its write is granted, a cycle ahead of the write. the release is
  // decided in the next cycle at the earliest, so its read comes after the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q            <= 1'b0;
      finished_q        <= '0;
      head_q            <= '0;
      op_q              <= '0;
      taken_q           <= '0;
      release_valid_q   <= 1'b0;
      release_port_q    <= '0;
      read_ctrl_valid_q <= 1'b0;
      out_valid_q       <= 1'b0;
      out_port_q        <= '0;
      ctrl_valid_q      <= 1'b0;
    end else begin
      live_q  <= 1'b1;
      op_q    <= op_d;
      taken_q <= taken_d;
      for (int p = 0; p < NumPorts; p++) begin
        if (release_gnt[p]) begin
          finished_q[p][head_addr[p]] <= 1'b0;
          head_q[p]                   <= head_q[p] + 1'b1;
        end
        if (write_take[p]) begin
          finished_q[p][write_addr[p]] <= 1'b1;
        end
      end

      // read cycle, then the cycle of the read data
      release_valid_q   <= take_release;
      release_port_q    <= release_idx;
      read_ctrl_valid_q <= take_ctrl;
      out_valid_q       <= release_valid_q;
      out_port_q        <= release_port_q;
      ctrl_valid_q      <= read_ctrl_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_ctrl) read_ctrl_q <= ctrl_req_i;
    if (read_ctrl_valid_q) ctrl_q <= read_ctrl_q;
  end

  assign ctrl_req_ready_o = live_q;
  assign taken_o          = taken_q;
  assign op_o             = op_q;
  assign head_seq_o       = head_q;
  assign release_valid_o  = release_valid_q;
  assign release_port_o   = release_port_q;
  assign out_valid_o      = out_valid_q;
  assign out_port_o       = out_port_q;
  assign ctrl_valid_o     = ctrl_valid_q;
  assign ctrl_o           = ctrl_q;

  // the entry of a write lies within DEPTH frames of the head and is free
  logic [NumPorts-1:0][SeqW-1:0] write_ahead;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      write_ahead[p] = offer_i[write_idx[p]].seq - head_q[p];
    end
  end

  // a head offer that no release read holds back is written in the next cycle
  logic [NumEngines-1:0] head_missed;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      head_missed[e] = offer_i[e].valid && !taken_q[e] && !taken_d[e] &&
          (offer_i[e].seq == head_q[offer_i[e].port]) && !release_gnt[offer_i[e].port];
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_assert
    `LGS_ASSERT(WriteWindow_A, write_take[p] |-> write_ahead[p] < SeqW'(DEPTH), clk_i, !rst_ni)
    `LGS_ASSERT_NEVER(WriteBusy_A, write_take[p] && finished_q[p][write_addr[p]], clk_i, !rst_ni)
    `LGS_ASSERT_NEVER(ReadAndWrite_A, write_take[p] && release_gnt[p], clk_i, !rst_ni)
  end
  `LGS_ASSERT_NEVER(ReleaseTwice_A,
                    take_release && release_valid_q && (release_idx == release_port_q), clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(ReleaseOnCtrl_A, take_release && take_ctrl, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(TakenTwice_A, (taken_d & taken_q) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(HeadFirst_A, head_missed != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(TwoSlots_A, out_valid_q && ctrl_valid_q, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(
      DepthFits_A,
      DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0 && AddrW < SeqW && AddrW <= ReorderAddrW)

endmodule
