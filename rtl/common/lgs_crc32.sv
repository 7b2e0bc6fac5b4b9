`include "lgs_assert.svh"

module lgs_crc32 #(
  parameter int unsigned BYTES = 16
) (
  input  logic [8*BYTES-1:0] data_i,
  input  logic [31:0]        seed_i,
  output logic [31:0]        crc_o
);

  localparam int unsigned DataW = 8 * BYTES;
  localparam int unsigned InW = DataW + 32;
  localparam logic [31:0] Poly = 32'hedb88320;

  typedef logic [31:0][InW-1:0] matrix_t;

  // symbolic run of the bit-serial reflected crc: row k lists the inputs
  // that reach state bit k
  function automatic matrix_t crc_matrix();
    matrix_t state;
    logic [InW-1:0] feedback;
    for (int unsigned row = 0; row < 32; row++) begin
      state[row] = '0;
      state[row][DataW+row] = 1'b1;
    end
    for (int unsigned i = 0; i < DataW; i++) begin
      feedback = state[0];
      feedback[i] = ~feedback[i];
      for (int unsigned row = 0; row < 31; row++) begin
        state[row] = state[row+1] ^ (Poly[row] ? feedback : '0);
      end
      state[31] = Poly[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t Matrix = crc_matrix();

  logic [InW-1:0] in_bits;

  // zlib inverts the running value on entry and on exit
  assign in_bits = {~seed_i, data_i};

  for (genvar k = 0; k < 32; k++) begin : g_bit
    assign crc_o[k] = ~^(in_bits & Matrix[k]);
  end

endmodule
