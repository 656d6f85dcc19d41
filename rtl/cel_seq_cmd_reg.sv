// One command holding register of the sequencer with parity.
module cel_seq_cmd_reg #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             load_i,
    input  logic [WIDTH-1:0] data_i,
    output logic             free_o,
    output logic             valid_o,
    input  logic             ready_i,
    output logic [WIDTH-1:0] data_o,
    output logic             parity_error_o
);
  `include "cel_assert.svh"

  // Synthesis would join equal or complementary registers, which removes the
  // check they exist for, so the copies are kept.
  (* keep *)
  logic             valid_q;
  (* keep *)
  logic             valid_n_q;  // complement of valid_q
  logic [WIDTH-1:0] data_q;
  (* keep *)
  logic             parity_q;
  logic             valid;

  // The valid bit is held as a complementary pair, and the unit sees a command
  // only while both agree. A single flipped bit can then withhold a command
  // but never offer one, also while the register is held clear between jobs.
  assign valid   = valid_q && !valid_n_q;
  assign free_o  = !valid || ready_i;
  assign valid_o = valid;
  assign data_o  = data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      valid_n_q <= 1'b1;
      data_q    <= '0;
      parity_q  <= 1'b0;
    end else if (clear_i) begin
      valid_q   <= 1'b0;
      valid_n_q <= 1'b1;
    end else if (load_i) begin
      valid_q   <= 1'b1;
      valid_n_q <= 1'b0;
      data_q    <= data_i;
      parity_q  <= ^data_i;
    end else if (ready_i) begin
      valid_q   <= 1'b0;
      valid_n_q <= 1'b1;
    end
  end

  // The payload parity is checked only while the pair reads valid, which
  // includes the take. A stale payload is never offered, and flagging an
  // upset in it would zeroize every slot for nothing. The pair is checked in
  // every cycle.
  assign parity_error_o = (valid && ((^data_q) != parity_q)) || (valid_q == valid_n_q);

  `CEL_ASSERT(CmdLoadWhenFree, load_i |-> free_o)
  `CEL_ASSERT_HANDSHAKE(CmdHold, valid_o, ready_i, data_o, clear_i)
  `CEL_ASSERT_KNOWN(CmdValidKnown, valid_o)
  `CEL_ASSERT(CmdPairComplement, valid_q != valid_n_q)
  `CEL_ASSERT(CmdOfferedParity, valid_o |-> ((^data_o) == parity_q))
endmodule
