// PRBS block step

module jw_prbs_gen #(
    parameter int WIDTH = 288,
    parameter int ORDER = 31,
    parameter int TAP   = 28
) (
    input  logic [ORDER-1:0] state_i,
    output logic [WIDTH-1:0] bits_o,
    output logic [ORDER-1:0] state_o
);

  // Extend the sequence bit by bit
  // Bit 0 of the state is the oldest. Each bit reuses earlier results, so the XOR depth grows by
  // one every TAP bits and stays near WIDTH/TAP.
  always_comb begin
    logic [ORDER+WIDTH-1:0] sequence_bits;
    sequence_bits = '0;
    sequence_bits[ORDER-1:0] = state_i;
    for (int k = 0; k < WIDTH; k++) begin
      sequence_bits[ORDER+k] = sequence_bits[ORDER+k-TAP] ^ sequence_bits[k];
    end
    bits_o  = sequence_bits[ORDER+:WIDTH];
    state_o = sequence_bits[WIDTH+:ORDER];
  end

endmodule
