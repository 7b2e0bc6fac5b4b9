`include "lgs_assert.svh"

module lgs_xbar_hash
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // neither the last flag nor the epoch switch is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_cfg_wr_t                        cfg_i,
    input  lgs_commit_t                        commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               valid_i,
    input  logic                               epoch_i,
    input  lgs_phv_t                           phv_i,
    input  logic        [                31:0] seed_a_i,
    input  logic        [                31:0] seed_b_i,
    output logic                               valid_o,
    output logic        [8*LookupKeyBytes-1:0] key_o,
    output logic        [                31:0] hash0_o,
    output logic        [                31:0] hash1_o,
    output logic        [                31:0] crc_a_o,
    output logic        [                31:0] crc_b_o
);

  localparam int unsigned ByteSpace = 1 << PhvByteW;

  typedef lgs_phv_byte_t [KeyBytes-1:0] select_t;

  // shadow and two banks
  select_t                              select_shadow_q;
  select_t [         1:0]               select_bank_q;
  logic    [KeyBytes-1:0]               mask_shadow_q;
  logic    [         1:0][KeyBytes-1:0] mask_bank_q;
  logic    [        31:0]               seed0_shadow_q;
  logic    [        31:0]               seed1_shadow_q;
  logic    [         1:0][        31:0] seed0_bank_q;
  logic    [         1:0][        31:0] seed1_bank_q;
  logic                                 xbar_write;
  logic                                 hash_write;

  assign xbar_write = cfg_i.valid && cfg_i.stage == StageW'(STAGE) && cfg_i.target == CfgXbarSelect;
  assign hash_write = cfg_i.valid && cfg_i.stage == StageW'(STAGE) && cfg_i.target == CfgHashCfg;

  // chunk 0 of the hash entry holds both seeds and mask bits 31:0, chunk 1 the
  // rest of the mask
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_shadow_q <= '0;
      mask_shadow_q   <= '0;
      seed0_shadow_q  <= '0;
      seed1_shadow_q  <= '0;
    end else begin
      if (xbar_write) begin
        for (int unsigned i = 0; i < XbarEntryBytes; i++) begin
          select_shadow_q[XbarEntryBytes*cfg_i.index[$clog2(XbarEntries)-1:0]+i] <=
              cfg_i.data[PhvByteW*i+:PhvByteW];
        end
      end
      if (hash_write && cfg_i.chunk == '0) begin
        seed0_shadow_q      <= cfg_i.data[31:0];
        seed1_shadow_q      <= cfg_i.data[63:32];
        mask_shadow_q[31:0] <= cfg_i.data[95:64];
      end
      if (hash_write && cfg_i.chunk == CfgChunkW'(1)) begin
        mask_shadow_q[63:32] <= cfg_i.data[31:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_bank_q <= '0;
      mask_bank_q   <= '0;
      seed0_bank_q  <= '0;
      seed1_bank_q  <= '0;
    end else if (commit_i.load) begin
      select_bank_q[commit_i.bank] <= select_shadow_q;
      mask_bank_q[commit_i.bank]   <= mask_shadow_q;
      seed0_bank_q[commit_i.bank]  <= seed0_shadow_q;
      seed1_bank_q[commit_i.bank]  <= seed1_shadow_q;
    end
  end

  // key select
  logic [ByteSpace-1:0][7:0] byte_table;
  select_t select;
  logic [KeyBytes-1:0][7:0] key_d;
  logic [KeyBytes-1:0][7:0] key1_q;
  logic valid1_q;
  logic epoch1_q;

  for (genvar n = 0; n < ByteSpace; n++) begin : g_byte
    if (n < PhvByteBase_H) begin : g_b
      assign byte_table[n] = phv_i.b[n];
    end else if (n < PhvByteBase_W) begin : g_h
      assign byte_table[n] = phv_i.h[(n-PhvByteBase_H)/2][15-8*((n-PhvByteBase_H)%2)-:8];
    end else if (n < PhvBytes) begin : g_w
      assign byte_table[n] = phv_i.w[(n-PhvByteBase_W)/4][31-8*((n-PhvByteBase_W)%4)-:8];
    end else begin : g_zero
      assign byte_table[n] = '0;
    end
  end

  assign select = select_bank_q[epoch_i];

  for (genvar i = 0; i < KeyBytes; i++) begin : g_key
    assign key_d[i] = byte_table[select[i]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      epoch1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      epoch1_q <= epoch_i;
    end
  end

  always_ff @(posedge clk_i) begin
    key1_q <= key_d;
  end

  // partial crcs
  // every part is hashed from a zero register, and the parts are shifted
  // into place and joined with the seed term in the next cycle, which is
  // exact because the raw crc register is linear in its start value and data
  logic [KeyBytes-1:0][7:0] masked;
  logic [KeyBytes-1:0][7:0] masked_reverse;
  logic [ExactKeyBytes-1:0][7:0] exact_reverse;
  logic [HashParts-1:0][31:0] part0_d;
  logic [HashParts-1:0][31:0] part1_d;
  logic [HashParts-1:0][31:0] part0_q;
  logic [HashParts-1:0][31:0] part1_q;
  logic [31:0] zero0_d;
  logic [31:0] zero1_d;
  logic [31:0] zero0_q;
  logic [31:0] zero1_q;
  logic [31:0] crc_a_d;
  logic [31:0] crc_b_d;
  logic [31:0] crc_a2_q;
  logic [31:0] crc_b2_q;
  logic [LookupKeyBytes-1:0][7:0] key2_q;
  logic valid2_q;

  for (genvar i = 0; i < KeyBytes; i++) begin : g_mask
    assign masked[i] = mask_bank_q[epoch1_q][i] ? key1_q[i] : 8'h00;
    assign masked_reverse[i] = masked[KeyBytes-1-i];
  end

  for (genvar i = 0; i < ExactKeyBytes; i++) begin : g_exact_reverse
    assign exact_reverse[i] = key1_q[ExactKeyBytes-1-i];
  end

  for (genvar p = 0; p < HashParts; p++) begin : g_part
    logic [31:0] raw0;
    logic [31:0] raw1;

    lgs_crc32 #(
        .BYTES(HashPartBytes)
    ) u_part0 (
        .data_i(masked[p*HashPartBytes+:HashPartBytes]),
        .seed_i(32'hffff_ffff),
        .crc_o (raw0)
    );

    lgs_crc32 #(
        .BYTES(HashPartBytes)
    ) u_part1 (
        .data_i(masked_reverse[p*HashPartBytes+:HashPartBytes]),
        .seed_i(32'hffff_ffff),
        .crc_o (raw1)
    );

    assign part0_d[p] = ~raw0;
    assign part1_d[p] = ~raw1;
  end

  // seed terms, the crc of 64 zero bytes
  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_zero0 (
      .data_i('0),
      .seed_i(seed0_bank_q[epoch1_q]),
      .crc_o (zero0_d)
  );

  lgs_crc32 #(
      .BYTES(KeyBytes)
  ) u_zero1 (
      .data_i('0),
      .seed_i(seed1_bank_q[epoch1_q]),
      .crc_o (zero1_d)
  );

  // exact index pair
  lgs_crc32 #(
      .BYTES(ExactKeyBytes)
  ) u_crc_a (
      .data_i(key1_q[ExactKeyBytes-1:0]),
      .seed_i(seed_a_i),
      .crc_o (crc_a_d)
  );

  lgs_crc32 #(
      .BYTES(ExactKeyBytes)
  ) u_crc_b (
      .data_i(exact_reverse),
      .seed_i(seed_b_i),
      .crc_o (crc_b_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    part0_q  <= part0_d;
    part1_q  <= part1_d;
    zero0_q  <= zero0_d;
    zero1_q  <= zero1_d;
    crc_a2_q <= crc_a_d;
    crc_b2_q <= crc_b_d;
    key2_q   <= key1_q[LookupKeyBytes-1:0];
  end

  // part p is shifted past the parts that follow it
  logic [HashParts-1:0][31:0] shifted0;
  logic [HashParts-1:0][31:0] shifted1;
  logic [31:0] hash0_d;
  logic [31:0] hash1_d;

  for (genvar p = 0; p < HashParts - 1; p++) begin : g_shift
    logic [31:0] zero_crc0;
    logic [31:0] zero_crc1;

    lgs_crc32 #(
        .BYTES(HashPartBytes * (HashParts - 1 - p))
    ) u_shift0 (
        .data_i('0),
        .seed_i(~part0_q[p]),
        .crc_o (zero_crc0)
    );

    lgs_crc32 #(
        .BYTES(HashPartBytes * (HashParts - 1 - p))
    ) u_shift1 (
        .data_i('0),
        .seed_i(~part1_q[p]),
        .crc_o (zero_crc1)
    );

    assign shifted0[p] = ~zero_crc0;
    assign shifted1[p] = ~zero_crc1;
  end

  assign shifted0[HashParts-1] = part0_q[HashParts-1];
  assign shifted1[HashParts-1] = part1_q[HashParts-1];

  always_comb begin
    hash0_d = zero0_q;
    hash1_d = zero1_q;
    for (int unsigned p = 0; p < HashParts; p++) begin
      hash0_d ^= shifted0[p];
      hash1_d ^= shifted1[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    key_o   <= key2_q;
    hash0_o <= hash0_d;
    hash1_o <= hash1_d;
    crc_a_o <= crc_a2_q;
    crc_b_o <= crc_b2_q;
  end

  `LGS_ASSERT(XbarIndexRange_A, xbar_write |-> cfg_i.index < CfgIndexW'(XbarEntries), clk_i,
              !rst_ni)
  `LGS_ASSERT(HashIndexRange_A, hash_write |-> cfg_i.index == '0, clk_i, !rst_ni)
  `LGS_ASSERT(HashChunkRange_A, hash_write |-> cfg_i.chunk < CfgChunkW'(2), clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(ValidKnown_A, valid_o, clk_i, !rst_ni)

endmodule
