module lgs_salu_sva
  import lgs_pkg::*;
  import lgs_salu_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned IndexW = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                       req_valid_i,
    input logic           [IndexW-1:0]                req_index_i,
    input logic           [       1:0][SaluHalfW-1:0] req_opnd_i,
    input lgs_salu_prog_t                             req_prog_i,

    input logic                         ctl_valid_i,
    input lgs_ctrl_op_e                 ctl_op_i,
    input logic         [   IndexW-1:0] ctl_index_i,
    input logic         [SaluWordW-1:0] ctl_wdata_i,

    input logic                         out_valid_i,
    input logic         [SaluHalfW-1:0] out_value_i,
    input logic                         ctl_rvalid_i,
    input logic         [SaluWordW-1:0] ctl_rdata_i,
    input lgs_status_e                  ctl_status_i,
    input lgs_ecc_evt_t                 ecc_evt_i
);

  // the index of the first access after reset is tracked, so its sequential
  // value starts from the zero word of the sweep
  logic                                            tracking_q;
  logic           [     IndexW-1:0]                tracked_q;
  logic                                            lost_q;
  lgs_salu_word_t                                  shadow_q;
  logic           [SaluLatency-1:0]                exp_pkt_q;
  logic           [SaluLatency-1:0]                exp_ctl_q;
  logic           [SaluLatency-1:0][SaluHalfW-1:0] exp_out_q;
  lgs_salu_word_t [SaluLatency-1:0]                exp_word_q;

  logic                                            access;
  logic           [     IndexW-1:0]                access_index;
  logic                                            hit;
  lgs_salu_word_t                                  model_new;
  logic           [  SaluHalfW-1:0]                model_out;
  lgs_salu_word_t                                  shadow_d;

  assign access       = req_valid_i || ctl_valid_i;
  assign access_index = req_valid_i ? req_index_i : ctl_index_i;
  assign hit          = access && (!tracking_q || access_index == tracked_q);

  // sequential read-modify-write of the tracked word
  lgs_salu_alu u_model (
      .prog_i  (req_prog_i),
      .opnd_i  (req_opnd_i),
      .old_i   (shadow_q),
      .new_o   (model_new),
      .out_o   (model_out),
      .modify_o()
  );

  always_comb begin
    shadow_d = shadow_q;
    if (hit && req_valid_i) begin
      shadow_d = model_new;
    end else if (hit && !req_valid_i && ctl_op_i == CtrlRegWrite) begin
      shadow_d = ctl_wdata_i;
    end
  end

  // a double-bit error on the tracked word ends the comparison until reset,
  // because the damaged value is not known here
  logic lost;

  assign lost = ecc_evt_i.valid && ecc_evt_i.dbe && tracking_q && ecc_evt_i.index == 16'(tracked_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      lost_q     <= 1'b0;
      shadow_q   <= '0;
      exp_pkt_q  <= '0;
      exp_ctl_q  <= '0;
      exp_out_q  <= '0;
      exp_word_q <= '0;
    end else begin
      if (access && !tracking_q) begin
        tracking_q <= 1'b1;
        tracked_q  <= access_index;
      end
      lost_q     <= lost_q || lost;
      shadow_q   <= shadow_d;
      exp_pkt_q  <= {exp_pkt_q[SaluLatency-2:0], hit && req_valid_i};
      exp_ctl_q  <= {exp_ctl_q[SaluLatency-2:0], hit && !req_valid_i};
      exp_out_q  <= {exp_out_q[SaluLatency-2:0], model_out};
      exp_word_q <= {exp_word_q[SaluLatency-2:0], shadow_q};
    end
  end

  logic check;

  assign check = !lost_q && !lost;

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  SaluSeqOut_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(check && exp_pkt_q[SaluLatency-1]) || (out_valid_i && out_value_i == exp_out_q[SaluLatency-1]))
  else $error("%m: SaluSeqOut_A");

  SaluSeqRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(check && exp_ctl_q[SaluLatency-1]) ||
      (ctl_rvalid_i && ctl_status_i == StOk && ctl_rdata_i == exp_word_q[SaluLatency-1]))
  else $error("%m: SaluSeqRead_A");

endmodule
