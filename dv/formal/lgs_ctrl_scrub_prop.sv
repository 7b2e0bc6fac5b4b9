module lgs_ctrl_scrub_prop
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter  int unsigned MAX_INTERVAL = 8,
    localparam int unsigned SlotSpacing  = NumPorts + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ScrubIntervalW-1:0] interval_i,
    input logic                      restart_i,

    input logic          cmd_valid_i,
    input lgs_ctrl_req_t cmd_req_i,

    input logic ctrl_req_ready_i
);

  logic          [ScrubIndexW-1:0] index;
  logic                            cmd_ready;
  logic                            ctrl_req_valid;
  lgs_ctrl_req_t                   ctrl_req;

  lgs_ctrl_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interval_i      (interval_i),
      .restart_i       (restart_i),
      .index_o         (index),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_req_i       (cmd_req_i),
      .cmd_ready_o     (cmd_ready),
      .ctrl_req_valid_o(ctrl_req_valid),
      .ctrl_req_o      (ctrl_req),
      .ctrl_req_ready_i(ctrl_req_ready_i)
  );

  lgs_ctrl_scrub_sva #(
      .COUNT_W     ($clog2(2 * MAX_INTERVAL + 1)),
      .CHECK_INPUTS(1'b0)
  ) u_sva (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interval_i      (interval_i),
      .restart_i       (restart_i),
      .index_i         (index),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_req_i       (cmd_req_i),
      .cmd_ready_i     (cmd_ready),
      .ctrl_req_valid_i(ctrl_req_valid),
      .ctrl_req_i      (ctrl_req),
      .ctrl_req_ready_i(ctrl_req_ready_i)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // inputs as the registers and the command engine drive them
  logic          [ScrubIntervalW-1:0] interval_q;
  logic                               cmd_held_q;
  lgs_ctrl_req_t                      cmd_req_q;

  always_ff @(posedge clk_i) begin
    interval_q <= interval_i;
    cmd_held_q <= rst_ni && cmd_valid_i && !cmd_ready;
    cmd_req_q  <= cmd_req_i;
  end

  always_comb begin
    assume (interval_i <= ScrubIntervalW'(MAX_INTERVAL));
    if (rst_ni) begin
      assume (restart_i || interval_i == interval_q);
      assume (!cmd_held_q || cmd_valid_i && cmd_req_i == cmd_req_q);
      assume (!(cmd_valid_i && cmd_req_i.scrub));
    end
  end

  // reached by the cover task
  always_comb begin
    if (rst_ni) begin
      cover (u_sva.steady && u_sva.run_scrubs_q == 2'd2 && u_sva.scrub_accept &&
             interval_i == ScrubIntervalW'(MAX_INTERVAL));
      cover (u_sva.steady && u_sva.run_scrubs_q == 2'd2 && u_sva.scrub_accept &&
             interval_i == ScrubIntervalW'(1) && u_sva.scrub_count_q == ScrubIndexW'(3));
      cover (u_sva.cmd_accept && u_sva.wait_q >= 4'(SlotSpacing));
      cover (u_sva.scrub_accept && u_sva.last_cmd_q && interval_i != '0 &&
             ScrubIntervalW'(u_sva.scrub_age_q) > interval_i);
      cover (u_sva.scrub_issue && u_sva.prior_known_q && u_sva.last_cmd_q);
    end
  end

endmodule
