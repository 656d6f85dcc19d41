// Results of the sequencer's query commands, held with a complement copy.
module cel_seq_result
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        executing_i,
    input  logic        issue_i,
    input  unit_e       unit_i,
    input  logic  [3:0] op_i,
    input  logic        mat_done_i,
    input  logic        tree_done_i,
    input  logic        pack_done_i,
    input  logic        mat_tag_hit_i,
    input  logic        tree_equal_i,
    input  logic        tree_equal_n_i,
    input  logic        pack_invalid_i,
    input  logic        pack_invalid_n_i,
    output logic        tag_hit_o,
    output logic        equal_o,
    output logic        invalid_o,
    output logic        armed_o,           // a query is being issued
    output logic        illegal_o
);
  `include "cel_assert.svh"

  // copies kept apart in synthesis
  (* keep *)
  logic [2:0] result_q;  // tag hit, equal, invalid
  (* keep *)
  logic [2:0] result_n_q;  // complement copy
  logic [2:0] result_d;
  logic [2:0] result_n_d;
  logic       arm_mat;
  logic       arm_tree;
  logic       arm_pack;
  logic       arm_mat_q;
  logic       arm_tree_q;
  logic       arm_pack_q;

  // MAT_TAG_CHECK, TR_COVER_QUERY, TR_COMPARE and PK_PARSE_END
  assign arm_mat = issue_i && (unit_i == UNIT_MAT) && (op_i == 4'(MAT_TAG_CHECK));
  assign arm_tree = issue_i && (unit_i == UNIT_TREE) &&
      ((op_i == 4'(TR_COVER_QUERY)) || (op_i == 4'(TR_COMPARE)));
  assign arm_pack = issue_i && (unit_i == UNIT_PACK) && (op_i == 4'(PK_PARSE_END));

  // Arming sets the safe answer (miss, not equal, invalid), so a lost capture
  // can never accept a signature. The tree's compare and the parser's flag
  // arrive as complementary pairs and are taken into both copies as they
  // come, so an upset anywhere from the compare to here leaves a pair that
  // is not complementary, which is an illegal state.
  always_comb begin
    result_d   = result_q;
    result_n_d = result_n_q;
    if (arm_mat) begin
      result_d[0]   = 1'b0;
      result_n_d[0] = 1'b1;
    end
    if (arm_tree) begin
      result_d[1]   = 1'b0;
      result_n_d[1] = 1'b1;
    end
    if (arm_pack) begin
      result_d[2]   = 1'b1;
      result_n_d[2] = 1'b0;
    end
    if (arm_mat_q && mat_done_i) begin
      result_d[0]   = mat_tag_hit_i;
      result_n_d[0] = !mat_tag_hit_i;
    end
    if (arm_tree_q && tree_done_i) begin
      result_d[1]   = tree_equal_i;
      result_n_d[1] = tree_equal_n_i;
    end
    if (arm_pack_q && pack_done_i) begin
      result_d[2]   = pack_invalid_i;
      result_n_d[2] = pack_invalid_n_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q   <= 3'b100;
      result_n_q <= 3'b011;
      arm_mat_q  <= 1'b0;
      arm_tree_q <= 1'b0;
      arm_pack_q <= 1'b0;
    end else if (!executing_i) begin
      result_q   <= 3'b100;
      result_n_q <= 3'b011;
      arm_mat_q  <= 1'b0;
      arm_tree_q <= 1'b0;
      arm_pack_q <= 1'b0;
    end else begin
      result_q   <= result_d;
      result_n_q <= result_n_d;
      if (arm_mat) arm_mat_q <= 1'b1;
      else if (mat_done_i) arm_mat_q <= 1'b0;
      if (arm_tree) arm_tree_q <= 1'b1;
      else if (tree_done_i) arm_tree_q <= 1'b0;
      if (arm_pack) arm_pack_q <= 1'b1;
      else if (pack_done_i) arm_pack_q <= 1'b0;
    end
  end

  assign tag_hit_o = result_q[0];
  assign equal_o   = result_q[1];
  assign invalid_o = result_q[2];
  assign armed_o   = arm_mat || arm_tree || arm_pack;
  assign illegal_o = executing_i && ((result_q ^ result_n_q) != '1);

  `CEL_ASSERT(ResultOneArm, $onehot0({arm_mat, arm_tree, arm_pack}))
endmodule
