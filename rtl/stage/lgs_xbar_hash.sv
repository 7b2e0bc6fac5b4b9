`include "lgs_assert.svh"

module lgs_xbar_hash
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic        [          StageW-1:0] stage_i,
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

  localparam int unsigned SliceW = $clog2(XbarEntries);

  logic xbar_write;
  logic hash_write;

  assign xbar_write = cfg_i.valid && cfg_i.stage == stage_i && cfg_i.target == CfgXbarSelect;
  assign hash_write = cfg_i.valid && cfg_i.stage == stage_i && cfg_i.target == CfgHashCfg;

  // hash configuration, shadow and two banks
  // chunk 0 of the hash entry holds both seeds and mask bits 31:0, chunk 1 the
  // rest of the mask
  logic [KeyBytes-1:0]               mask_shadow_q;
  logic [         1:0][KeyBytes-1:0] mask_bank_q;
  logic [        31:0]               seed0_shadow_q;
  logic [        31:0]               seed1_shadow_q;
  logic [         1:0][        31:0] seed0_bank_q;
  logic [         1:0][        31:0] seed1_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_shadow_q  <= '0;
      seed0_shadow_q <= '0;
      seed1_shadow_q <= '0;
    end else begin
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
      mask_bank_q  <= '0;
      seed0_bank_q <= '0;
      seed1_bank_q <= '0;
    end else if (commit_i.load) begin
      mask_bank_q[commit_i.bank]  <= mask_shadow_q;
      seed0_bank_q[commit_i.bank] <= seed0_shadow_q;
      seed1_bank_q[commit_i.bank] <= seed1_shadow_q;
    end
  end

  // phv bytes in crossbar order
  logic [PhvBytes-1:0][7:0] phv_bytes;

  for (genvar n = 0; n < PhvBytes; n++) begin : g_byte
    if (n < PhvByteBase_H) begin : g_b
      assign phv_bytes[n] = phv_i.b[n];
    end else if (n < PhvByteBase_W) begin : g_h
      assign phv_bytes[n] = phv_i.h[(n-PhvByteBase_H)/2][15-8*((n-PhvByteBase_H)%2)-:8];
    end else begin : g_w
      assign phv_bytes[n] = phv_i.w[(n-PhvByteBase_W)/4][31-8*((n-PhvByteBase_W)%4)-:8];
    end
  end

  // key select, one slice per configuration entry
  logic [XbarEntries-1:0][XbarEntryBytes-1:0][7:0] key_slices;
  logic valid1_q;
  logic epoch1_q;

  for (genvar j = 0; j < XbarEntries; j++) begin : g_slice
    logic slice_write;

    assign slice_write = xbar_write && cfg_i.index[SliceW-1:0] == SliceW'(j);

    lgs_xbar_slice u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wr_i       (slice_write),
        .wr_select_i(cfg_i.data[XbarEntryBytes*PhvByteW-1:0]),
        .load_i     (commit_i.load),
        .load_bank_i(commit_i.bank),
        .epoch_i    (epoch_i),
        .phv_bytes_i(phv_bytes),
        .key_o      (key_slices[j])
    );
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

  // programmable hashes, hash1 over the key bytes in reverse order
  logic [KeyBytes-1:0][7:0] key1;
  logic [KeyBytes-1:0][7:0] key1_reverse;
  logic [KeyBytes-1:0]      mask;
  logic [KeyBytes-1:0]      mask_reverse;

  assign key1 = key_slices;
  assign mask = mask_bank_q[epoch1_q];

  for (genvar i = 0; i < KeyBytes; i++) begin : g_reverse
    assign key1_reverse[i] = key1[KeyBytes-1-i];
    assign mask_reverse[i] = mask[KeyBytes-1-i];
  end

  lgs_xbar_crc u_hash0 (
      .clk_i (clk_i),
      .key_i (key1),
      .mask_i(mask),
      .seed_i(seed0_bank_q[epoch1_q]),
      .hash_o(hash0_o)
  );

  lgs_xbar_crc u_hash1 (
      .clk_i (clk_i),
      .key_i (key1_reverse),
      .mask_i(mask_reverse),
      .seed_i(seed1_bank_q[epoch1_q]),
      .hash_o(hash1_o)
  );

  // exact index pair
  logic [ExactKeyBytes-1:0][7:0] exact_reverse;
  logic [31:0] crc_a_d;
  logic [31:0] crc_b_d;
  logic [31:0] crc_a2_q;
  logic [31:0] crc_b2_q;

  for (genvar i = 0; i < ExactKeyBytes; i++) begin : g_exact_reverse
    assign exact_reverse[i] = key1[ExactKeyBytes-1-i];
  end

  lgs_crc32 #(
      .BYTES(ExactKeyBytes)
  ) u_crc_a (
      .data_i(key1[ExactKeyBytes-1:0]),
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

  // lookup key and index pair wait for the hashes
  logic [LookupKeyBytes-1:0][7:0] key2_q;
  logic valid2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      valid_o  <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
      valid_o  <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    crc_a2_q <= crc_a_d;
    crc_b2_q <= crc_b_d;
    key2_q   <= key1[LookupKeyBytes-1:0];
    key_o    <= key2_q;
    crc_a_o  <= crc_a2_q;
    crc_b_o  <= crc_b2_q;
  end

  `LGS_ASSERT_INIT(SlicesCoverKey_A, XbarEntries * XbarEntryBytes == KeyBytes)
  `LGS_ASSERT(XbarIndexRange_A, xbar_write |-> cfg_i.index < CfgIndexW'(XbarEntries), clk_i,
              !rst_ni)
  `LGS_ASSERT(HashIndexRange_A, hash_write |-> cfg_i.index == '0, clk_i, !rst_ni)
  `LGS_ASSERT(HashChunkRange_A, hash_write |-> cfg_i.chunk < CfgChunkW'(2), clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(ValidKnown_A, valid_o, clk_i, !rst_ni)

endmodule
