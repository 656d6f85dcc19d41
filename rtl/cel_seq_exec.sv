// Micro-instruction step of the sequencer: advance, branch, issue and round loop.
module cel_seq_exec
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                      executing_i,
    input  uop_e                      kind_i,
    input  unit_e                     unit_i,
    input  tree_side_e                side_i,
    input  logic        [        3:0] op_i,
    input  unit_mask_t                mask_i,
    input  logic                      prev_i,
    input  logic                      path_i,
    input  logic                      condition_i,
    input  unit_mask_t                free_i,
    input  unit_mask_t                empty_i,
    input  logic        [  PATHS-1:0] sponge_pending_i,
    input  logic        [        1:0] cursor_moved_i,
    input  logic                      pc_load_i,
    input  loop_state_e               loop_i,
    input  logic        [ROUND_W-1:0] round_i,
    input  logic        [ROUND_W-1:0] round_before_last_i,
    // round pairs, used with two paths
    input  logic        [ROUND_W-1:0] pair_before_last_i,
    input  logic                      pair_only_i,          // t <= 2, the first pair is the last
    input  logic                      beyond_i,             // round_i + 1 >= t
    output logic                      advance_o,
    output logic                      taken_o,
    output logic                      issue_o,
    output logic                      sponge_op_o,
    output logic                      sponge_core_o,
    output loop_state_e               loop_o,
    output logic        [ROUND_W-1:0] round_o
);

  `include "cel_assert.svh"

  // tree commands that issue sponge commands of their own
  assign sponge_op_o = (unit_i == UNIT_TREE) &&
      (((side_i == TSIDE_VERIFY) &&
        ((op_i == 4'(TR_ROUND_SEED)) || (op_i == 4'(TR_LEAF)) || (op_i == 4'(TR_ROOT)))) ||
       ((side_i == TSIDE_SIGN) &&
        ((op_i == 4'(TR_SEED_LEAVES)) || (op_i == 4'(TR_TREE_ROOT)))));

  // With two paths the Verify side's tree hashing runs on core 1.
  assign sponge_core_o = (PATHS > 1) && (side_i == TSIDE_VERIFY);

  logic unit_free;
  logic issue_ok;
  logic sponge_blocked;

  always_comb begin
    unit_free = 1'b0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (unit_i == unit_e'(u)) unit_free = free_i[u];
    end
  end

  // no sponge command while cel_tree holds one that issues its own on the same core
  if (PATHS > 1) begin : g_sponge_two
    assign sponge_blocked = ((unit_i == UNIT_SHAKE) && sponge_pending_i[0]) ||
        ((unit_i == UNIT_SHAKE1) && sponge_pending_i[PATHS-1]);
  end else begin : g_sponge_one
    assign sponge_blocked = (unit_i == UNIT_SHAKE) && sponge_pending_i[0];
  end

  assign issue_ok = unit_free && !sponge_blocked &&
      !((cursor_moved_i != '0) && ((unit_i == UNIT_READ) || (unit_i == UNIT_WRITE)));

  // A path-1 word of round t or later (odd t) does nothing: an issue is not
  // made, a wait does not wait and a jump is not taken.
  logic skip;
  logic paired;

  assign skip = (PATHS > 1) && path_i && !prev_i && beyond_i &&
      ((kind_i == UOP_ISSUE) || (kind_i == UOP_WAIT) || (kind_i == UOP_JUMP));
  assign paired = (PATHS > 1) && ((loop_i == LOOP_PAIR_FIRST) || (loop_i == LOOP_PAIR_MID));

  logic loop_start;
  logic loop_next;

  always_comb begin
    loop_o = loop_i;
    round_o = round_i;
    advance_o = 1'b0;
    taken_o = 1'b0;
    issue_o = 1'b0;
    loop_start = 1'b0;
    loop_next = 1'b0;

    // micro-instruction
    if (executing_i) begin
      unique case (kind_i)
        UOP_ISSUE: begin
          advance_o = issue_ok;
          issue_o   = issue_ok;
        end
        UOP_WAIT, UOP_END: advance_o = ((empty_i | ~mask_i) == '1);
        UOP_JUMP: begin
          advance_o = 1'b1;
          taken_o   = condition_i;
        end
        UOP_LOOP_START: begin
          advance_o  = 1'b1;
          loop_start = 1'b1;
        end
        UOP_LOOP_NEXT: begin
          advance_o = 1'b1;
          loop_next = 1'b1;
        end
        UOP_CURSOR: advance_o = !cursor_moved_i[0];
        default: advance_o = 1'b0;
      endcase

      if (skip) begin
        advance_o = 1'b1;
        issue_o   = 1'b0;
        taken_o   = 1'b0;
      end

      if (loop_start) begin
        round_o = '0;
        loop_o  = LOOP_FIRST;
        if ((PATHS > 1) && path_i) loop_o = pair_only_i ? LOOP_PAIR_ONLY : LOOP_PAIR_FIRST;
      end

      if (loop_next) begin
        if ((loop_i == LOOP_LAST) ||
            ((PATHS > 1) && ((loop_i == LOOP_PAIR_LAST) || (loop_i == LOOP_PAIR_ONLY)))) begin
          loop_o = LOOP_OFF;
        end else if (paired) begin
          round_o = round_i + ROUND_W'(2);
          loop_o  = (round_i == pair_before_last_i) ? LOOP_PAIR_LAST : LOOP_PAIR_MID;
          taken_o = 1'b1;
        end else begin
          round_o = round_i + 1'b1;
          loop_o  = (round_i == round_before_last_i) ? LOOP_LAST : LOOP_MID;
          taken_o = 1'b1;
        end
      end
    end

    // a program starts outside any loop
    if (pc_load_i) loop_o = LOOP_OFF;
  end

  `CEL_ASSERT_COMB(SeqIssueAdvances, {issue_o, advance_o}, !issue_o || advance_o)
endmodule
