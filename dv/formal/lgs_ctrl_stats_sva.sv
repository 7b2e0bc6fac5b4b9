module lgs_ctrl_stats_sva
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input lgs_ecc_sum_t [NUM_STAGES-1:0] ecc_sum_i,

    input logic [AxilAddrW-1:0] wr_addr_i,
    input logic                 clear_i,

    input logic                 rd_valid_i,
    input logic [AxilAddrW-1:0] rd_addr_i,
    input logic [AxilDataW-1:0] rd_data_i
);

  localparam int unsigned WordW = AxilAddrW - 2;

  typedef logic [AxilDataW-1:0] word_t;

  function automatic word_t saturate(word_t count, word_t events);
    logic [AxilDataW:0] sum;
    sum = {1'b0, count} + {1'b0, events};
    return sum[AxilDataW] ? '1 : sum[AxilDataW-1:0];
  endfunction

  word_t             sbe_events;
  word_t             dbe_events;
  word_t             loc_event;
  word_t             sbe_pending_q;
  word_t             dbe_pending_q;
  word_t             loc_pending_q;
  word_t             sbe_q;
  word_t             dbe_q;
  word_t             loc_q;
  logic              sbe_clear;
  logic              dbe_clear;

  logic              read_q;
  logic  [WordW-1:0] read_word_q;
  word_t             sbe_seen_q;
  word_t             dbe_seen_q;
  word_t             loc_seen_q;

  // events of all stages in this cycle
  always_comb begin
    sbe_events = '0;
    dbe_events = '0;
    loc_event  = '0;
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      sbe_events = sbe_events + word_t'(ecc_sum_i[s].sbe);
      dbe_events = dbe_events + word_t'(ecc_sum_i[s].dbe);
      if (ecc_sum_i[s].dbe_valid) begin
        loc_event        = '0;
        loc_event[31]    = 1'b1;
        loc_event[27:24] = 4'(s);
        loc_event[18:16] = ecc_sum_i[s].dbe_unit;
        loc_event[15:0]  = ecc_sum_i[s].dbe_index;
      end
    end
  end

  assign sbe_clear = clear_i && wr_addr_i[AxilAddrW-1:2] == RegEccSbe[AxilAddrW-1:2];
  assign dbe_clear = clear_i && wr_addr_i[AxilAddrW-1:2] == RegEccDbe[AxilAddrW-1:2];

  // registers as the manual describes them, two cycles behind the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sbe_pending_q <= '0;
      dbe_pending_q <= '0;
      loc_pending_q <= '0;
      sbe_q         <= '0;
      dbe_q         <= '0;
      loc_q         <= '0;
    end else begin
      sbe_pending_q <= sbe_events;
      dbe_pending_q <= dbe_events;
      loc_pending_q <= loc_event;
      sbe_q         <= sbe_clear ? sbe_pending_q : saturate(sbe_q, sbe_pending_q);
      dbe_q         <= dbe_clear ? dbe_pending_q : saturate(dbe_q, dbe_pending_q);
      if (loc_pending_q[31]) begin
        loc_q <= loc_pending_q;
      end
    end
  end

  // register reads answer one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_word_q <= '0;
      sbe_seen_q  <= '0;
      dbe_seen_q  <= '0;
      loc_seen_q  <= '0;
    end else begin
      read_q      <= rd_valid_i;
      read_word_q <= rd_addr_i[AxilAddrW-1:2];
      sbe_seen_q  <= sbe_q;
      dbe_seen_q  <= dbe_q;
      loc_seen_q  <= loc_q;
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  EccSbeRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(read_q && read_word_q == RegEccSbe[AxilAddrW-1:2]) || rd_data_i == sbe_seen_q)
  else $error("%m: EccSbeRead_A");

  EccDbeRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(read_q && read_word_q == RegEccDbe[AxilAddrW-1:2]) || rd_data_i == dbe_seen_q)
  else $error("%m: EccDbeRead_A");

  EccDbeLocRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(read_q && read_word_q == RegEccDbeLoc[AxilAddrW-1:2]) || rd_data_i == loc_seen_q)
  else $error("%m: EccDbeLocRead_A");

endmodule
