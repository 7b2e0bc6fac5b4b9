`include "lgs_assert.svh"

module lgs_action_copy
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [            1:0] copy_i,
    input  logic                           re_i,
    input  logic         [ActionAddrW-1:0] raddr_i,
    input  logic                           check_i,
    input  logic                           scrub_i,
    input  logic                           clear_i,
    input  logic         [ActionAddrW-1:0] clear_addr_i,
    input  logic                           fill_i,
    input  logic         [ActionAddrW-1:0] fill_addr_i,
    input  logic         [ActionWordW-1:0] fill_data_i,
    input  logic         [ ActionSegs-1:0] fill_dbe_i,
    output logic         [ActionWordW-1:0] rdata_o,
    output logic         [ ActionSegs-1:0] seg_dbe_o,
    output logic                           dbe_o,
    output lgs_ecc_evt_t                   ecc_evt_o
);

  typedef logic [ActionCodeW-1:0] code_t;
  typedef logic [ActionWordW-1:0] word_t;

  typedef struct packed {
    logic                   valid;
    logic [ActionAddrW-1:0] addr;
  } write_t;

  logic                    ram_we;
  logic  [ActionAddrW-1:0] ram_waddr;
  code_t                   ram_wdata;
  code_t                   ram_rdata;

  lgs_ram_1r1w #(
      .WIDTH(ActionCodeW),
      .DEPTH(ActionWords)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // decode
  word_t                  decoded;
  logic  [ActionSegs-1:0] seg_sbe;
  logic  [ActionSegs-1:0] seg_dbe;

  for (genvar s = 0; s < ActionSegs; s++) begin : g_dec
    lgs_secded_dec #(
        .DATA_W(ActionSegW)
    ) u_dec (
        .code_i(ram_rdata[ActionSegCodeW*s+:ActionSegCodeW]),
        .data_o(decoded[ActionSegW*s+:ActionSegW]),
        .sbe_o (seg_sbe[s]),
        .dbe_o (seg_dbe[s])
    );
  end

  logic                   check_q;
  logic                   scrub_q;
  logic [ActionAddrW-1:0] read_index_q;
  logic                   sbe;
  logic                   dbe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q      <= 1'b0;
      scrub_q      <= 1'b0;
      read_index_q <= '0;
    end else begin
      check_q      <= re_i && check_i;
      scrub_q      <= re_i && scrub_i;
      read_index_q <= raddr_i;
    end
  end

  // a single-bit error in one segment and a double one in another make the
  // word uncorrectable, so dbe wins
  assign dbe = check_q && (seg_dbe != '0);
  assign sbe = check_q && (seg_sbe != '0) && !dbe;

  word_t                   decoded_q;
  logic                    writeback_q;
  logic  [ActionAddrW-1:0] writeback_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbe_o             <= 1'b0;
      writeback_q       <= 1'b0;
      writeback_index_q <= '0;
      ecc_evt_o         <= '0;
    end else begin
      dbe_o             <= dbe;
      writeback_q       <= scrub_q && sbe;
      writeback_index_q <= read_index_q;
      ecc_evt_o.valid   <= sbe || dbe;
      ecc_evt_o.dbe     <= dbe;
      ecc_evt_o.unit    <= EccAction;
      ecc_evt_o.index   <= {6'b0, copy_i, read_index_q};
    end
  end

  always_ff @(posedge clk_i) begin
    decoded_q <= decoded;
    seg_dbe_o <= seg_dbe;
  end

  assign rdata_o = decoded_q;

  // one encoder for the write-back of the word read and for fills
  word_t encode_data;
  code_t encode_code;
  code_t fill_code;

  assign encode_data = fill_i ? fill_data_i : decoded_q;

  for (genvar s = 0; s < ActionSegs; s++) begin : g_enc
    lgs_secded_enc #(
        .DATA_W(ActionSegW)
    ) u_enc (
        .data_i(encode_data[ActionSegW*s+:ActionSegW]),
        .code_o(encode_code[ActionSegCodeW*s+:ActionSegCodeW])
    );
  end

  // an uncorrectable segment of a fill is written with two check bits
  // inverted to stay uncorrectable
  always_comb begin
    fill_code = encode_code;
    for (int unsigned s = 0; s < ActionSegs; s++) begin
      if (fill_dbe_i[s]) begin
        fill_code[ActionSegCodeW*s+ActionSegW+:2] = ~encode_code[ActionSegCodeW*s+ActionSegW+:2];
      end
    end
  end

  // write port priority (sweep, fill, write-back)
  // a write-back is dropped when the word was written after its read, which
  // keeps a newer word from being overwritten by the corrected old one
  write_t history1_q;
  write_t history2_q;
  logic   port_taken;
  logic   writeback_go;

  always_comb begin
    port_taken = clear_i || fill_i;
    writeback_go = writeback_q && !port_taken &&
        !(history1_q.valid && history1_q.addr == writeback_index_q) &&
        !(history2_q.valid && history2_q.addr == writeback_index_q);
    ram_we = port_taken || writeback_go;
    if (clear_i) begin
      ram_waddr = clear_addr_i;
      ram_wdata = '0;
    end else if (fill_i) begin
      ram_waddr = fill_addr_i;
      ram_wdata = fill_code;
    end else begin
      ram_waddr = writeback_index_q;
      ram_wdata = encode_code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history1_q <= '0;
      history2_q <= '0;
    end else begin
      history1_q.valid <= ram_we;
      history1_q.addr  <= ram_waddr;
      history2_q       <= history1_q;
    end
  end

  `LGS_ASSERT_INIT(CopyWidth_A, ActionSegs * ActionSegW == ActionWordW)
  `LGS_ASSERT_NEVER(FillDuringClear_A, clear_i && fill_i, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ReadDuringClear_A, re_i && check_i && clear_i, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(EventKnown_A, ecc_evt_o.valid, clk_i, !rst_ni)

endmodule
