// Scoreboard of commands outstanding per unit, with parity on every count.
module cel_seq_board
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic issue_i,
    input unit_e issue_unit_i,
    input logic issue_sponge_i,  // tree command that runs its own sponge commands
    input logic sponge_core_i,  // core of those sponge commands
    input unit_mask_t done_i,
    output unit_mask_t empty_o,
    output logic [PATHS-1:0] sponge_pending_o,  // per core
    output logic parity_error_o,
    output logic count_error_o
);
  `include "cel_assert.svh"

  // the path-1 units have counts only with two paths
  localparam int unsigned COUNTED = (PATHS > 1) ? UNITS : UNITS_ONE_PATH;
  localparam int unsigned TAGS = (1 << COUNT_W) - 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic       [COUNTED-1:0][COUNT_W-1:0] count_q;
  logic       [COUNTED-1:0][COUNT_W-1:0] count_d;
  (* keep *)
  logic       [COUNTED-1:0]              parity_q;
  logic       [COUNTED-1:0]              parity_d;
  logic       [   TAGS-1:0]              sponge_q;  // per tree command, oldest in bit 0
  logic       [   TAGS-1:0]              sponge_d;
  logic                                  count_error_q;
  unit_mask_t                            issue_onehot;
  logic       [COUNTED-1:0]              underflow;
  logic       [COUNTED-1:0]              overflow;
  logic       [COUNTED-1:0]              parity_bad;

  // COUNTS
  always_comb begin
    issue_onehot = '0;
    if (issue_i) issue_onehot[issue_unit_i] = 1'b1;
  end

  for (genvar u = 0; u < COUNTED; u++) begin : g_count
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

  if (COUNTED < UNITS) begin : g_absent
    logic unused_absent;
    assign empty_o[UNITS-1:COUNTED] = '1;
    assign unused_absent = ^{done_i[UNITS-1:COUNTED], issue_onehot[UNITS-1:COUNTED]};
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

  // TAGS
  if (PATHS > 1) begin : g_sponge_core
    logic [TAGS-1:0] core_q;  // core 1 for each tagged tree command
    logic [TAGS-1:0] core_d;

    always_comb begin
      logic [COUNT_W-1:0] slot;
      core_d = core_q;
      slot   = count_q[UNIT_TREE];
      if (done_i[UNIT_TREE]) begin
        core_d = core_q >> 1;
        slot   = slot - 1'b1;
      end
      if (issue_onehot[UNIT_TREE] && (slot < COUNT_W'(TAGS))) core_d[slot] = sponge_core_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        core_q <= '0;
      end else if (clear_i) begin
        core_q <= '0;
      end else begin
        core_q <= core_d;
      end
    end

    assign sponge_pending_o[0] = |(sponge_q & ~core_q);
    assign sponge_pending_o[1] = |(sponge_q & core_q);
  end else begin : g_sponge_one
    logic unused_core;
    assign unused_core = sponge_core_i;
    assign sponge_pending_o = |sponge_q;
  end
  assign parity_error_o = |parity_bad;
  // flagged a cycle late, so the issue decision does not depend on it
  assign count_error_o  = count_error_q;

  `CEL_ASSERT_DIS(BoardNoUnderflow, ~|underflow, clear_i)
  `CEL_ASSERT_DIS(BoardNoOverflow, ~|overflow, clear_i)
  `CEL_ASSERT(BoardSpongeOnlyTree, (issue_i && issue_sponge_i) |-> (issue_unit_i == UNIT_TREE))
endmodule
