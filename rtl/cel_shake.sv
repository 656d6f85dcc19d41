// SHAKE-128/256 sponge with lockstep shadow state and suspended contexts.
module cel_shake
  import cel_pkg::*;
  import cel_shake_pkg::*;
#(
    parameter int unsigned KECCAK_ROUNDS = KECCAK_ROUNDS_DEFAULT
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       abort_i,
    // commands from cel_seq
    input  logic       seq_cmd_valid_i,
    output logic       seq_cmd_ready_o,
    input  shake_cmd_t seq_cmd_i,
    output logic       seq_done_o,
    // commands from cel_tree
    input  logic       tree_cmd_valid_i,
    output logic       tree_cmd_ready_o,
    input  shake_cmd_t tree_cmd_i,
    output logic       tree_done_o,
    // absorb sources
    input  logic       dma_valid_i,
    output logic       dma_ready_o,
    input  bs_beat_t   dma_i,
    input  logic       pack_valid_i,
    output logic       pack_ready_o,
    input  bs_beat_t   pack_i,
    input  logic       tree_valid_i,
    output logic       tree_ready_o,
    input  bs_beat_t   tree_i,
    input  logic       tree_ff_valid_i,
    output logic       tree_ff_ready_o,
    input  ff_beat_t   tree_ff_i,
    input  logic       key_secret_valid_i,
    output logic       key_secret_ready_o,
    input  bs_beat_t   key_secret_i,
    input  logic       key_public_valid_i,
    output logic       key_public_ready_o,
    input  bs_beat_t   key_public_i,
    // squeeze sinks
    output logic       fifo_p_valid_o,
    input  logic       fifo_p_ready_i,
    output bs_beat_t   fifo_p_o,
    output logic       fifo_z_valid_o,
    input  logic       fifo_z_ready_i,
    output bs_beat_t   fifo_z_o,
    output logic       fifo_c_valid_o,
    input  logic       fifo_c_ready_i,
    output bs_beat_t   fifo_c_o,
    output logic       tree_sqz_valid_o,
    input  logic       tree_sqz_ready_i,
    output bs_beat_t   tree_sqz_o,
    output logic       keys_sqz_valid_o,
    input  logic       keys_sqz_ready_i,
    output bs_beat_t   keys_sqz_o,
    // status
    output logic       busy_o,
    // main and shadow state differ
    output logic       fault_o,
    // a parity check on a context, a buffer or the control failed
    output logic       parity_fault_o
);

  `include "cel_assert.svh"

  localparam int unsigned CONTEXTS = 3;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  sponge_phase_e                   phase_q;
  shake_cmd_t                      cmd_q;
  logic                            lockstep_q;
  logic                            load_q;  // state takes zero or a context
  logic                            resume_hit_q;
  logic                            wipe_q;  // zero state and buffers
  logic                            fault_q;

  logic                            awake_q;
  logic                            drop;  // abort: every input taken and dropped
  logic                            accept;
  logic          [            1:0] new_ctx;
  logic                            new_resume;
  logic                            new_resume_hit;

  logic          [    STATE_W-1:0] ctx_state_sel;
  logic          [      POS_W-1:0] ctx_pos_sel;
  logic                            ctx_rate256_sel;
  logic                            ctx_error;
  logic                            absorb_error;
  logic                            squeeze_error;
  logic                            save;
  logic          [    STATE_W-1:0] save_state;

  logic                            perm_q;
  logic          [ROUND_IDX_W-1:0] cycle_q;
  logic                            perm_start;
  logic                            core_load;
  logic          [    STATE_W-1:0] core_load_state;
  logic                            core_step;
  logic          [ RATE_MAX_W-1:0] core_absorb;
  logic          [    STATE_W-1:0] main_state;
  logic          [    STATE_W-1:0] shadow_state;
  logic                            shadow_enable;
  logic                            mismatch;

  logic                            src_valid;
  bs_beat_t                        src_beat;
  logic                            src_stream;
  logic                            src_ready;
  logic                            beat_fire;
  logic                            tail_fire;
  logic                            ff_fire;
  logic                            can_write;
  logic                            write;
  logic          [           63:0] write_data;
  logic          [            3:0] write_bytes;
  logic          [           63:0] tail_word;
  logic          [      POS_W-1:0] pos;
  logic                            full;
  logic                            full_next;
  logic                            over_next;
  logic          [ RATE_MAX_W-1:0] block;
  logic                            take_block_q;
  logic                            take_final_q;
  logic                            take;

  logic                            squeeze_start;
  logic                            squeeze_load;
  logic                            squeeze_can_load;
  logic                            squeeze_take;
  logic                            squeeze_finish;
  logic                            squeeze_done;
  logic                            out_empty;
  logic                            out_valid;
  logic                            out_ready;
  bs_beat_t                        out_beat;
  squeeze_dst_e                    out_dst;

  // ---------------------------------------------------------------------------
  // COMMANDS, PHASE AND SCHEDULE
  // ---------------------------------------------------------------------------
  cel_shake_ctrl #(
      .KECCAK_ROUNDS(KECCAK_ROUNDS),
      .CONTEXTS     (CONTEXTS)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_i           (abort_i),
      .seq_cmd_valid_i   (seq_cmd_valid_i),
      .seq_cmd_ready_o   (seq_cmd_ready_o),
      .seq_cmd_i         (seq_cmd_i),
      .seq_done_o        (seq_done_o),
      .tree_cmd_valid_i  (tree_cmd_valid_i),
      .tree_cmd_ready_o  (tree_cmd_ready_o),
      .tree_cmd_i        (tree_cmd_i),
      .tree_done_o       (tree_done_o),
      .awake_o           (awake_q),
      .drop_o            (drop),
      .accept_o          (accept),
      .new_ctx_o         (new_ctx),
      .new_resume_o      (new_resume),
      .new_resume_hit_i  (new_resume_hit),
      .new_rate256_i     (ctx_rate256_sel),
      .phase_o           (phase_q),
      .cmd_o             (cmd_q),
      .lockstep_o        (lockstep_q),
      .load_o            (load_q),
      .resume_hit_o      (resume_hit_q),
      .wipe_o            (wipe_q),
      .beat_fire_i       (beat_fire),
      .beat_last_i       (src_beat.last),
      .tail_fire_i       (tail_fire),
      .ff_fire_i         (ff_fire),
      .full_i            (full),
      .full_next_i       (full_next),
      .over_next_i       (over_next),
      .squeeze_can_load_i(squeeze_can_load),
      .squeeze_finish_i  (squeeze_finish),
      .squeeze_done_i    (squeeze_done),
      .out_empty_i       (out_empty),
      .perm_o            (perm_q),
      .perm_start_o      (perm_start),
      .cycle_o           (cycle_q),
      .take_block_o      (take_block_q),
      .take_final_o      (take_final_q),
      .take_o            (take),
      .save_o            (save),
      .squeeze_start_o   (squeeze_start),
      .squeeze_load_o    (squeeze_load),
      .absorb_error_i    (absorb_error),
      .squeeze_error_i   (squeeze_error),
      .ctx_error_i       (ctx_error),
      .parity_fault_o    (parity_fault_o)
  );

  // ---------------------------------------------------------------------------
  // CONTEXTS
  // ---------------------------------------------------------------------------
  // A suspended context keeps the partly filled block XORed into its state.
  assign save_state = main_state ^ STATE_W'(block);

  cel_shake_ctx #(
      .CONTEXTS(CONTEXTS)
  ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (abort_i),
      .save_i          (save),
      .save_ctx_i      (cmd_q.ctx),
      .save_state_i    (save_state),
      .save_pos_i      (pos),
      .save_rate256_i  (cmd_q.shake256),
      .new_ctx_i       (new_ctx),
      .new_resume_i    (new_resume),
      .new_resume_hit_o(new_resume_hit),
      .new_pos_o       (ctx_pos_sel),
      .new_rate256_o   (ctx_rate256_sel),
      .load_ctx_i      (cmd_q.ctx),
      .load_state_o    (ctx_state_sel),
      .load_check_i    (load_q && resume_hit_q),
      .check_i         (awake_q),
      .error_o         (ctx_error)
  );

  // ---------------------------------------------------------------------------
  // ABSORB SOURCES
  // ---------------------------------------------------------------------------
  always_comb begin
    src_valid = 1'b0;
    src_beat  = '0;
    unique case (cmd_q.src)
      ABS_DMA: begin
        src_valid = dma_valid_i;
        src_beat  = dma_i;
      end
      ABS_PACK: begin
        src_valid = pack_valid_i;
        src_beat  = pack_i;
      end
      ABS_TREE: begin
        src_valid = tree_valid_i;
        src_beat  = tree_i;
      end
      ABS_KEY_SECRET: begin
        src_valid = key_secret_valid_i;
        src_beat  = key_secret_i;
      end
      ABS_KEY_PUBLIC: begin
        src_valid = key_public_valid_i;
        src_beat  = key_public_i;
      end
      default: ;
    endcase
  end

  assign src_stream = cmd_q.src inside {ABS_DMA, ABS_PACK, ABS_TREE, ABS_KEY_SECRET, ABS_KEY_PUBLIC};
  assign can_write = !full || take_block_q;
  assign src_ready = (phase_q == PH_ABSORB) && src_stream && can_write;
  assign beat_fire = src_valid && src_ready;
  assign tail_fire = (phase_q == PH_TAIL) && can_write;
  assign tree_ff_ready_o = drop || (phase_q == PH_ABSORB && cmd_q.src == ABS_TREE_FF);
  assign ff_fire = tree_ff_valid_i && (phase_q == PH_ABSORB) && (cmd_q.src == ABS_TREE_FF);

  assign dma_ready_o = drop || (src_ready && cmd_q.src == ABS_DMA);
  assign pack_ready_o = drop || (src_ready && cmd_q.src == ABS_PACK);
  assign tree_ready_o = drop || (src_ready && cmd_q.src == ABS_TREE);
  assign key_secret_ready_o = drop || (src_ready && cmd_q.src == ABS_KEY_SECRET);
  assign key_public_ready_o = drop || (src_ready && cmd_q.src == ABS_KEY_PUBLIC);

  assign tail_word = cmd_q.append_ds ? {40'b0, PAD_FIRST, cmd_q.ds} : {56'b0, PAD_FIRST};
  assign write = beat_fire || tail_fire;
  assign write_data = tail_fire ? tail_word : src_beat.data;
  assign write_bytes = tail_fire ? (cmd_q.append_ds ? 4'd3 : 4'd1) : src_beat.nbytes;

  cel_shake_absorb u_absorb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .shake256_i   (cmd_q.shake256),
      .clear_i      (wipe_q),
      .start_i      (accept),
      .start_pos_i  (new_resume_hit ? ctx_pos_sel : '0),
      .write_i      (write),
      .write_data_i (write_data),
      .write_bytes_i(write_bytes),
      .ff_load_i    (ff_fire),
      .ff_i         (tree_ff_i),
      .ds_en_i      (cmd_q.append_ds),
      .ds_i         (cmd_q.ds),
      .take_i       (take),
      .final_i      (take_final_q),
      .pos_o        (pos),
      .full_o       (full),
      .full_next_o  (full_next),
      .over_next_o  (over_next),
      .block_o      (block),
      .check_i      (awake_q),
      .live_i       (phase_q != PH_IDLE),
      .fresh_i      (load_q),
      .error_o      (absorb_error)
  );

  // ---------------------------------------------------------------------------
  // MAIN AND SHADOW CORES
  // ---------------------------------------------------------------------------
  // Every select of the two states comes from a flop or a short path from
  // flops: a command loads its start state in the cycle after it is accepted,
  // and the state is wiped in the cycle after it finishes or aborts.
  assign core_load = load_q || wipe_q;
  assign core_load_state = (load_q && resume_hit_q) ? ctx_state_sel : '0;
  assign core_step = perm_start || perm_q;
  assign core_absorb = (take || save) ? block : '0;
  assign shadow_enable = lockstep_q || wipe_q;

  // Synthesis must keep the two cores apart, or the compare below folds to a
  // constant. Both instances carry keep_hierarchy, and the shadow has its own
  // enable, so its flops are never equivalent to the main ones.
  (* keep_hierarchy = "yes" *)
  cel_shake_core #(
      .KECCAK_ROUNDS(KECCAK_ROUNDS)
  ) u_main (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (1'b1),
      .load_i      (core_load),
      .load_state_i(core_load_state),
      .step_i      (core_step),
      .cycle_i     (cycle_q),
      .absorb_i    (core_absorb),
      .state_o     (main_state)
  );

  (* keep_hierarchy = "yes" *)
  cel_shake_core #(
      .KECCAK_ROUNDS(KECCAK_ROUNDS)
  ) u_shadow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (shadow_enable),
      .load_i      (core_load),
      .load_state_i(core_load_state),
      .step_i      (core_step),
      .cycle_i     (cycle_q),
      .absorb_i    (core_absorb),
      .state_o     (shadow_state)
  );

  // LOCKSTEP COMPARE
  // The registered states are the next states of the previous cycle, so the
  // flag rises one cycle after the cores diverge.
  assign mismatch = lockstep_q && !load_q && (main_state != shadow_state);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fault_q <= 1'b0;
    else if (abort_i) fault_q <= 1'b0;
    else if (mismatch) fault_q <= 1'b1;
  end

  assign fault_o = fault_q;

  // ---------------------------------------------------------------------------
  // SQUEEZE
  // ---------------------------------------------------------------------------
  cel_shake_squeeze u_squeeze (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .shake256_i (cmd_q.shake256),
      .abort_i    (abort_i),
      .wipe_i     (wipe_q),
      .start_i    (squeeze_start),
      .dst0_i     (cmd_q.dst0),
      .len0_i     (cmd_q.len0),
      .dst1_i     (cmd_q.dst1),
      .len1_i     (cmd_q.len1),
      .load_i     (squeeze_load),
      .block_i    (main_state[RATE_MAX_W-1:0]),
      .can_load_o (squeeze_can_load),
      .take_o     (squeeze_take),
      .finish_o   (squeeze_finish),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_beat),
      .out_dst_o  (out_dst),
      .done_o     (squeeze_done),
      .empty_o    (out_empty),
      .stop_i     (fault_q || parity_fault_o),
      .check_i    (awake_q),
      .error_o    (squeeze_error)
  );

  always_comb begin
    unique case (out_dst)
      SQZ_FIFO_P: out_ready = fifo_p_ready_i;
      SQZ_FIFO_Z: out_ready = fifo_z_ready_i;
      SQZ_FIFO_C: out_ready = fifo_c_ready_i;
      SQZ_TREE:   out_ready = tree_sqz_ready_i;
      SQZ_KEYS:   out_ready = keys_sqz_ready_i;
      default:    out_ready = 1'b1;
    endcase
  end

  // Each sink sees data only while the output is its own.
  assign fifo_p_valid_o = !abort_i && out_valid && (out_dst == SQZ_FIFO_P);
  assign fifo_z_valid_o = !abort_i && out_valid && (out_dst == SQZ_FIFO_Z);
  assign fifo_c_valid_o = !abort_i && out_valid && (out_dst == SQZ_FIFO_C);
  assign tree_sqz_valid_o = !abort_i && out_valid && (out_dst == SQZ_TREE);
  assign keys_sqz_valid_o = !abort_i && out_valid && (out_dst == SQZ_KEYS);
  assign fifo_p_o = (out_dst == SQZ_FIFO_P) ? out_beat : '0;
  assign fifo_z_o = (out_dst == SQZ_FIFO_Z) ? out_beat : '0;
  assign fifo_c_o = (out_dst == SQZ_FIFO_C) ? out_beat : '0;
  assign tree_sqz_o = (out_dst == SQZ_TREE) ? out_beat : '0;
  assign keys_sqz_o = (out_dst == SQZ_KEYS) ? out_beat : '0;

  // ---------------------------------------------------------------------------
  // BUSY
  // ---------------------------------------------------------------------------
  assign busy_o = core_step || write || ff_fire || take || squeeze_load || squeeze_take || save
      || (load_q && resume_hit_q);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // handshakes, where a fault flag withdraws an output beat
  `CEL_ASSERT_HANDSHAKE(DmaInHold, dma_valid_i, dma_ready_o, dma_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(PackInHold, pack_valid_i, pack_ready_o, pack_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(TreeInHold, tree_valid_i, tree_ready_o, tree_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(TreeFfInHold, tree_ff_valid_i, tree_ff_ready_o, tree_ff_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(KeySecretInHold, key_secret_valid_i, key_secret_ready_o, key_secret_i,
                        abort_i)
  `CEL_ASSERT_HANDSHAKE(KeyPublicInHold, key_public_valid_i, key_public_ready_o, key_public_i,
                        abort_i)
  `CEL_ASSERT_HANDSHAKE(FifoPOutHold, fifo_p_valid_o, fifo_p_ready_i, fifo_p_o,
                        abort_i || fault_o || parity_fault_o)
  `CEL_ASSERT_HANDSHAKE(FifoZOutHold, fifo_z_valid_o, fifo_z_ready_i, fifo_z_o,
                        abort_i || fault_o || parity_fault_o)
  `CEL_ASSERT_HANDSHAKE(FifoCOutHold, fifo_c_valid_o, fifo_c_ready_i, fifo_c_o,
                        abort_i || fault_o || parity_fault_o)
  `CEL_ASSERT_HANDSHAKE(TreeSqzOutHold, tree_sqz_valid_o, tree_sqz_ready_i, tree_sqz_o,
                        abort_i || fault_o || parity_fault_o)
  `CEL_ASSERT_HANDSHAKE(KeysSqzOutHold, keys_sqz_valid_o, keys_sqz_ready_i, keys_sqz_o,
                        abort_i || fault_o || parity_fault_o)

  // byte-stream beats: 1 to 8 bytes, short only on the last
  `CEL_ASSERT_DIS(
      DmaInBeat,
      dma_valid_i |-> (dma_i.nbytes inside {[4'd1 : 4'd8]}) && (dma_i.nbytes == 4'd8 || dma_i.last),
      abort_i)
  `CEL_ASSERT_DIS(
      PackInBeat,
      pack_valid_i |-> (pack_i.nbytes inside {[4'd1 : 4'd8]}) && (pack_i.nbytes == 4'd8 || pack_i.last),
      abort_i)
  `CEL_ASSERT_DIS(
      TreeInBeat,
      tree_valid_i |-> (tree_i.nbytes inside {[4'd1 : 4'd8]}) && (tree_i.nbytes == 4'd8 || tree_i.last),
      abort_i)
  `CEL_ASSERT_DIS(
      KeySecretInBeat,
      key_secret_valid_i |-> (key_secret_i.nbytes inside {[4'd1 : 4'd8]}) && (key_secret_i.nbytes == 4'd8 || key_secret_i.last),
      abort_i)
  `CEL_ASSERT_DIS(
      KeyPublicInBeat,
      key_public_valid_i |-> (key_public_i.nbytes inside {[4'd1 : 4'd8]}) && (key_public_i.nbytes == 4'd8 || key_public_i.last),
      abort_i)

  `CEL_ASSERT_DIS(FastForwardLength,
                  ff_fire |-> (tree_ff_i.nbytes != '0) && (32'(tree_ff_i.nbytes) <= FF_W / 8),
                  abort_i)

  // invariants
  `CEL_ASSERT(
      AbortQuiet,
      abort_i |-> !fifo_p_valid_o && !fifo_z_valid_o && !fifo_c_valid_o && !tree_sqz_valid_o && !keys_sqz_valid_o)
  `CEL_ASSERT_KNOWN(BusyKnown, busy_o)
  `CEL_ASSERT_KNOWN(FaultKnown, {fault_o, parity_fault_o})
  `CEL_ASSERT_KNOWN(OutValidKnown, {fifo_p_valid_o, fifo_z_valid_o, fifo_c_valid_o,
                                    tree_sqz_valid_o, keys_sqz_valid_o})
  `CEL_ASSERT_KNOWN(InReadyKnown, {seq_cmd_ready_o, tree_cmd_ready_o, dma_ready_o, pack_ready_o,
                                   tree_ready_o, tree_ff_ready_o, key_secret_ready_o,
                                   key_public_ready_o})
endmodule
