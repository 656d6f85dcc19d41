// Extended Hamming SECDED decoder: corrects one bit, flags two.
module cel_secded_dec #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned HAMMING_W = cel_secded_pkg::hamming_bits(DATA_W),
    parameter int unsigned CHECK_W = HAMMING_W + 1
) (
    input  logic [DATA_W-1:0]  data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [DATA_W-1:0]  data_o,
    output logic               single_o,
    output logic               double_o
);
  `include "cel_assert.svh"

  localparam logic [cel_secded_pkg::MAX_HAMMING_W-1:0][cel_secded_pkg::MAX_DATA_W-1:0] MASK =
      cel_secded_pkg::parity_masks(DATA_W);

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      syndrome[j] = check_i[j] ^ (^(data_i & MASK[j][DATA_W-1:0]));
    end
  end

  assign parity_error = (^data_i) ^ (^check_i);

  // flip the data bit whose mask column equals the syndrome
  always_comb begin
    data_o = data_i;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      logic [HAMMING_W-1:0] column;
      for (int unsigned j = 0; j < HAMMING_W; j++) column[j] = MASK[j][i];
      if (parity_error && (syndrome == column)) data_o[i] = ~data_i[i];
    end
  end

  assign single_o = parity_error;
  assign double_o = !parity_error && (syndrome != '0);

  // flags and correction agree
`ifndef SYNTHESIS
  logic [DATA_W-1:0] flipped;
  assign flipped = data_o ^ data_i;
`endif
  `CEL_ASSERT_COMB(SecdedFlagsExclusive, {data_i, check_i}, !(single_o && double_o))
  `CEL_ASSERT_COMB(SecdedCleanPasses, {data_i, check_i}, single_o || double_o || (flipped == '0))
  `CEL_ASSERT_COMB(SecdedDoubleKeeps, {data_i, check_i}, !double_o || (flipped == '0))
  `CEL_ASSERT_COMB(SecdedSingleFlipsOne, {data_i, check_i}, !single_o || ($countones(flipped) <= 1))
endmodule
