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

  logic             valid_q;
  logic [WIDTH-1:0] data_q;
  logic             parity_q;

  assign free_o  = !valid_q || ready_i;
  assign valid_o = valid_q;
  assign data_o  = data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      data_q   <= '0;
      parity_q <= 1'b0;
    end else if (clear_i) begin
      // recomputed, so a flagged register is clean again after the abort
      valid_q  <= 1'b0;
      parity_q <= ^data_q;
    end else if (load_i) begin
      valid_q  <= 1'b1;
      data_q   <= data_i;
      parity_q <= !(^data_i);
    end else if (ready_i) begin
      valid_q  <= 1'b0;
      parity_q <= parity_q ^ valid_q;
    end
  end

  // The parity covers the valid bit too and is checked every cycle, so a
  // flipped valid bit cannot offer or drop a command unseen.
  assign parity_error_o = ((^data_q) ^ valid_q) != parity_q;

  `CEL_ASSERT(CmdLoadWhenFree, load_i |-> free_o)
  `CEL_ASSERT_HANDSHAKE(CmdHold, valid_o, ready_i, data_o, clear_i)
  `CEL_ASSERT_KNOWN(CmdValidKnown, valid_o)
endmodule
