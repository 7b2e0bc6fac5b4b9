module lgs_parse_credit_prop
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                     enable_i,
    input lgs_frame_desc_t [NumPorts-1:0]                           desc_i,
    input logic            [NumPorts-1:0]                           desc_valid_i,
    input logic            [NumPorts-1:0]                           credit_return_i,
    input logic                                                     epoch_i,
    input logic            [   TimeW-1:0]                           time_i,
    input logic            [         1:0][NumPorts-1:0][ShareW-1:0] share_i,
    input logic            [  NumCtx-1:0]                           ctx_active_i,
    input logic            [  NumCtx-1:0]                           ctx_done_i,
    input logic                                                     release_valid_i,
    input logic            [   PortW-1:0]                           release_port_i
);

  localparam int unsigned Credits = lgs_lane_credits(NUM_STAGES);

  logic             [NumPorts-1:0] desc_pop;
  logic                            admit_valid;
  logic             [ EngineW-1:0] admit_engine;
  logic             [  LocalW-1:0] admit_local;
  logic             [    TagW-1:0] admit_tag;
  lgs_parse_admit_t                admit;
  logic                            admit_bank;

  lgs_parse_dispatch #(
      .NUM_STAGES(NUM_STAGES)
  ) u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .desc_i         (desc_i),
      .desc_valid_i   (desc_valid_i),
      .desc_pop_o     (desc_pop),
      .credit_return_i(credit_return_i),
      .epoch_i        (epoch_i),
      .time_i         (time_i),
      .share_i        (share_i),
      .ctx_active_i   (ctx_active_i),
      .ctx_done_i     (ctx_done_i),
      .release_valid_i(release_valid_i),
      .release_port_i (release_port_i),
      .admit_valid_o  (admit_valid),
      .admit_engine_o (admit_engine),
      .admit_local_o  (admit_local),
      .admit_tag_o    (admit_tag),
      .admit_o        (admit),
      .admit_bank_o   (admit_bank)
  );

  lgs_parse_credit_sva #(
      .CREDITS(Credits)
  ) u_sva (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_valid_i  (admit_valid),
      .admit_port_i   (admit.port),
      .credit_return_i(credit_return_i),
      .credit_i       (u_dispatch.credit_q)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // the lanes return a credit only for a frame of their own port that has
  // left the dispatcher, at any time after it. every other input is free.
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        assume (!credit_return_i[p] || u_sva.flight_q[p] != '0);
      end
    end
  end

endmodule
