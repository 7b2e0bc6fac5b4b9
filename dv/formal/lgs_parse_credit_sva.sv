module lgs_parse_credit_sva
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter int unsigned CREDITS = lgs_lane_credits(NumStagesDefault)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             admit_valid_i,
    input logic [   PortW-1:0]              admit_port_i,
    input logic [NumPorts-1:0]              credit_return_i,
    input logic [NumPorts-1:0][CreditW-1:0] credit_i
);

  // frames of each lane admitted and not yet returned, counted at the ports
  logic [NumPorts-1:0][CreditW-1:0] flight_q;
  logic [NumPorts-1:0][CreditW-1:0] flight_d;
  logic                             count_ok;
  logic                             bound_ok;
  logic                             return_ok;

  always_comb begin
    count_ok  = 1'b1;
    bound_ok  = 1'b1;
    return_ok = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      flight_d[p] = flight_q[p] + CreditW'(admit_valid_i && admit_port_i == PortW'(p)) -
                    CreditW'(credit_return_i[p]);

      // the credit of an admission is taken one cycle before the admission leaves
      count_ok = count_ok && (CreditW'(credit_i[p]) + flight_q[p] +
                              CreditW'(admit_valid_i && admit_port_i == PortW'(p)) ==
                              CreditW'(CREDITS));
      bound_ok = bound_ok && flight_d[p] <= CreditW'(CREDITS);
      return_ok = return_ok && (!credit_return_i[p] || flight_q[p] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_d;
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  // a credit is returned only for a frame in flight on its lane. the proof
  // assumes it of the deparser, and the unit testbench checks it.
  CreditReturnOwed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) return_ok)
  else $error("%m: CreditReturnOwed_A");

  CreditFlightBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) bound_ok)
  else $error("%m: CreditFlightBound_A");

  CreditCount_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) count_ok)
  else $error("%m: CreditCount_A");

endmodule
