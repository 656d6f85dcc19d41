// Scoreboard of commands outstanding per unit, with parity on every count.
module cel_seq_board
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       issue_i,
    input  unit_e      issue_unit_i,
    input  logic       issue_sponge_i,    // tree command that runs its own sponge commands
    input  unit_mask_t done_i,
    output unit_mask_t empty_o,
    output logic       sponge_pending_o,
    output logic       parity_error_o,
    output logic       count_error_o
);
  `include "cel_assert.svh"

  localparam int unsigned TAGS = (1 << COUNT_W) - 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic       [UNITS-1:0][COUNT_W-1:0] count_q;
  logic       [UNITS-1:0][COUNT_W-1:0] count_d;
  (* keep *)
  logic       [UNITS-1:0]              parity_q;
  logic       [UNITS-1:0]              parity_d;
  logic       [ TAGS-1:0]              sponge_q;  // per tree command, oldest in bit 0
  logic       [ TAGS-1:0]              sponge_d;
  logic                                count_error_q;
  unit_mask_t                          issue_onehot;
  unit_mask_t                          underflow;
  unit_mask_t                          overflow;
  unit_mask_t                          parity_bad;

  // COUNTS
  always_comb begin
    issue_onehot = '0;
    if (issue_i) issue_onehot[issue_unit_i] = 1'b1;
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_count
    always_comb begin
      count_d[u] = count_q[u];
      if (issue_onehot[u] && !done_i[u]) count_d[u] = count_q[u] + 1'b1;
      if (!issue_onehot[u] && done_i[u]) count_d[u] = count_q[u] - 1'b1;
      // carried from the stored parity, so a flipped count bit stays flagged
      parity_d[u] = parity_q[u] ^ (^(count_d[u] ^ count_q[u]));
    end

    // a done can only follow a command that the unit already holds
    assign underflow[u] = done_i[u] && (count_q[u] == '0);
    assign overflow[u] = issue_onehot[u] && !done_i[u] && (count_q[u] == COUNT_MAX);
    assign parity_bad[u] = (^count_q[u]) != parity_q[u];
    assign empty_o[u] = (count_q[u] == '0);
  end

  // TREE COMMAND KINDS
  always_comb begin
    logic [COUNT_W-1:0] slot;
    sponge_d = sponge_q;
    slot = count_q[UNIT_TREE];
    if (done_i[UNIT_TREE]) begin
      sponge_d = sponge_q >> 1;
      slot = slot - 1'b1;
    end
    if (issue_onehot[UNIT_TREE] && (slot < COUNT_W'(TAGS))) sponge_d[slot] = issue_sponge_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      parity_q <= '0;
      sponge_q <= '0;
      count_error_q <= 1'b0;
    end else if (clear_i) begin
      count_q <= '0;
      parity_q <= '0;
      sponge_q <= '0;
      count_error_q <= 1'b0;
    end else begin
      count_q <= count_d;
      parity_q <= parity_d;
      sponge_q <= sponge_d;
      count_error_q <= |(underflow | overflow);
    end
  end

  assign sponge_pending_o = |sponge_q;
  assign parity_error_o = |parity_bad;
  // flagged a cycle late, so the issue decision does not depend on it
  assign count_error_o = count_error_q;

  `CEL_ASSERT_DIS(BoardNoUnderflow, ~|underflow, clear_i)
  `CEL_ASSERT_DIS(BoardNoOverflow, ~|overflow, clear_i)
  `CEL_ASSERT(BoardSpongeOnlyTree, (issue_i && issue_sponge_i) |-> (issue_unit_i == UNIT_TREE))
endmodule
