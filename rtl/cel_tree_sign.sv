// Sign side of the tree unit: registers, tree memories, builder and path release.
module cel_tree_sign
  import cel_pkg::*;
  import cel_tree_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      abort_i,
    input  set_cfg_t                  cfg_i,
    // commands of this side, in order
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    output logic                      idle_o,
    input  tree_cmd_t                 cmd_i,
    output logic                      done_o,
    output logic                      equal_o,
    // own sponge commands
    output logic                      shake_cmd_valid_o,
    input  logic                      shake_cmd_ready_i,
    output shake_cmd_t                shake_cmd_o,
    output logic                      shake_core_o,
    output logic                      split_o,            // SeedLeaves on both cores
    input  logic       [   PATHS-1:0] shake_done_i,
    // byte streams in
    input  logic                      rng_valid_i,
    output logic                      rng_ready_o,
    input  bs_beat_t                  rng_i,
    input  logic                      sqz_valid_i,
    output logic                      sqz_ready_o,
    input  bs_beat_t                  sqz_i,
    input  logic                      split_sqz_valid_i,  // core 1's output to the builder
    output logic                      split_sqz_ready_o,
    input  bs_beat_t                  split_sqz_i,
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
    output logic       [DIGEST_W-1:0] salt_o,
    output logic       [DIGEST_W-1:0] dig_msg_o,
    output logic                      dig_msg_valid_o,    // dig_msg holds a digest under its check
    output logic                      sweep_done_o,
    output logic                      fault_o,
    output logic                      ded_o,              // a tree memory read failed its check
    output logic                      sec_o
);
  `include "cel_assert.svh"

  typedef enum logic [3:0] {
    S_IDLE,
    S_RECV,
    S_EMIT,
    S_FF,
    S_REF,
    S_WALK,
    S_READ_REQ,
    S_READ,
    S_HOLD,
    S_BUILD,
    S_CLEAR,
    S_FINISH
  } state_e;

  // SIZES
  logic [5:0] lb;
  logic [7:0] lb8;
  logic [WCNT_W-1:0] seed_words;
  logic [WCNT_W-1:0] dig_words;
  logic shake256;
  logic fast;

  assign lb = cfg_i.lambda_bytes;
  assign lb8 = 8'(lb);
  assign seed_words = WCNT_W'(lb >> 3);
  assign dig_words = WCNT_W'(lb >> 2);
  assign shake256 = (cfg_i.desc.lambda != LAMBDA_128);
  assign fast = (cfg_i.desc.tree == TREE_FAST);

  // STATE
  state_e state_q;
  tree_cmd_t cmd_q;
  logic rx_from_rng_q;
  logic rx_leaf_q;  // received bytes are a Merkle leaf, else a register
  logic [WCNT_W-1:0] words_q;  // words of the current transfer
  logic [WCNT_W-1:0] word_q;
  logic [1:0] part_q;
  logic [1:0] parts_q;
  emit_kind_e emit_kind_q;
  logic emit_to_pack_q;
  (* keep *) logic emit_to_pack_n_q;  // complement of emit_to_pack_q
  ff_kind_e ff_kind_q;
  logic read_merkle_q;
  logic [NODE_IDX_W-1:0] node_addr_q;
  logic equal_q;
  logic fault_q;
  logic mem_fault_q;
  logic commit_q;
  logic build_start_q;

  // REGISTERS AND BUFFERS
  localparam int unsigned DIG_WORDS = DIGEST_W / WORD_W;

  logic [SIGN_REGS-1:0][DIGEST_W-1:0] reg_q;
  logic [DIGEST_W-1:0] rx_q;
  logic [DIG_WORDS-1:0] rx_parity_q;  // one bit per received word
  logic [DIGEST_W-1:0] node_q;  // memory node on its way out
  logic [SEED_W-1:0] cur_seed_q;

  assign salt_o = reg_q[TREG_SALT];
  assign dig_msg_o = reg_q[TREG_DIG_MSG];

  // COMMAND ACCEPT
  logic accept;
  logic mem_ready;
  logic secret_reg;

  assign cmd_ready_o = (state_q == S_IDLE) && mem_ready && !abort_i;
  assign idle_o = (state_q == S_IDLE);
  assign accept = cmd_valid_i && cmd_ready_o;
  assign secret_reg = (cmd_i.reg_sel == TREG_SEED) || (cmd_i.reg_sel == TREG_SEED_E);

  // REFERENCE TREE
  logic ref_build;
  logic ref_build_done;
  logic ref_query;
  logic ref_query_done;
  logic ref_revealed;
  logic ref_starts;
  logic [NODE_IDX_W-1:0] ref_cover;
  logic ref_probe;
  logic ref_fault;
  logic [NODE_IDX_W-1:0] ref_round_leaf;
  logic side_clear;

  cel_tree_ref u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .clear_i      (side_clear),
      .check_i      (state_q != S_IDLE),
      .fast_i       (fast),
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
      .leaf_o       (),
      .round_leaf_o (ref_round_leaf),
      .probe_idx_i  (node_addr_q),
      .probe_o      (ref_probe),
      .fault_o      (ref_fault)
  );

  assign ref_build  = accept && (cmd_i.op == TR_REF_BUILD);
  assign ref_query  = accept && (cmd_i.op inside {TR_COVER_QUERY, TR_EMIT_BODY});
  assign side_clear = accept && (cmd_i.op == TR_CLEAR);

  // FAST TREE GROUPS
  logic [4:0][T_W-1:0] bounds;

  cel_tree_groups u_groups (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (accept && (cmd_i.op inside {TR_SEED_LEAVES, TR_TREE_ROOT})),
      .t_i    (cfg_i.desc.t),
      .round_i('0),
      .bound_o(bounds),
      .group_o(),
      .first_o(),
      .last_o ()
  );

  // BUILDER
  logic build_busy;
  logic build_done;
  logic build_merkle;
  logic build_ff_valid;
  ff_beat_t build_ff;
  logic build_abs_valid;
  bs_beat_t build_abs;
  logic build_sqz_ready;
  logic build_req;
  logic build_we;
  logic [NODE_IDX_W-1:0] build_addr;
  logic [DIGEST_W-1:0] build_wdata;
  logic build_rvalid;
  logic [DIGEST_W-1:0] build_rdata;
  logic build_root_we;
  logic build_error;

  assign build_merkle = (cmd_q.op == TR_TREE_ROOT);

  cel_tree_build #(
      .PATHS(PATHS)
  ) u_build (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .start_i          (build_start_q),
      .merkle_i         (build_merkle),
      .fast_i           (fast),
      .shake256_i       (shake256),
      .lb_i             (lb),
      .t_i              (cfg_i.desc.t),
      .bound_i          (bounds),
      .root_seed_i      (SEED_W'(reg_q[TREG_SEED])),
      .salt_i           (reg_q[TREG_SALT]),
      .busy_o           (build_busy),
      .done_o           (build_done),
      .shake_cmd_valid_o(shake_cmd_valid_o),
      .shake_cmd_ready_i(shake_cmd_ready_i),
      .shake_cmd_o      (shake_cmd_o),
      .shake_core_o     (shake_core_o),
      .split_o          (split_o),
      .shake_done_i     (shake_done_i),
      .ff_valid_o       (build_ff_valid),
      .ff_ready_i       (ff_ready_i),
      .ff_o             (build_ff),
      .abs_valid_o      (build_abs_valid),
      .abs_ready_i      (abs_ready_i),
      .abs_o            (build_abs),
      .sqz_valid_i      (sqz_valid_i),
      .sqz_ready_o      (build_sqz_ready),
      .sqz_i            (sqz_i),
      .split_sqz_valid_i(split_sqz_valid_i),
      .split_sqz_ready_o(split_sqz_ready_o),
      .split_sqz_i      (split_sqz_i),
      .mem_req_o        (build_req),
      .mem_we_o         (build_we),
      .mem_addr_o       (build_addr),
      .mem_wdata_o      (build_wdata),
      .mem_rvalid_i     (build_rvalid),
      .mem_rdata_i      (build_rdata),
      .root_we_o        (build_root_we),
      .error_o          (build_error)
  );

  // TREE MEMORIES
  logic seed_req;
  logic seed_we;
  logic [NODE_IDX_W-1:0] seed_addr;
  logic seed_rvalid;
  logic [SEED_W-1:0] seed_rdata;
  logic seed_ready;
  logic seed_swept;
  logic seed_fault;
  logic seed_sec;
  logic merkle_req;
  logic merkle_we;
  logic [NODE_IDX_W-1:0] merkle_addr;
  logic [DIGEST_W-1:0] merkle_wdata;
  logic merkle_rvalid;
  logic [DIGEST_W-1:0] merkle_rdata;
  logic merkle_ready;
  logic merkle_swept;
  logic merkle_fault;
  logic merkle_sec;
  logic build_seed;
  logic fsm_read;
  logic leaf_write;

  assign build_seed = build_busy && !build_merkle;
  assign fsm_read = (state_q == S_READ_REQ) && !abort_i;
  assign leaf_write = commit_q && rx_leaf_q && !abort_i;

  assign seed_req = build_seed ? build_req : (fsm_read && !read_merkle_q);
  assign seed_we = build_seed && build_we;
  assign seed_addr = build_seed ? build_addr : node_addr_q;

  assign merkle_req = (build_busy && build_merkle) ? build_req :
      ((fsm_read && read_merkle_q) || leaf_write);
  assign merkle_we = (build_busy && build_merkle) ? build_we : leaf_write;
  assign merkle_addr = (build_busy && build_merkle) ? build_addr : node_addr_q;
  assign merkle_wdata = (build_busy && build_merkle) ? build_wdata : (rx_q & dig_mask(lb));

  assign build_rvalid = build_merkle ? merkle_rvalid : seed_rvalid;
  assign build_rdata = build_merkle ? merkle_rdata : DIGEST_W'(seed_rdata);

  cel_tree_mem #(
      .HALVES(1)
  ) u_seed_mem (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (side_clear),
      .ready_o (seed_ready),
      .swept_o (seed_swept),
      .req_i   (seed_req),
      .we_i    (seed_we),
      .addr_i  (seed_addr),
      .wdata_i (SEED_W'(build_wdata)),
      .rvalid_o(seed_rvalid),
      .rdata_o (seed_rdata),
      .fault_o (seed_fault),
      .sec_o   (seed_sec)
  );

  cel_tree_mem #(
      .HALVES(2)
  ) u_merkle_mem (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (side_clear),
      .ready_o (merkle_ready),
      .swept_o (merkle_swept),
      .req_i   (merkle_req),
      .we_i    (merkle_we),
      .addr_i  (merkle_addr),
      .wdata_i (merkle_wdata),
      .rvalid_o(merkle_rvalid),
      .rdata_o (merkle_rdata),
      .fault_o (merkle_fault),
      .sec_o   (merkle_sec)
  );

  assign mem_ready = seed_ready && merkle_ready;
  assign sweep_done_o = seed_swept && merkle_swept;
  assign sec_o = seed_sec || merkle_sec;
  assign fault_o = fault_q || ref_fault;
  assign ded_o = mem_fault_q;

  // STREAM HANDSHAKES
  logic receiving;
  logic rx_valid;
  logic rx_fire;
  logic rx_last_word;
  logic emitting;
  logic emit_fire;
  logic emit_last_word;
  logic emit_last;
  logic fsm_ff_valid;
  logic fsm_ff_fire;
  logic read_back;

  assign receiving = (state_q == S_RECV);
  assign rx_valid = rx_from_rng_q ? rng_valid_i : sqz_valid_i;
  assign rng_ready_o = abort_i || (receiving && rx_from_rng_q);
  assign sqz_ready_o = abort_i || (receiving && !rx_from_rng_q) || build_sqz_ready;
  assign rx_fire = receiving && rx_valid && !abort_i;
  assign rx_last_word = (word_q + 1'b1 == words_q);

  assign emitting = (state_q == S_EMIT);
  assign emit_fire = emitting && (emit_to_pack_q ? out_ready_i : abs_ready_i) && !abort_i;
  assign emit_last_word = (word_q + 1'b1 == words_q);
  assign emit_last = emit_last_word && (part_q == parts_q);

  assign fsm_ff_valid = (state_q == S_FF) && !abort_i;
  assign fsm_ff_fire = fsm_ff_valid && ff_ready_i;
  assign read_back = (state_q == S_READ) && (read_merkle_q ? merkle_rvalid : seed_rvalid);

  // EMIT WORD
  logic [DIGEST_W-1:0] emit_part;
  bs_beat_t fsm_beat;

  always_comb begin
    unique case (emit_kind_q)
      EK_REG:  emit_part = (32'(cmd_q.reg_sel) < SIGN_REGS) ? reg_q[cmd_q.reg_sel] : '0;
      EK_CHALL1_IN: begin
        unique case (part_q)
          2'd0: emit_part = reg_q[TREG_DIG_MSG];
          2'd1: emit_part = reg_q[TREG_DIG_CMT];
          default: emit_part = reg_q[TREG_SALT];
        endcase
      end
      default: emit_part = node_q;
    endcase
    fsm_beat = '0;
    fsm_beat.data = emit_part[word_q[2:0]*WORD_W+:WORD_W];
    fsm_beat.nbytes = 4'd8;
    fsm_beat.last = emit_last;
  end

  // OUTPUT GUARD
  // The secret registers are refused when an emit is taken, but an upset of the register select,
  // the emit kind or the destination during the emit could still route them to the output
  // stream. The output never carries them: their words leave as zeros, the destination is a
  // complement pair that must agree in every cycle of an emit, and either case raises a fault.
  logic out_secret;
  logic dest_bad;
  logic leak_bad;
  bs_beat_t out_beat;

  assign out_secret = (emit_kind_q == EK_REG) && (cmd_q.reg_sel inside {TREG_SEED, TREG_SEED_E});
  assign dest_bad = emitting && (emit_to_pack_q == emit_to_pack_n_q);
  assign leak_bad = dest_bad || (emitting && emit_to_pack_q && out_secret);

  always_comb begin
    out_beat = fsm_beat;
    if (out_secret) out_beat.data = '0;
  end

  assign abs_valid_o = (emitting && !emit_to_pack_q && emit_to_pack_n_q && !abort_i) || build_abs_valid;
  assign abs_o = build_abs_valid ? build_abs : fsm_beat;
  assign out_valid_o = emitting && emit_to_pack_q && !emit_to_pack_n_q && !abort_i;
  assign out_o = out_beat;

  // FAST-FORWARD BEAT
  ff_beat_t fsm_ff;
  logic [SEED_W-1:0] emit_seed;

  // With two paths both rounds of a pair load their seeds before core 0's
  // cmt_1 takes its own, so each core has a seed register.
  if (PATHS > 1) begin : g_core_seed
    logic [SEED_W-1:0] core1_seed_q;

    always_ff @(posedge clk_i) begin
      if (side_clear) begin
        core1_seed_q <= '0;
      end else if (read_back && (cmd_q.op == TR_ROUND_SEED) && cmd_q.core) begin
        core1_seed_q <= seed_rdata & seed_mask(lb);
      end
    end

    assign emit_seed = cmd_q.core ? core1_seed_q : cur_seed_q;
  end else begin : g_one_seed
    assign emit_seed = cur_seed_q;
  end

  always_comb begin
    fsm_ff = '0;
    if (ff_kind_q == FK_CMT_IN) begin
      fsm_ff.data   = join_digests(reg_q[TREG_DIG_CMT0], reg_q[TREG_DIG_CMT1], lb);
      fsm_ff.nbytes = lb8 << 2;
    end else begin
      fsm_ff.data   = join_seed_salt(emit_seed, reg_q[TREG_SALT], lb);
      fsm_ff.nbytes = (lb8 << 1) + lb8;
    end
  end

  assign ff_valid_o = fsm_ff_valid || build_ff_valid;
  assign ff_o = build_ff_valid ? build_ff : fsm_ff;

  // CONTROL
  logic [WCNT_W-1:0] reg_words;
  logic illegal_op;
  logic refused;
  logic release_bad;
  logic hidden_bad;

  assign reg_words = (cmd_i.reg_sel == TREG_SEED) ? seed_words : dig_words;
  assign illegal_op = accept && ((cmd_i.op inside {TR_ROOT, TR_COMPARE}) ||
                                 (32'(cmd_i.reg_sel) >= SIGN_REGS &&
                                  (cmd_i.op inside {TR_LOAD, TR_CAPTURE, TR_EMIT})));
  assign refused = accept && (cmd_i.op == TR_EMIT) && cmd_i.to_pack && secret_reg;
  // the sequencer writes y and v of a round only once the reference tree
  // has confirmed that the round is not revealed
  assign hidden_bad = (state_q == S_WALK) && ref_query_done && (cmd_q.op == TR_COVER_QUERY) &&
      cmd_q.hidden && ref_revealed;
  assign release_bad = (state_q == S_HOLD) &&
      (seed_fault || merkle_fault || mem_fault_q || fault_q || ref_fault ||
       (!read_merkle_q && !ref_probe));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      cmd_q <= '0;
      rx_from_rng_q <= 1'b0;
      rx_leaf_q <= 1'b0;
      words_q <= '0;
      word_q <= '0;
      part_q <= '0;
      parts_q <= '0;
      emit_kind_q <= EK_REG;
      emit_to_pack_q <= 1'b0;
      emit_to_pack_n_q <= 1'b1;
      ff_kind_q <= FK_CMT_IN;
      read_merkle_q <= 1'b0;
      node_addr_q <= '0;
      equal_q <= 1'b0;
      commit_q <= 1'b0;
      build_start_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= S_IDLE;
      word_q <= '0;
      part_q <= '0;
      commit_q <= 1'b0;
      build_start_q <= 1'b0;
    end else begin
      commit_q <= rx_fire && rx_last_word;
      build_start_q <= 1'b0;
      unique case (state_q)
        S_IDLE: begin
          word_q  <= '0;
          part_q  <= '0;
          parts_q <= '0;
          if (accept) begin
            cmd_q   <= cmd_i;
            equal_q <= 1'b0;
            unique case (cmd_i.op)
              TR_LOAD, TR_CAPTURE: begin
                state_q <= illegal_op ? S_FINISH : S_RECV;
                rx_from_rng_q <= (cmd_i.op == TR_LOAD);
                rx_leaf_q <= 1'b0;
                words_q <= reg_words;
              end
              TR_EMIT: begin
                state_q <= (illegal_op || refused) ? S_FINISH : S_EMIT;
                emit_kind_q <= EK_REG;
                emit_to_pack_q <= cmd_i.to_pack;
                emit_to_pack_n_q <= !cmd_i.to_pack;
                words_q <= reg_words;
              end
              TR_EMIT_CHALL1_IN: begin
                state_q <= S_EMIT;
                emit_kind_q <= EK_CHALL1_IN;
                emit_to_pack_q <= 1'b0;
                emit_to_pack_n_q <= 1'b1;
                words_q <= dig_words;
                parts_q <= 2'd2;
              end
              TR_EMIT_CMT_IN, TR_EMIT_SEED_SALT: begin
                state_q   <= S_FF;
                ff_kind_q <= (cmd_i.op == TR_EMIT_CMT_IN) ? FK_CMT_IN : FK_SEED_SALT;
              end
              TR_REF_BUILD: state_q <= S_REF;
              TR_COVER_QUERY, TR_EMIT_BODY: state_q <= S_WALK;
              TR_ROUND_SEED: begin
                state_q <= S_READ_REQ;
                read_merkle_q <= 1'b0;
                node_addr_q <= ref_round_leaf;
              end
              TR_LEAF: begin
                state_q <= S_RECV;
                rx_from_rng_q <= 1'b0;
                rx_leaf_q <= 1'b1;
                words_q <= dig_words;
                node_addr_q <= ref_round_leaf;
              end
              TR_SEED_LEAVES, TR_TREE_ROOT: begin
                state_q <= S_BUILD;
                build_start_q <= 1'b1;
              end
              TR_CLEAR: state_q <= S_CLEAR;
              default: state_q <= S_FINISH;
            endcase
          end
        end

        S_RECV: begin
          if (rx_fire) begin
            word_q <= word_q + 1'b1;
            if (rx_last_word) begin
              word_q  <= '0;
              state_q <= S_FINISH;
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

        S_FF: if (fsm_ff_fire) state_q <= S_FINISH;

        S_REF: if (ref_build_done) state_q <= S_FINISH;

        // TR_EMIT_BODY releases the cover node that round i starts: its seed
        // with reg_sel TREG_SEED, otherwise its Merkle value.
        S_WALK: begin
          if (ref_query_done) begin
            equal_q <= ref_revealed && ref_starts;
            if ((cmd_q.op == TR_EMIT_BODY) && ref_revealed && ref_starts) begin
              state_q <= S_READ_REQ;
              read_merkle_q <= (cmd_q.reg_sel != TREG_SEED);
              node_addr_q <= ref_cover;
            end else begin
              state_q <= S_FINISH;
            end
          end
        end

        S_READ_REQ: state_q <= S_READ;

        S_READ: begin
          if (read_back) state_q <= (cmd_q.op == TR_ROUND_SEED) ? S_FINISH : S_HOLD;
        end

        // The node leaves only once the memory check of its read has passed
        // and, for a seed, only when the reference tree marks the node that
        // was read as revealed, so an upset read address cannot release it.
        S_HOLD: begin
          if (release_bad) begin
            state_q <= S_FINISH;
          end else begin
            state_q <= S_EMIT;
            emit_kind_q <= EK_LEAF;
            emit_to_pack_q <= cmd_q.to_pack || cmd_q.to_path;
            emit_to_pack_n_q <= !(cmd_q.to_pack || cmd_q.to_path);
            words_q <= read_merkle_q ? dig_words : seed_words;
          end
        end

        S_BUILD: if (build_done) state_q <= S_FINISH;

        S_CLEAR: if (mem_ready && !side_clear) state_q <= S_FINISH;

        S_FINISH: state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // FAULTS
  // Both flags stay until the next abort or TR_CLEAR: memory check failures on
  // ded_o, illegal commands, a refused secret emit or release, a revealed
  // round taken as hidden, a failed check of the builder's capture state
  // and a failed check of dig_msg on fault_o. The abort that a raised flag causes
  // clears it, also when no job runs, so an upset flag raises one fault only.
  logic mem_fault;
  logic msg_bad;

  assign mem_fault = seed_fault || merkle_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q     <= 1'b0;
      mem_fault_q <= 1'b0;
    end else if (abort_i || side_clear) begin
      fault_q     <= 1'b0;
      mem_fault_q <= 1'b0;
    end else begin
      if (mem_fault) mem_fault_q <= 1'b1;
      if (illegal_op || refused || (release_bad && !mem_fault && !mem_fault_q) || hidden_bad ||
          leak_bad || build_error || msg_bad) begin
        fault_q <= 1'b1;
      end
    end
  end

  // DATAPATH REGISTERS
  logic reg_we;
  logic [DIGEST_W-1:0] rx_value;

  assign reg_we = commit_q && !rx_leaf_q && !abort_i && (32'(cmd_q.reg_sel) < SIGN_REGS);
  assign rx_value = (cmd_q.reg_sel == TREG_SEED) ? DIGEST_W'(rx_q[SEED_W-1:0] & seed_mask(
      lb
  )) : (rx_q & dig_mask(
      lb
  ));

  always_ff @(posedge clk_i) begin
    if (rx_fire) begin
      rx_q[word_q[2:0]*WORD_W+:WORD_W] <= rx_from_rng_q ? rng_i.data : sqz_i.data;
      rx_parity_q[word_q[2:0]] <= ^(rx_from_rng_q ? rng_i.data : sqz_i.data);
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_clear) begin
      for (int unsigned r = 0; r < SIGN_REGS; r++) reg_q[r] <= '0;
      cur_seed_q <= '0;
      node_q <= '0;
    end else begin
      if (reg_we) reg_q[cmd_q.reg_sel] <= rx_value;
      if (build_root_we) reg_q[TREG_DIG_CMT0] <= build_wdata;
      if (read_back && (cmd_q.op == TR_ROUND_SEED) && !((PATHS > 1) && cmd_q.core)) begin
        cur_seed_q <= seed_rdata & seed_mask(lb);
      end
      if (read_back && (cmd_q.op == TR_EMIT_BODY)) begin
        node_q <= read_merkle_q ? merkle_rdata : DIGEST_W'(seed_rdata);
      end
    end
  end

  // DIG_MSG CHECK
  // The SIGN's dig_msg is read again by the check of verify after sign, long after its capture,
  // so each word keeps the parity taken when it was received. The register holds data from its
  // last word until the next load or capture of dig_msg, clear or abort, and its valid bit is
  // held with its complement.
  logic msg_valid_q;
  (* keep *) logic msg_valid_n_q;  // complement of msg_valid_q
  logic msg_valid_d;
  logic msg_load;
  logic msg_we;
  logic [DIG_WORDS-1:0] msg_parity_q;
  logic [DIG_WORDS-1:0] msg_word_bad;

  assign msg_load = accept && (cmd_i.op inside {TR_LOAD, TR_CAPTURE}) &&
      (cmd_i.reg_sel == TREG_DIG_MSG);
  assign msg_we = reg_we && (cmd_q.reg_sel == TREG_DIG_MSG);

  always_comb begin
    msg_valid_d = msg_valid_q;
    if (abort_i || side_clear) begin
      msg_valid_d = 1'b0;
    end else begin
      if (msg_load) msg_valid_d = 1'b0;
      if (msg_we) msg_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q   <= 1'b0;
      msg_valid_n_q <= 1'b1;
    end else begin
      msg_valid_q   <= msg_valid_d;
      msg_valid_n_q <= !msg_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_clear) msg_parity_q <= '0;
    else if (msg_we) msg_parity_q <= rx_parity_q;
  end

  always_comb begin
    for (int unsigned w = 0; w < DIG_WORDS; w++) begin
      msg_word_bad[w] = (WCNT_W'(w) < dig_words) &&
          ((^reg_q[TREG_DIG_MSG][w*WORD_W+:WORD_W]) != msg_parity_q[w]);
    end
  end

  assign msg_bad = (msg_valid_q == msg_valid_n_q) || (msg_valid_q && (msg_word_bad != '0));
  assign dig_msg_valid_o = msg_valid_q;

  // OUTPUTS
  assign done_o  = (state_q == S_FINISH);
  assign equal_o = equal_q;

  // ASSERTIONS
  `CEL_ASSERT_HANDSHAKE(SignAbsHold, abs_valid_o, abs_ready_i, abs_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(SignOutHold, out_valid_o, out_ready_i, out_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(SignFfHold, ff_valid_o, ff_ready_i, ff_o, abort_i)
  `CEL_ASSERT_DIS(SignRngFullBeats, (rng_valid_i && rng_ready_o) |-> (rng_i.nbytes == 4'd8),
                  abort_i)
  `CEL_ASSERT_DIS(SignRxLastOnFinal,
                  rx_fire |-> ((rx_from_rng_q ? rng_i.last : sqz_i.last) == rx_last_word), abort_i)
  `CEL_ASSERT_DIS(SignBuilderAlone, build_busy |-> (state_q == S_BUILD), abort_i)
  `CEL_ASSERT_DIS(SignOneStreamOwner,
                  !(build_busy && (emitting || receiving || (state_q == S_FF))), abort_i)
  `CEL_ASSERT_DIS(SignChall1MsgHeld,
                  (emitting && (emit_kind_q == EK_CHALL1_IN) && (part_q == 2'd0)) |-> msg_valid_q,
                  abort_i)
  // a seed-tree node leaves only when the reference tree marks it revealed
  `CEL_ASSERT_DIS(SignSeedReleasedRevealed,
                  (emitting && (emit_kind_q == EK_LEAF) && !read_merkle_q) |-> ref_probe, abort_i)
  `CEL_ASSERT_DIS(
      SignNoSecretRegOut,
      out_valid_o && (emit_kind_q == EK_REG) |-> !(cmd_q.reg_sel inside {TREG_SEED, TREG_SEED_E}),
      abort_i)
endmodule
