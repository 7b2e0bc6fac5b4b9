`include "lgs_assert.svh"

module lgs_deparse_csum
  import lgs_pkg::*;
(
    input  logic                                 clk_i,
    input  logic           [ImageBytes-1:0][7:0] image_i,
    input  lgs_csum_info_t                       csum_i,
    input  logic           [           3:0]      ihl_i,
    input  logic           [ImageBytes-1:0][7:0] image_reg_i,
    output logic                                 ip_en_o,
    output logic           [           8:0]      ip_pos_o,
    output logic           [          15:0]      ip_csum_o,
    output logic                                 l4_en_o,
    output logic           [           8:0]      l4_pos_o,
    output logic           [          15:0]      l4_csum_o
);

  localparam int unsigned Words = ImageBytes / 2;
  localparam int unsigned NumTrees = 3;
  localparam int unsigned TreeIp = 0;
  localparam int unsigned TreeAddr = 1;
  localparam int unsigned TreePort = 2;
  localparam int unsigned PosW = 9;
  localparam int unsigned Ipv4CsumOff = 10;
  localparam int unsigned Ipv4AddrOff = 12;
  localparam int unsigned Ipv4AddrLen = 8;
  localparam int unsigned Ipv6AddrOff = 8;
  localparam int unsigned Ipv6AddrLen = 32;
  localparam int unsigned PortLen = 4;
  localparam int unsigned TcpCsumOff = 16;
  localparam int unsigned UdpCsumOff = 6;
  localparam int unsigned Depth = 7;

  // region bounds, taken from the slot a cycle ahead of its image
  logic           [NumTrees-1:0][      PosW-1:0] start;
  logic           [NumTrees-1:0][      PosW-1:0] stop;
  logic           [NumTrees-1:0][ImageBytes-1:0] mask_d;
  logic           [NumTrees-1:0][ImageBytes-1:0] mask_q;
  logic           [NumTrees-1:0]                 odd_start;
  logic           [NumTrees-1:0]                 odd0_q;
  logic           [    PosW-1:0]                 hc_pos;
  logic           [        15:0]                 hc;
  logic           [        15:0]                 hc0_q;
  lgs_csum_info_t                                csum0_q;

  always_comb begin
    start[TreeIp] = PosW'(csum_i.ip_off);
    stop[TreeIp]  = (csum_i.ip_kind == IpV4) ? PosW'(csum_i.ip_off) + PosW'({ihl_i, 2'b00})
                                              : PosW'(csum_i.ip_off);
    if (csum_i.ip_kind == IpV4) begin
      start[TreeAddr] = PosW'(csum_i.ip_off) + PosW'(Ipv4AddrOff);
      stop[TreeAddr]  = PosW'(csum_i.ip_off) + PosW'(Ipv4AddrOff + Ipv4AddrLen);
    end else begin
      start[TreeAddr] = PosW'(csum_i.ip_off) + PosW'(Ipv6AddrOff);
      stop[TreeAddr]  = (csum_i.ip_kind == IpV6) ?
                        PosW'(csum_i.ip_off) + PosW'(Ipv6AddrOff + Ipv6AddrLen) : start[TreeAddr];
    end
    start[TreePort] = PosW'(csum_i.l4_off);
    stop[TreePort]  = (csum_i.l4_kind != L4None) ? PosW'(csum_i.l4_off) + PosW'(PortLen)
                                                  : PosW'(csum_i.l4_off);
    for (int unsigned t = 0; t < NumTrees; t++) begin
      odd_start[t] = start[t][0];
      for (int unsigned k = 0; k < ImageBytes; k++) begin
        mask_d[t][k] = (PosW'(k) >= start[t]) && (PosW'(k) < stop[t]);
        if (t == TreeIp && (PosW'(k) == start[t] + PosW'(Ipv4CsumOff)
                            || PosW'(k) == start[t] + PosW'(Ipv4CsumOff + 1))) begin
          mask_d[t][k] = 1'b0;
        end
      end
    end
    hc_pos   = PosW'(csum_i.l4_off) + PosW'((csum_i.l4_kind == L4Tcp) ? TcpCsumOff : UdpCsumOff);
    hc[15:8] = (hc_pos < PosW'(ImageBytes)) ? image_i[hc_pos[7:0]] : 8'h00;
    hc[7:0]  = (hc_pos + 1'b1 < PosW'(ImageBytes)) ? image_i[hc_pos[7:0]+1'b1] : 8'h00;
  end

  always_ff @(posedge clk_i) begin
    mask_q  <= mask_d;
    odd0_q  <= odd_start;
    hc0_q   <= hc;
    csum0_q <= csum_i;
  end

  // masked words, first add level
  logic [NumTrees-1:0][   Words-1:0][15:0] word;
  logic [NumTrees-1:0][ Words/2-1:0][16:0] sum1_d;
  logic [NumTrees-1:0][ Words/2-1:0][16:0] sum1_q;
  logic [NumTrees-1:0][ Words/8-1:0][18:0] sum2_d;
  logic [NumTrees-1:0][ Words/8-1:0][18:0] sum2_q;
  logic [NumTrees-1:0][Words/32-1:0][20:0] sum3_d;
  logic [NumTrees-1:0][Words/32-1:0][20:0] sum3_q;
  logic [NumTrees-1:0][        22:0]       sum4_d;
  logic [NumTrees-1:0][        22:0]       sum4_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTrees; t++) begin
      for (int unsigned j = 0; j < Words; j++) begin
        word[t][j][15:8] = mask_q[t][2*j] ? image_reg_i[2*j] : 8'h00;
        word[t][j][7:0]  = mask_q[t][2*j+1] ? image_reg_i[2*j+1] : 8'h00;
      end
      for (int unsigned j = 0; j < Words / 2; j++) begin
        sum1_d[t][j] = {1'b0, word[t][2*j]} + {1'b0, word[t][2*j+1]};
      end
    end
  end

  // adder tree, two levels per cycle
  always_comb begin
    for (int unsigned t = 0; t < NumTrees; t++) begin
      for (int unsigned j = 0; j < Words / 8; j++) begin
        sum2_d[t][j] = (19'(sum1_q[t][4*j]) + 19'(sum1_q[t][4*j+1]))
                       + (19'(sum1_q[t][4*j+2]) + 19'(sum1_q[t][4*j+3]));
      end
      for (int unsigned j = 0; j < Words / 32; j++) begin
        sum3_d[t][j] = (21'(sum2_q[t][4*j]) + 21'(sum2_q[t][4*j+1]))
                       + (21'(sum2_q[t][4*j+2]) + 21'(sum2_q[t][4*j+3]));
      end
      sum4_d[t] = (23'(sum3_q[t][0]) + 23'(sum3_q[t][1])) + (23'(sum3_q[t][2]) + 23'(sum3_q[t][3]));
    end
  end

  // side information delayed with the sums
  lgs_csum_info_t [Depth-1:0]               csum_q;
  logic           [Depth-2:0][        15:0] hc_q;
  logic           [Depth-4:0][NumTrees-1:0] odd_q;

  always_ff @(posedge clk_i) begin
    sum1_q <= sum1_d;
    sum2_q <= sum2_d;
    sum3_q <= sum3_d;
    sum4_q <= sum4_d;
    csum_q <= {csum_q[Depth-2:0], csum0_q};
    hc_q   <= {hc_q[Depth-3:0], hc0_q};
    odd_q  <= {odd_q[Depth-5:0], odd0_q};
  end

  // fold to 16 bits and undo an odd start
  function automatic logic [16:0] fold_high(logic [22:0] value);
    return {1'b0, value[15:0]} + 17'(value[22:16]);
  endfunction

  function automatic logic [15:0] fold_carry(logic [16:0] value);
    return value[15:0] + 16'(value[16]);
  endfunction

  logic [NumTrees-1:0][15:0] folded_d;
  logic [NumTrees-1:0][15:0] folded_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTrees; t++) begin
      folded_d[t] = fold_carry(fold_high(sum4_q[t]));
      if (odd_q[3][t]) begin
        folded_d[t] = {folded_d[t][7:0], folded_d[t][15:8]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    folded_q <= folded_d;
  end

  // rfc 1624 equation 3
  logic [15:0] hc_inv;
  logic [15:0] sum_inv;
  logic [16:0] inv_pair_q;
  logic [17:0] l4_raw;
  logic [16:0] l4_part_q;
  logic [15:0] ip_csum_q;
  logic [15:0] ip_csum7_q;
  logic [15:0] l4_folded;
  logic [15:0] l4_csum_d;
  logic [15:0] l4_csum_q;
  logic        l4_en_d;
  logic        l4_en_q;
  logic        ip_en_q;
  logic        udp;

  assign hc_inv  = ~hc_q[3];
  assign sum_inv = ~csum_q[3].l4_sum;
  assign l4_raw  = 18'(inv_pair_q) + 18'(folded_q[TreeAddr]) + 18'(folded_q[TreePort]);

  always_ff @(posedge clk_i) begin
    inv_pair_q <= {1'b0, hc_inv} + {1'b0, sum_inv};
    l4_part_q  <= fold_high(23'(l4_raw));
    ip_csum_q  <= ~folded_q[TreeIp];
  end

  assign udp       = (csum_q[5].l4_kind == L4Udp);
  assign l4_folded = ~fold_carry(l4_part_q);

  always_comb begin
    l4_csum_d = l4_folded;
    l4_en_d   = (csum_q[5].l4_kind != L4None);
    if (udp && hc_q[5] == 16'h0000) begin
      l4_en_d = 1'b0;
    end else if (udp && l4_folded == 16'h0000) begin
      l4_csum_d = 16'hFFFF;
    end
  end

  always_ff @(posedge clk_i) begin
    l4_csum_q  <= l4_csum_d;
    ip_csum7_q <= ip_csum_q;
    l4_en_q    <= l4_en_d;
    ip_en_q   <= (csum_q[5].ip_kind == IpV4);
  end

  assign ip_en_o = ip_en_q;
  assign ip_pos_o = PosW'(csum_q[6].ip_off) + PosW'(Ipv4CsumOff);
  assign ip_csum_o = ip_csum7_q;
  assign l4_en_o = l4_en_q;
  assign l4_pos_o  = PosW'(csum_q[6].l4_off)
                     + PosW'((csum_q[6].l4_kind == L4Tcp) ? TcpCsumOff : UdpCsumOff);
  assign l4_csum_o = l4_csum_q;

  `LGS_ASSERT_INIT(TreeShape_A, Words == 128)

endmodule
