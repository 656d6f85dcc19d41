// Verify-side datapath: receive buffer, registers, seed and Merkle stacks.
module cel_tree_verify_data
  import cel_pkg::*;
  import cel_tree_pkg::*;
#(
    parameter int unsigned SEED_DEPTH   = 10,
    parameter int unsigned MERKLE_DEPTH = 11,
    parameter int unsigned SEED_CNT_W   = $clog2(SEED_DEPTH + 1),
    parameter int unsigned MERKLE_CNT_W = $clog2(MERKLE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic stacks_reset_i,
    input logic [5:0] lb_i,
    input logic fast_i,
    // receive
    input logic rx_fire_i,
    input logic [WCNT_W-1:0] word_i,
    input logic [WORD_W-1:0] rx_data_i,
    input logic commit_i,  // receive buffer complete
    input logic commit_reg_i,  // into register reg_sel_i
    input logic commit_root_i,  // into dig_cmt0
    input logic commit_pair_i,  // node pair of a cover node
    input logic commit_mid_i,  // middle node of the last round of a group
    input tree_reg_e reg_sel_i,
    input logic [1:0] group_i,
    input logic root_from_stack_i,
    // current seed and leaf
    input logic [NODE_IDX_W-1:0] cur_idx_i,
    input logic leaf_load_i,
    input logic leaf_from_pair_i,
    input logic seed_push_i,
    input logic seed_pop_i,
    input logic seed_zero_i,
    // Merkle stack
    input logic merkle_push_i,
    input logic merkle_merge_i,
    input logic [NODE_IDX_W-1:0] ref_cover_i,
    input logic [NODE_IDX_W-1:0] ref_leaf_i,
    // emit and fast-forward
    input emit_kind_e emit_kind_i,
    input logic [1:0] part_i,
    input logic msg_from_sign_i,  // dig_msg of the chall1 input from the Sign side
    input logic [DIGEST_W-1:0] sign_dig_msg_i,
    input ff_kind_e ff_kind_i,
    output logic [WORD_W-1:0] emit_word_o,
    output ff_beat_t ff_o,
    // status
    output logic [NODE_IDX_W-1:0] seed_top_idx_o,
    output logic [SEED_CNT_W-1:0] seed_count_o,
    output logic seed_full_o,
    output logic [NODE_IDX_W-1:0] merkle_top_idx_o,
    output logic [MERKLE_CNT_W-1:0] merkle_count_o,
    output logic merkle_full_o,
    output logic merkle_siblings_o,
    output logic [NODE_IDX_W-1:0] merkle_parent_o,
    output logic cmt_equal_o,
    output logic chall2_equal_o,
    // the same compares formed again, true when the digests differ
    output logic cmt_differ_o,
    output logic chall2_differ_o,
    output logic [DIGEST_W-1:0] salt_o
);
  `include "cel_assert.svh"

  logic [7:0] lb8;
  assign lb8 = 8'(lb_i);

  // REGISTERS
  logic [RX_W-1:0] rx_q;
  logic [VERIFY_REGS-1:0][DIGEST_W-1:0] reg_q;
  logic [SEED_W-1:0] cur_seed_q;
  logic [DIGEST_W-1:0] pair_merkle_q;
  logic [DIGEST_W-1:0] leaf_value_q;
  logic [DIGEST_W-1:0] mid_q[4];

  assign salt_o = reg_q[TREG_SALT];

  // RECEIVE BUFFER VIEWS
  logic [DIGEST_W-1:0] rx_digest;
  logic [  SEED_W-1:0] rx_seed;
  logic [  SEED_W-1:0] rx_right;
  logic [DIGEST_W-1:0] rx_after_seed;

  assign rx_digest = rx_q[DIGEST_W-1:0] & dig_mask(lb_i);
  assign rx_seed = rx_q[SEED_W-1:0] & seed_mask(lb_i);
  assign rx_after_seed = after_seed(rx_q[RX_W-1:128], lb_i) & dig_mask(lb_i);
  assign rx_right = SEED_W'(rx_after_seed) & seed_mask(lb_i);

  // STACKS
  logic [SEED_W-1:0] seed_top_value;
  logic [NODE_IDX_W-1:0] merkle_push_idx;
  logic [DIGEST_W-1:0] merkle_push_value;
  logic [DIGEST_W-1:0] merkle_top_value;
  logic [NODE_IDX_W-1:0] merkle_second_idx;
  logic [DIGEST_W-1:0] merkle_second_value;

  cel_tree_stack #(
      .WIDTH(SEED_W),
      .DEPTH(SEED_DEPTH)
  ) u_seed_stack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .reset_i       (stacks_reset_i),
      .push_i        (seed_push_i),
      .pop_i         (seed_pop_i),
      .merge_i       (1'b0),
      .idx_i         ((cur_idx_i << 1) + NODE_IDX_W'(2)),
      .value_i       (rx_right),
      .top_idx_o     (seed_top_idx_o),
      .top_value_o   (seed_top_value),
      .second_idx_o  (),
      .second_value_o(),
      .count_o       (seed_count_o),
      .full_o        (seed_full_o)
  );

  cel_tree_stack #(
      .WIDTH(DIGEST_W),
      .DEPTH(MERKLE_DEPTH)
  ) u_merkle_stack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .reset_i       (stacks_reset_i),
      .push_i        (merkle_push_i),
      .pop_i         (1'b0),
      .merge_i       (merkle_merge_i),
      .idx_i         (merkle_push_idx),
      .value_i       (merkle_push_value),
      .top_idx_o     (merkle_top_idx_o),
      .top_value_o   (merkle_top_value),
      .second_idx_o  (merkle_second_idx),
      .second_value_o(merkle_second_value),
      .count_o       (merkle_count_o),
      .full_o        (merkle_full_o)
  );

  assign merkle_siblings_o = (merkle_count_o >= 2) && !merkle_top_idx_o[0] &&
      (merkle_top_idx_o != '0) && (merkle_second_idx == merkle_top_idx_o - 1'b1);
  assign merkle_parent_o = merkle_second_idx >> 1;
  assign merkle_push_idx = merkle_merge_i ? merkle_parent_o :
      leaf_from_pair_i ? ref_cover_i : ref_leaf_i;
  assign merkle_push_value = (merkle_push_i && leaf_from_pair_i) ? pair_merkle_q : rx_digest;

  // EMIT WORD
  logic [DIGEST_W-1:0] emit_part;

  always_comb begin
    emit_part = '0;
    unique case (emit_kind_i)
      EK_REG:  emit_part = (32'(reg_sel_i) < VERIFY_REGS) ? reg_q[reg_sel_i] : '0;
      EK_CHALL1_IN: begin
        unique case (part_i)
          2'd0: emit_part = msg_from_sign_i ? sign_dig_msg_i : reg_q[TREG_DIG_MSG];
          2'd1: emit_part = reg_q[TREG_DIG_CMT];
          default: emit_part = reg_q[TREG_SALT];
        endcase
      end
      EK_LEAF: emit_part = leaf_value_q;
      default: emit_part = mid_q[part_i];
    endcase
    emit_word_o = emit_part[word_i[2:0]*WORD_W+:WORD_W];
  end

  // FAST-FORWARD BEAT
  always_comb begin
    ff_o = '0;
    unique case (ff_kind_i)
      FK_CMT_IN: begin
        ff_o.data   = join_digests(reg_q[TREG_DIG_CMT0], reg_q[TREG_DIG_CMT1], lb_i);
        ff_o.nbytes = lb8 << 2;
      end
      FK_SEED_SALT: begin
        ff_o.data   = join_seed_salt(cur_seed_q, reg_q[TREG_SALT], lb_i);
        ff_o.nbytes = (lb8 << 1) + lb8;
      end
      default: begin
        ff_o.data   = join_digests(merkle_second_value, merkle_top_value, lb_i);
        ff_o.nbytes = lb8 << 2;
      end
    endcase
  end

  // DIGEST COMPARE
  assign cmt_equal_o = ((reg_q[TREG_CALC_CMT] ^ reg_q[TREG_DIG_CMT]) & dig_mask(lb_i)) == '0;
  assign chall2_equal_o = ((reg_q[TREG_CALC_CHALL2] ^ reg_q[TREG_DIG_CHALL2]) & dig_mask(
      lb_i
  )) == '0;

  // Written as a second compare of its own, so the verdict pair does not
  // share one compare.
  logic [DIGEST_W-1:0] differ_mask;

  assign differ_mask = dig_mask(lb_i);
  assign cmt_differ_o = (reg_q[TREG_CALC_CMT] & differ_mask) != (reg_q[TREG_DIG_CMT] & differ_mask);
  assign chall2_differ_o = (reg_q[TREG_CALC_CHALL2] & differ_mask) !=
      (reg_q[TREG_DIG_CHALL2] & differ_mask);

  // RECEIVE BUFFER
  always_ff @(posedge clk_i) begin
    if (rx_fire_i) begin
      for (int unsigned w = 0; w < RX_WORDS; w++) begin
        if (word_i == WCNT_W'(w)) begin
          rx_q[w*WORD_W+:WORD_W] <= rx_data_i;
        end
      end
    end
  end

  // REGISTER WRITES
  logic reg_we;
  logic [3:0] reg_waddr;
  logic [DIGEST_W-1:0] reg_wdata;

  always_comb begin
    reg_we = 1'b0;
    reg_waddr = reg_sel_i;
    reg_wdata = rx_digest;
    if (commit_reg_i) reg_we = (32'(reg_sel_i) < VERIFY_REGS);
    if (commit_root_i) begin
      reg_we = 1'b1;
      reg_waddr = TREG_DIG_CMT0;
    end
    if (root_from_stack_i) begin
      reg_we = 1'b1;
      reg_waddr = TREG_DIG_CMT0;
      reg_wdata = merkle_top_value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int unsigned r = 0; r < VERIFY_REGS; r++) reg_q[r] <= '0;
      for (int unsigned g = 0; g < 4; g++) mid_q[g] <= '0;
      cur_seed_q <= '0;
      pair_merkle_q <= '0;
      leaf_value_q <= '0;
    end else begin
      if (reg_we) reg_q[reg_waddr] <= reg_wdata;
      if (commit_pair_i) begin
        cur_seed_q <= rx_seed;
        pair_merkle_q <= rx_after_seed;
      end
      if (commit_mid_i) mid_q[group_i] <= rx_digest;
      if (leaf_load_i && fast_i) leaf_value_q <= leaf_from_pair_i ? pair_merkle_q : rx_digest;
      if (seed_push_i) cur_seed_q <= rx_seed;
      if (seed_pop_i) cur_seed_q <= seed_top_value;
      if (seed_zero_i) cur_seed_q <= '0;
    end
  end

  // ASSERTIONS
  `CEL_ASSERT(CommitOnce, $onehot0({commit_reg_i, commit_root_i, commit_pair_i, commit_mid_i}))
  `CEL_ASSERT(CommitAfterReceive,
              (commit_reg_i || commit_root_i || commit_pair_i || commit_mid_i) |-> commit_i)
endmodule
