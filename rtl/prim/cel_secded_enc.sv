// Extended Hamming SECDED encoder for any data width.
module cel_secded_enc #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned HAMMING_W = cel_secded_pkg::hamming_bits(DATA_W),
    parameter int unsigned CHECK_W = HAMMING_W + 1
) (
    input  logic [DATA_W-1:0]  data_i,
    output logic [CHECK_W-1:0] check_o
);
  `include "cel_assert.svh"

  localparam logic [cel_secded_pkg::MAX_HAMMING_W-1:0][cel_secded_pkg::MAX_DATA_W-1:0] MASK =
      cel_secded_pkg::parity_masks(DATA_W);

  logic [HAMMING_W-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      hamming[j] = ^(data_i & MASK[j][DATA_W-1:0]);
    end
  end

  // overall parity over data and Hamming bits
  assign check_o = {(^data_i) ^ (^hamming), hamming};

  `CEL_ASSERT_COMB(SecdedEvenWeight, data_i, (^{check_o, data_i}) == 1'b0)
endmodule
