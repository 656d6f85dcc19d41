// Branch conditions of the sequencer, with the query results they test.
module cel_seq_cond
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      executing_i,
    input  logic                      issue_i,
    input  unit_e                     unit_i,
    input  logic        [        3:0] op_i,
    input  cond_e                     cond_i,
    input  logic                      negate_i,
    // query results
    input  logic                      mat_done_i,
    input  logic                      tree_done_i,
    input  logic                      pack_done_i,
    input  logic                      mat_tag_hit_i,
    input  logic                      tree_equal_i,
    input  logic                      tree_equal_n_i,
    input  logic                      pack_invalid_i,
    input  logic                      pack_invalid_n_i,
    // job and round
    input  job_t                      job_i,
    input  logic                      job_bad_i,       // both job copies fail their parity
    input  set_cfg_t                  cfg_i,
    input  job_status_e               status_i,
    input  logic        [  MAX_T-1:0] chall2_i,
    input  loop_state_e               loop_i,
    input  logic        [ROUND_W-1:0] round_i,
    input  logic                      path_i,          // round_i + 1, round_i being even
    input  logic                      back_i,          // two paths: the word reaches two steps back
    input  logic                      written_i,
    input  logic                      tail_empty_i,
    output logic                      condition_o,
    output logic                      armed_o,
    output logic                      illegal_o
);

  `include "cel_assert.svh"

  logic op_keygen;
  logic op_import;
  logic op_sign;
  logic op_presign;

  assign op_keygen = (job_i.opcode == 8'(OP_KEYGEN));
  assign op_import = (job_i.opcode == 8'(OP_IMPORT_PK));
  assign op_sign = (job_i.opcode == 8'(OP_SIGN));
  assign op_presign = (job_i.opcode == 8'(OP_PRESIGN));

  // query results
  logic result_tag_hit;
  logic result_equal;
  logic result_invalid;

  cel_seq_result u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .executing_i   (executing_i),
      .issue_i       (issue_i),
      .unit_i        (unit_i),
      .op_i          (op_i),
      .mat_done_i    (mat_done_i),
      .tree_done_i   (tree_done_i),
      .pack_done_i   (pack_done_i),
      .mat_tag_hit_i (mat_tag_hit_i),
      .tree_equal_i    (tree_equal_i),
      .tree_equal_n_i  (tree_equal_n_i),
      .pack_invalid_i  (pack_invalid_i),
      .pack_invalid_n_i(pack_invalid_n_i),
      .tag_hit_o     (result_tag_hit),
      .equal_o       (result_equal),
      .invalid_o     (result_invalid),
      .armed_o       (armed_o),
      .illegal_o     (illegal_o)
  );

  logic               condition;
  logic [ROUND_W-1:0] chall2_round;
  logic               first_round;
  logic               last_pair;

  // COND_FIRST_ROUND of a word marked back is true while the pair two before
  // does not exist: in the first two pairs of a loop over pairs, and after
  // the loop when it had one pair.
  if (PATHS > 1) begin : g_pair
    logic pairs;
    logic early;
    assign chall2_round = {round_i[ROUND_W-1:1], round_i[0] | path_i};
    assign pairs = (loop_i == LOOP_PAIR_FIRST) || (loop_i == LOOP_PAIR_MID) ||
        (loop_i == LOOP_PAIR_LAST) || (loop_i == LOOP_PAIR_ONLY);
    assign early = pairs ? (round_i[ROUND_W-1:2] == '0) : (round_i[ROUND_W-1:1] == '0);
    assign first_round = back_i ? early : ((loop_i == LOOP_FIRST) ||
        (loop_i == LOOP_PAIR_FIRST) || (loop_i == LOOP_PAIR_ONLY));
    assign last_pair = (loop_i == LOOP_PAIR_LAST);
  end else begin : g_single
    logic unused_path;
    assign unused_path  = path_i ^ back_i;
    assign chall2_round = round_i;
    assign first_round  = (loop_i == LOOP_FIRST);
    assign last_pair    = 1'b0;
  end

  always_comb begin
    unique case (cond_i)
      COND_TAG_HIT:      condition = result_tag_hit;
      COND_REVEALED:     condition = chall2_i[chall2_round];
      COND_EQUAL:        condition = result_equal;
      COND_INVALID:      condition = result_invalid;
      COND_VARIANT_G:    condition = (cfg_i.desc.variant == VARIANT_RSDPG);
      COND_MSG_EMPTY:    condition = (job_i.msg_len == '0);
      COND_FAULT:        condition = (status_i == ST_FAULT);
      COND_SLOT_SECRET:  condition = op_keygen || op_import || op_sign || op_presign;
      COND_WRITTEN:      condition = written_i;
      COND_FIRST_ROUND:  condition = first_round;
      COND_TAIL_EMPTY:   condition = tail_empty_i;
      COND_VERIFY_AFTER: condition = job_i.flags[JOB_FLAG_VERIFY_AFTER_SIGN];
      COND_KEEP_SLOT:    condition = (status_i inside {ST_BUS_ERROR, ST_NO_ENTROPY});
      COND_USE_PRESIGN:  condition = job_i.flags[JOB_FLAG_USE_PRESIGN];
      COND_JOB_BAD:      condition = job_bad_i;
      COND_LAST_PAIR:    condition = last_pair;
      COND_PRESIGN:      condition = op_presign;
      COND_SIGNING:      condition = op_sign || op_presign;
      default:           condition = 1'b1;
    endcase
  end

  assign condition_o = condition ^ negate_i;

  `CEL_ASSERT_KNOWN(SeqConditionKnown, condition_o)
endmodule
