// Proof harness of the SECDED encoder and decoder with up to two flipped codeword bits.
module cel_secded_formal #(
    parameter  int unsigned DATA_W  = 64,
    // restrict the proof to clean words (SPLIT = 1) or to the zero data word (SPLIT = 2)
    parameter  int unsigned SPLIT   = 0,
    localparam int unsigned CHECK_W = cel_secded_pkg::hamming_bits(DATA_W) + 1,
    localparam int unsigned CODE_W  = DATA_W + CHECK_W,
    localparam int unsigned POS_W   = $clog2(CODE_W)
) (
    // clock and reset of the concurrent twins only
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [DATA_W-1:0] data_i,
    // up to two codeword bits to flip, each with its own enable
    input  logic              flip_a_i,
    input  logic [ POS_W-1:0] pos_a_i,
    input  logic              flip_b_i,
    input  logic [ POS_W-1:0] pos_b_i,
    output logic [DATA_W-1:0] data_o,
    output logic              single_o,
    output logic              double_o
);
  `include "cel_assert.svh"

  // ENCODE, FLIP, DECODE
  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] error;
  logic [ CODE_W-1:0] received;

  cel_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  always_comb begin
    error = '0;
    if (flip_a_i) error[pos_a_i] = !error[pos_a_i];
    if (flip_b_i) error[pos_b_i] = !error[pos_b_i];
  end

  assign received = {check, data_i} ^ error;

  cel_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_i  (received[DATA_W-1:0]),
      .check_i (received[CODE_W-1:DATA_W]),
      .data_o  (data_o),
      .single_o(single_o),
      .double_o(double_o)
  );

  // PROPERTIES
  // Two enables on one position cancel, which is the clean word again.
  logic legal;
  logic [1:0] weight;
  logic chk_clean;
  logic chk_single;
  logic chk_double;

  assign legal = (pos_a_i < POS_W'(CODE_W)) && (pos_b_i < POS_W'(CODE_W));
  assign weight = 2'(flip_a_i) + 2'(flip_b_i) - ((flip_a_i && flip_b_i && (pos_a_i == pos_b_i)) ? 2'd2 : 2'd0);

  assign chk_clean = (weight != 2'd0) || ((data_o == data_i) && !single_o && !double_o);
  assign chk_single = (weight != 2'd1) || ((data_o == data_i) && single_o && !double_o);
  assign chk_double = (weight != 2'd2) || (double_o && !single_o);

`ifdef FORMAL
  always_comb begin
    assume (legal);
    if (SPLIT == 1) assume (!flip_a_i && !flip_b_i);
    if (SPLIT == 2) assume (data_i == '0);
    CleanPasses : assert (chk_clean);
    SingleCorrected : assert (chk_single);
    DoubleFlagged : assert (chk_double);
  end
`endif

  // concurrent twins for the simulator
  `CEL_ASSERT(CleanPassesSva, legal |-> chk_clean)
  `CEL_ASSERT(SingleCorrectedSva, legal |-> chk_single)
  `CEL_ASSERT(DoubleFlaggedSva, legal |-> chk_double)
endmodule
