// Fast-forward output register of one core, with parity and a complementary valid pair.
module cel_tree_ff_hold
  import cel_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     kill_i,
    input  logic     clear_i,
    input  logic     load_i,
    input  ff_beat_t in_i,
    output logic     empty_o,
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output ff_beat_t out_o,
    output logic     error_o
);
  `include "cel_assert.svh"

  logic valid_q;
  (* keep *) logic valid_n_q;  // complement of valid_q
  ff_beat_t data_q;
  logic parity_q;
  logic valid_d;

  // The beat is offered and a new one taken only while the pair agrees, so a flipped bit can
  // withhold a beat but never offer one.
  assign out_valid_o = valid_q && !valid_n_q;
  assign empty_o = !valid_q && valid_n_q;
  assign out_o = data_q;

  always_comb begin
    valid_d = valid_q;
    if (kill_i || clear_i) valid_d = 1'b0;
    else if (load_i) valid_d = 1'b1;
    else if (out_valid_o && out_ready_i) valid_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      valid_n_q <= 1'b1;
    end else begin
      valid_q   <= valid_d;
      valid_n_q <= !valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kill_i || clear_i) begin
      data_q   <= '0;
      parity_q <= 1'b0;
    end else if (load_i) begin
      data_q   <= in_i;
      parity_q <= ^in_i;
    end
  end

  // CHECK
  assign error_o = (valid_q == valid_n_q) || (valid_q && ((^data_q) != parity_q));

  // ASSERTIONS
  `CEL_ASSERT_DIS(FfHoldLoadEmpty, load_i |-> empty_o, kill_i || clear_i)
  `CEL_ASSERT_HANDSHAKE(FfHoldOut, out_valid_o, out_ready_i, out_o, kill_i || clear_i)
endmodule
