// Verify side of the tree unit: registers, seed rebuild and Merkle root.
module cel_tree_verify
  import cel_pkg::*;
  import cel_tree_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      abort_i,
    input  set_cfg_t                  cfg_i,
    // commands of this side, in order
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  tree_cmd_t                 cmd_i,
    output logic                      done_o,
    output logic                      equal_o,
    output logic                      equal_n_o,          // complement of equal_o
    // own sponge commands
    output logic                      shake_cmd_valid_o,
    input  logic                      shake_cmd_ready_i,
    output shake_cmd_t                shake_cmd_o,
    input  logic                      shake_done_i,
    // byte streams in
    input  logic                      pack_valid_i,
    output logic                      pack_ready_o,
    input  bs_beat_t                  pack_i,
    input  logic                      sqz_valid_i,
    output logic                      sqz_ready_o,
    input  bs_beat_t                  sqz_i,
    // byte streams out
    output logic                      abs_valid_o,
    input  logic                      abs_ready_i,
    output bs_beat_t                  abs_o,
    output logic                      ff_valid_o,
    input  logic                      ff_ready_i,
    output ff_beat_t                  ff_o,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output bs_beat_t                  out_o,
    input  logic       [   MAX_T-1:0] chall2_i,
    input  logic       [DIGEST_W-1:0] sign_dig_msg_i,     // the Sign side's dig_msg
    output logic       [DIGEST_W-1:0] salt_o,
    output logic                      fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned SEED_DEPTH = 10;
  localparam int unsigned MERKLE_DEPTH = 11;

  typedef enum logic [4:0] {
    S_IDLE,
    S_RECV,
    S_EMIT,
    S_FF,
    S_REF,
    S_WALK,
    S_SEED_POP,
    S_SEED_NEXT,
    S_SP_CMD,
    S_SP_FF,
    S_SP_ABS,
    S_SP_SQZ,
    S_SP_DONE,
    S_PUSH,
    S_MERGE,
    S_COMPARE,
    S_FINISH
  } state_e;

  // what received bytes are for
  typedef enum logic [2:0] {
    RX_REG,
    RX_PAIR,
    RX_CHILDREN,
    RX_LEAF,
    RX_PARENT,
    RX_MID,
    RX_ROOT
  } rx_use_e;

  // SIZES
  logic [5:0] lb;
  logic [WCNT_W-1:0] seed_words;
  logic [WCNT_W-1:0] dig_words;
  logic shake256;
  logic fast;
  logic [NODE_IDX_W-1:0] first_leaf;

  assign lb = cfg_i.lambda_bytes;
  assign seed_words = WCNT_W'(lb >> 3);
  assign dig_words = WCNT_W'(lb >> 2);
  assign shake256 = (cfg_i.desc.lambda != LAMBDA_128);
  assign fast = (cfg_i.desc.tree == TREE_FAST);
  assign first_leaf = NODE_IDX_W'(cfg_i.desc.t) - 1'b1;

  // STATE
  state_e state_q;
  tree_cmd_t cmd_q;
  rx_use_e rx_use_q;
  logic rx_from_sqz_q;
  logic [WCNT_W-1:0] rx_count_q;
  logic [WCNT_W-1:0] word_q;
  logic [1:0] part_q;
  logic [1:0] parts_q;
  emit_kind_e emit_kind_q;
  logic emit_to_pack_q;
  ff_kind_e ff_kind_q;
  // The answer is held as a complementary pair up to the sequencer.
  (* keep *)
  logic equal_q;
  (* keep *)
  logic equal_n_q;
  logic bad_q;  // the rebuilt structure is inconsistent, the compare must fail
  logic sp_done_seen_q;
  shake_cmd_t sp_cmd_q;
  logic sp_use_ff_q;
  logic leaf_from_pair_q;
  logic commit_q;
  logic [NODE_IDX_W-1:0] cur_idx_q;
  logic [3:0] mid_valid_q;

  // FAST TREE GROUPS
  logic [1:0] group;
  logic group_first;
  logic group_last;
  logic groups_load;

  cel_tree_groups u_groups (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (groups_load),
      .t_i    (cfg_i.desc.t),
      .round_i(cmd_q.round),
      .bound_o(),
      .group_o(group),
      .first_o(group_first),
      .last_o (group_last)
  );

  // REFERENCE TREE AND WALKER
  logic ref_build;
  logic ref_build_done;
  logic ref_query;
  logic ref_query_done;
  logic ref_revealed;
  logic ref_starts;
  logic [NODE_IDX_W-1:0] ref_cover;
  logic [NODE_IDX_W-1:0] ref_leaf;
  logic ref_fault;
  logic side_clear;

  cel_tree_ref u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .clear_i      (side_clear),
      .check_i      (state_q != S_IDLE),
      .fast_i       (1'b0),
      .t_i          (cfg_i.desc.t),
      .depth_i      (cfg_i.depth),
      .chall2_i     (chall2_i),
      .build_i      (ref_build),
      .build_done_o (ref_build_done),
      .query_i      (ref_query),
      .query_round_i(cmd_i.round),
      .query_done_o (ref_query_done),
      .revealed_o   (ref_revealed),
      .starts_o     (ref_starts),
      .cover_o      (ref_cover),
      .leaf_o       (ref_leaf),
      .round_leaf_o (),
      .probe_idx_i  ('0),
      .probe_o      (),
      .fault_o      (ref_fault)
  );

  assign fault_o = ref_fault;

  // DATAPATH
  logic stacks_reset;
  logic seed_push;
  logic seed_pop;
  logic [NODE_IDX_W-1:0] seed_top_idx;
  logic [$clog2(SEED_DEPTH+1)-1:0] seed_count;
  logic seed_full;
  logic merkle_push;
  logic merkle_merge;
  logic [NODE_IDX_W-1:0] merkle_top_idx;
  logic [$clog2(MERKLE_DEPTH+1)-1:0] merkle_count;
  logic merkle_full;
  logic merkle_siblings;
  logic [NODE_IDX_W-1:0] merkle_parent;
  logic cmt_equal;
  logic chall2_equal;
  logic cmt_differ;
  logic chall2_differ;
  logic [WORD_W-1:0] emit_word;
  logic rx_fire;
  logic accept;

  cel_tree_verify_data #(
      .SEED_DEPTH  (SEED_DEPTH),
      .MERKLE_DEPTH(MERKLE_DEPTH)
  ) u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (side_clear),
      .stacks_reset_i   (stacks_reset),
      .lb_i             (lb),
      .fast_i           (fast),
      .rx_fire_i        (rx_fire),
      .word_i           (word_q),
      .rx_data_i        (rx_from_sqz_q ? sqz_i.data : pack_i.data),
      .commit_i         (commit_q),
      .commit_reg_i     (commit_q && (rx_use_q == RX_REG)),
      .commit_root_i    (commit_q && (rx_use_q == RX_ROOT)),
      .commit_pair_i    (commit_q && (rx_use_q == RX_PAIR)),
      .commit_mid_i     (commit_q && (rx_use_q == RX_MID) && group_last),
      .reg_sel_i        (cmd_q.reg_sel),
      .group_i          (group),
      .root_from_stack_i(accept && (cmd_i.op == TR_ROOT) && !fast),
      .cur_idx_i        (cur_idx_q),
      .leaf_load_i      (state_q == S_PUSH),
      .leaf_from_pair_i (leaf_from_pair_q),
      .seed_push_i      (seed_push),
      .seed_pop_i       (seed_pop),
      .seed_zero_i      ((state_q == S_SEED_POP) && (seed_count == '0)),
      .merkle_push_i    (merkle_push),
      .merkle_merge_i   (merkle_merge),
      .ref_cover_i      (ref_cover),
      .ref_leaf_i       (ref_leaf),
      .emit_kind_i      (emit_kind_q),
      .part_i           (part_q),
      .msg_from_sign_i  (cmd_q.to_path),
      .sign_dig_msg_i   (sign_dig_msg_i),
      .ff_kind_i        (ff_kind_q),
      .emit_word_o      (emit_word),
      .ff_o             (ff_o),
      .seed_top_idx_o   (seed_top_idx),
      .seed_count_o     (seed_count),
      .seed_full_o      (seed_full),
      .merkle_top_idx_o (merkle_top_idx),
      .merkle_count_o   (merkle_count),
      .merkle_full_o    (merkle_full),
      .merkle_siblings_o(merkle_siblings),
      .merkle_parent_o  (merkle_parent),
      .cmt_equal_o      (cmt_equal),
      .chall2_equal_o   (chall2_equal),
      .cmt_differ_o     (cmt_differ),
      .chall2_differ_o  (chall2_differ),
      .salt_o           (salt_o)
  );

  // STREAM HANDSHAKES
  logic receiving;
  logic rx_valid;
  logic rx_last_word;
  logic rx_done;
  logic emitting;
  logic emit_ready;
  logic emit_fire;
  logic emit_last_word;
  logic emit_last;
  logic ff_fire;

  assign receiving = (state_q == S_RECV) || (state_q == S_SP_SQZ);
  assign rx_valid = rx_from_sqz_q ? sqz_valid_i : pack_valid_i;
  assign pack_ready_o = abort_i || (receiving && !rx_from_sqz_q);
  assign sqz_ready_o = abort_i || (receiving && rx_from_sqz_q);
  assign rx_fire = receiving && rx_valid && !abort_i;
  assign rx_last_word = (word_q + 1'b1 == rx_count_q);
  assign rx_done = rx_fire && rx_last_word;

  assign emitting = (state_q == S_EMIT) || (state_q == S_SP_ABS);
  assign emit_ready = emit_to_pack_q ? out_ready_i : abs_ready_i;
  assign emit_fire = emitting && emit_ready && !abort_i;
  assign emit_last_word = (word_q + 1'b1 == dig_words);
  assign emit_last = emit_last_word && (part_q == parts_q);
  assign ff_fire = ff_valid_o && ff_ready_i;

  always_comb begin
    abs_o = '0;
    abs_o.data = emit_word;
    abs_o.nbytes = 4'd8;
    abs_o.last = emit_last;
    out_o = abs_o;
    abs_valid_o = emitting && !emit_to_pack_q && !abort_i;
    out_valid_o = emitting && emit_to_pack_q && !abort_i;
  end

  assign ff_valid_o = ((state_q == S_FF) || (state_q == S_SP_FF)) && !abort_i;

  // OWN SPONGE COMMANDS
  assign shake_cmd_o = sp_cmd_q;
  assign shake_cmd_valid_o = (state_q == S_SP_CMD) && !abort_i;

  // COMMAND ACCEPT
  assign cmd_ready_o = (state_q == S_IDLE) && !abort_i;
  assign accept = cmd_valid_i && cmd_ready_o;

  // CONTROL
  logic [BUDGET_W-1:0] dig_len;
  logic sp_finished;

  assign dig_len = BUDGET_W'(lb) << 1;
  assign sp_finished = (state_q == S_SP_DONE) && (sp_done_seen_q || shake_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      cmd_q <= '0;
      rx_use_q <= RX_REG;
      rx_from_sqz_q <= 1'b0;
      rx_count_q <= '0;
      word_q <= '0;
      part_q <= '0;
      parts_q <= '0;
      emit_kind_q <= EK_REG;
      emit_to_pack_q <= 1'b0;
      ff_kind_q <= FK_CMT_IN;
      equal_q <= 1'b0;
      equal_n_q <= 1'b1;
      bad_q <= 1'b0;
      sp_done_seen_q <= 1'b0;
      sp_cmd_q <= '0;
      sp_use_ff_q <= 1'b0;
      leaf_from_pair_q <= 1'b0;
      cur_idx_q <= '0;
      mid_valid_q <= '0;
    end else if (abort_i) begin
      state_q <= S_IDLE;
      sp_done_seen_q <= 1'b0;
      word_q <= '0;
      part_q <= '0;
    end else begin
      if ((state_q inside {S_SP_FF, S_SP_ABS, S_SP_SQZ, S_SP_DONE}) && shake_done_i) begin
        sp_done_seen_q <= 1'b1;
      end

      unique case (state_q)
        S_IDLE: begin
          word_q <= '0;
          part_q <= '0;
          if (accept) begin
            cmd_q     <= cmd_i;
            equal_q   <= 1'b0;
            equal_n_q <= 1'b1;
            unique case (cmd_i.op)
              TR_LOAD, TR_CAPTURE: begin
                state_q <= S_RECV;
                rx_use_q <= RX_REG;
                rx_from_sqz_q <= (cmd_i.op == TR_CAPTURE);
                rx_count_q <= dig_words;
              end
              TR_EMIT: begin
                state_q <= S_EMIT;
                emit_kind_q <= EK_REG;
                emit_to_pack_q <= cmd_i.to_pack;
                parts_q <= 2'd0;
              end
              TR_EMIT_CHALL1_IN: begin
                state_q <= S_EMIT;
                emit_kind_q <= EK_CHALL1_IN;
                emit_to_pack_q <= 1'b0;
                parts_q <= 2'd2;
              end
              TR_EMIT_CMT_IN: begin
                state_q   <= S_FF;
                ff_kind_q <= FK_CMT_IN;
              end
              TR_EMIT_SEED_SALT: begin
                state_q   <= S_FF;
                ff_kind_q <= FK_SEED_SALT;
              end
              TR_REF_BUILD: begin
                bad_q <= 1'b0;
                mid_valid_q <= '0;
                state_q <= fast ? S_FINISH : S_REF;
              end
              TR_COVER_QUERY: begin
                if (fast) begin
                  equal_q   <= chall2_i[cmd_i.round];
                  equal_n_q <= !chall2_i[cmd_i.round];
                  state_q   <= S_FINISH;
                end else begin
                  state_q <= S_WALK;
                end
              end
              TR_ROUND_SEED: begin
                if (!fast) begin
                  state_q <= S_WALK;
                end else if (chall2_i[cmd_i.round]) begin
                  state_q <= S_RECV;
                  rx_use_q <= RX_PAIR;
                  rx_from_sqz_q <= 1'b0;
                  rx_count_q <= seed_words + dig_words;
                end else begin
                  state_q <= S_FINISH;
                end
              end
              TR_LEAF: begin
                if (!fast) begin
                  state_q <= S_WALK;
                end else if (chall2_i[cmd_i.round]) begin
                  leaf_from_pair_q <= 1'b1;
                  state_q <= S_PUSH;
                end else begin
                  leaf_from_pair_q <= 1'b0;
                  state_q <= S_RECV;
                  rx_use_q <= RX_LEAF;
                  rx_from_sqz_q <= 1'b1;
                  rx_count_q <= dig_words;
                end
              end
              TR_ROOT: begin
                if (fast) begin
                  if (mid_valid_q != 4'hF) bad_q <= 1'b1;
                  sp_cmd_q <= sponge(shake256, 1'b1, DS_W'(1), ABS_TREE, 1'b1, dig_len);
                  sp_use_ff_q <= 1'b0;
                  rx_use_q <= RX_ROOT;
                  emit_kind_q <= EK_MIDS;
                  emit_to_pack_q <= 1'b0;
                  parts_q <= 2'd3;
                  state_q <= S_SP_CMD;
                end else begin
                  if ((merkle_count != 1) || (merkle_top_idx != '0)) bad_q <= 1'b1;
                  state_q <= S_FINISH;
                end
              end
              TR_COMPARE: state_q <= S_COMPARE;
              TR_CLEAR: begin
                bad_q <= 1'b0;
                mid_valid_q <= '0;
                cur_idx_q <= '0;
                state_q <= S_FINISH;
              end
              default: state_q <= S_FINISH;
            endcase
          end
        end

        S_RECV: begin
          if (rx_fire) begin
            word_q <= word_q + 1'b1;
            if (rx_last_word) begin
              word_q <= '0;
              unique case (rx_use_q)
                RX_PAIR: state_q <= fast ? S_FINISH : S_SEED_NEXT;
                RX_LEAF: state_q <= S_PUSH;
                default: state_q <= S_FINISH;
              endcase
            end
          end
        end

        S_EMIT: begin
          if (emit_fire) begin
            word_q <= word_q + 1'b1;
            if (emit_last_word) begin
              word_q <= '0;
              part_q <= part_q + 1'b1;
              if (part_q == parts_q) state_q <= S_FINISH;
            end
          end
        end

        S_FF: if (ff_fire) state_q <= S_FINISH;

        S_REF: if (ref_build_done) state_q <= S_FINISH;

        S_WALK: begin
          if (ref_query_done) begin
            unique case (cmd_q.op)
              TR_COVER_QUERY: begin
                equal_q   <= ref_revealed && ref_starts;
                equal_n_q <= !(ref_revealed && ref_starts);
                state_q   <= S_FINISH;
              end
              TR_ROUND_SEED: begin
                if (!ref_revealed) begin
                  state_q <= S_FINISH;
                end else if (ref_starts) begin
                  cur_idx_q <= ref_cover;
                  state_q <= S_RECV;
                  rx_use_q <= RX_PAIR;
                  rx_from_sqz_q <= 1'b0;
                  rx_count_q <= seed_words + dig_words;
                end else begin
                  state_q <= S_SEED_POP;
                end
              end
              default: begin
                if (!ref_revealed) begin
                  leaf_from_pair_q <= 1'b0;
                  state_q <= S_RECV;
                  rx_use_q <= RX_LEAF;
                  rx_from_sqz_q <= 1'b1;
                  rx_count_q <= dig_words;
                end else if (ref_starts) begin
                  leaf_from_pair_q <= 1'b1;
                  state_q <= S_PUSH;
                end else begin
                  state_q <= S_FINISH;
                end
              end
            endcase
          end
        end

        S_SEED_POP: begin
          if (seed_count == '0) begin
            bad_q <= 1'b1;
            cur_idx_q <= ref_leaf;
          end else begin
            cur_idx_q <= seed_top_idx;
          end
          state_q <= S_SEED_NEXT;
        end

        // Each expansion moves to the left child, whose index is larger, so
        // the descent ends after at most D sponge calls.
        S_SEED_NEXT: begin
          if (cur_idx_q >= first_leaf) begin
            if (cur_idx_q != ref_leaf) bad_q <= 1'b1;
            state_q <= S_FINISH;
          end else begin
            sp_cmd_q <= sponge(shake256, 1'b0, DS_W'(cur_idx_q), ABS_TREE_FF, 1'b1, dig_len);
            sp_use_ff_q <= 1'b1;
            rx_use_q <= RX_CHILDREN;
            ff_kind_q <= FK_SEED_SALT;
            state_q <= S_SP_CMD;
          end
        end

        S_SP_CMD: begin
          sp_done_seen_q <= 1'b0;
          word_q <= '0;
          part_q <= '0;
          if (shake_cmd_ready_i) state_q <= sp_use_ff_q ? S_SP_FF : S_SP_ABS;
        end

        S_SP_FF: begin
          if (ff_fire) begin
            rx_from_sqz_q <= 1'b1;
            rx_count_q <= dig_words;
            state_q <= (sp_cmd_q.dst0 == SQZ_TREE) ? S_SP_SQZ : S_SP_DONE;
          end
        end

        S_SP_ABS: begin
          if (emit_fire) begin
            word_q <= word_q + 1'b1;
            if (emit_last_word) begin
              word_q <= '0;
              part_q <= part_q + 1'b1;
              if (part_q == parts_q) begin
                rx_from_sqz_q <= 1'b1;
                rx_count_q <= dig_words;
                state_q <= (sp_cmd_q.dst0 == SQZ_TREE) ? S_SP_SQZ : S_SP_DONE;
              end
            end
          end
        end

        S_SP_SQZ: begin
          if (rx_fire) begin
            word_q <= word_q + 1'b1;
            if (rx_last_word) begin
              word_q  <= '0;
              state_q <= S_SP_DONE;
            end
          end
        end

        S_SP_DONE: begin
          if (sp_finished) begin
            sp_done_seen_q <= 1'b0;
            unique case (rx_use_q)
              RX_CHILDREN: begin
                if (seed_full) bad_q <= 1'b1;
                cur_idx_q <= (cur_idx_q << 1) + 1'b1;
                state_q   <= S_SEED_NEXT;
              end
              RX_PARENT: state_q <= S_MERGE;
              RX_MID: begin
                if (group_last) mid_valid_q[group] <= 1'b1;
                state_q <= S_FINISH;
              end
              default:   state_q <= S_FINISH;
            endcase
          end
        end

        S_PUSH: begin
          if (!fast && merkle_full) bad_q <= 1'b1;
          state_q <= S_MERGE;
        end

        // Truncated: hash while the top two entries are siblings. Fast:
        // absorb the leaf into the group context, finishing it at the group's
        // last round.
        S_MERGE: begin
          if (fast) begin
            sp_cmd_q <= sponge(
                shake256, 1'b1, DS_W'(2) + DS_W'(group), ABS_TREE, group_last, dig_len
            );
            sp_cmd_q.resume <= !group_first;
            sp_cmd_q.suspend <= !group_last;
            sp_cmd_q.append_ds <= group_last;
            sp_cmd_q.ctx <= 2'd2;
            sp_use_ff_q <= 1'b0;
            rx_use_q <= RX_MID;
            emit_kind_q <= EK_LEAF;
            emit_to_pack_q <= 1'b0;
            parts_q <= 2'd0;
            state_q <= S_SP_CMD;
          end else if (merkle_siblings) begin
            sp_cmd_q <= sponge(
                shake256, 1'b1, DS_W'(merkle_parent) + 1'b1, ABS_TREE_FF, 1'b1, dig_len
            );
            sp_use_ff_q <= 1'b1;
            rx_use_q <= RX_PARENT;
            ff_kind_q <= FK_MERKLE;
            state_q <= S_SP_CMD;
          end else begin
            state_q <= S_FINISH;
          end
        end

        S_COMPARE: begin
          equal_q   <= cmt_equal && chall2_equal && !bad_q;
          equal_n_q <= cmt_differ || chall2_differ || bad_q;
          state_q   <= S_FINISH;
        end

        S_FINISH: state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // UNIT STARTS
  assign ref_query = accept && !fast && (cmd_i.op inside {TR_COVER_QUERY, TR_ROUND_SEED, TR_LEAF});
  assign ref_build = accept && !fast && (cmd_i.op == TR_REF_BUILD);
  assign stacks_reset = accept && (cmd_i.op == TR_REF_BUILD);
  assign side_clear = accept && (cmd_i.op == TR_CLEAR);
  assign groups_load = accept && (cmd_i.op == TR_REF_BUILD);

  // STACK UPDATES
  assign merkle_push = (state_q == S_PUSH) && !fast && !abort_i;
  assign merkle_merge = sp_finished && (rx_use_q == RX_PARENT) && !abort_i;
  assign seed_pop = (state_q == S_SEED_POP) && (seed_count != '0) && !abort_i;
  assign seed_push = sp_finished && (rx_use_q == RX_CHILDREN) && !abort_i;

  // the buffer is complete one cycle after the last word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_q <= 1'b0;
    else commit_q <= rx_done;
  end

  // OUTPUTS
  assign done_o = (state_q == S_FINISH);
  assign equal_o = equal_q;
  assign equal_n_o = equal_n_q;

  // ASSERTIONS
  `CEL_ASSERT_HANDSHAKE(AbsHold, abs_valid_o, abs_ready_i, abs_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(OutHold, out_valid_o, out_ready_i, out_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(FfHold, ff_valid_o, ff_ready_i, ff_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(ShakeCmdHold, shake_cmd_valid_o, shake_cmd_ready_i, shake_cmd_o, abort_i)
  `CEL_ASSERT_DIS(SqzFullBeats,
                  (sqz_valid_i && sqz_ready_o && !abort_i) |-> (sqz_i.nbytes == 4'd8), abort_i)
  `CEL_ASSERT_DIS(SqzLastOnFinal,
                  (sqz_valid_i && sqz_ready_o && !abort_i) |-> (sqz_i.last == rx_last_word),
                  abort_i)
  `CEL_ASSERT_DIS(
      PackLastOnFinal,
      (pack_valid_i && pack_ready_o && !abort_i && (rx_use_q == RX_REG)) |-> (pack_i.last == rx_last_word),
      abort_i)
  `CEL_ASSERT_DIS(PackFullBeats,
                  (pack_valid_i && pack_ready_o && !abort_i) |-> (pack_i.nbytes == 4'd8), abort_i)
endmodule
