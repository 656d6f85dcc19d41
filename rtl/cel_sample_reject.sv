// Rejection sampler over F_p or F_z that tests four candidates per cycle.
module cel_sample_reject
  import cel_pkg::*;
#(
    parameter int unsigned WORD_W = 64  // squeeze FIFO word
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     abort_i,
    // command from the queue
    input  logic                     cmd_valid_i,
    output logic                     cmd_ready_o,
    input  sample_cmd_t              cmd_i,
    input  logic        [       3:0] width_i,
    input  elem_t                    modulus_i,
    // squeezed words of this sampler's FIFO
    input  logic                     word_valid_i,
    output logic                     word_ready_o,
    input  logic        [WORD_W-1:0] word_i,
    input  logic                     word_last_i,
    // accepted elements
    output logic                     out_valid_o,
    input  logic                     out_ready_i,
    output es_beat_t                 out_o,
    output sample_dst_e              out_dst_o,
    output logic                     done_o,
    output logic                     fault_o,
    // the bit buffer, its level or the state failed their parity
    output logic                     parity_error_o
);
  `include "cel_assert.svh"

  localparam int unsigned CANDS = ELEMS_PER_BEAT;
  localparam int unsigned BUF_W = 160;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned STEP_W = 6;  // up to five candidates of ELEM_W bits
  localparam int unsigned WINDOW_W = CANDS * ELEM_W;
  localparam int unsigned WORDS_W = BUDGET_W - 2;
  localparam int unsigned COUNT_W = $bits(cmd_i.count);
  localparam int unsigned PC_W = $clog2(CANDS + 1);
  localparam logic [LEVEL_W-1:0] REFILL_LEVEL = LEVEL_W'(BUF_W - WORD_W);

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StFlush,
    StFault
  } state_e;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_e state_q, state_d;

  elem_t modulus_q;
  elem_t elem_mask_q;
  logic nonzero_q;  // F_p* rejects zero
  sample_dst_e dst_q;
  logic [CANDS+1:0][STEP_W-1:0] step_q;  // k times the width
  logic [COUNT_W-1:0] left_q, left_d;
  logic [WORDS_W-1:0] words_left_q, words_left_d;
  logic [3:0] tail_bytes_q;  // bytes in the final word of the budget

  logic [BUF_W-1:0] buf_q, buf_d;
  logic [LEVEL_W-1:0] level_q, level_d;
  logic drained_q, drained_d;  // every candidate of the budget has been cut

  logic pipe_valid_q, pipe_valid_d;
  elem_t [CANDS-1:0] pipe_cand_q;
  logic [CANDS-1:0] pipe_fit_q;
  logic pipe_end_q;

  logic out_valid_q, out_valid_d;
  es_beat_t out_q;
  sample_dst_e out_dst_q;

  // ---------------------------------------------------------------------------
  // COMMAND START
  // ---------------------------------------------------------------------------
  logic start;
  logic [BUDGET_W:0] budget_round;
  logic [CANDS+1:0][STEP_W-1:0] step_start;

  assign cmd_ready_o = (state_q == StIdle) && !abort_i;
  assign start = cmd_valid_i && cmd_ready_o;
  assign budget_round = {1'b0, cmd_i.budget} + (BUDGET_W + 1)'(7);

  always_comb begin
    for (int k = 0; k <= CANDS + 1; k++) begin
      step_start[k] = STEP_W'(k) * STEP_W'(width_i);
    end
  end

  // ---------------------------------------------------------------------------
  // WORD FETCH
  // ---------------------------------------------------------------------------
  logic final_word;
  logic pop;
  logic framing_error;
  logic [LEVEL_W-1:0] word_bits;

  assign final_word = (words_left_q == WORDS_W'(1));

  always_comb begin
    pop = 1'b0;
    if (word_valid_i && (words_left_q != '0)) begin
      if (state_q == StFlush) pop = 1'b1;
      if ((state_q == StRun) && (level_q <= REFILL_LEVEL)) pop = 1'b1;
    end
  end

  assign word_ready_o = pop;

  // Bytes past the budget in the final word land above the fill level and
  // only ever reach candidates that are marked as not fitting.
  assign word_bits = final_word ? LEVEL_W'({tail_bytes_q, 3'b000}) : LEVEL_W'(WORD_W);

  // A last flag off the final word of the budget means the squeeze and the
  // command disagree on the object's length.
  assign framing_error = pop && (word_last_i != final_word);

  // ---------------------------------------------------------------------------
  // CANDIDATE CUT
  // ---------------------------------------------------------------------------
  logic [BUF_W-1:0] merged;
  logic [LEVEL_W-1:0] merged_level;
  logic [WINDOW_W-1:0] window;
  elem_t [CANDS-1:0] cut_cand;
  logic [CANDS-1:0] cut_fit;
  logic cut_end;
  logic cut_ready;
  logic cut;
  logic advance;

  assign merged = buf_q | (pop ? (BUF_W'(word_i) << level_q) : '0);
  assign merged_level = level_q + (pop ? word_bits : '0);
  assign window = buf_q[WINDOW_W-1:0];

  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      cut_cand[k] = elem_t'(window >> step_q[k]) & elem_mask_q;
      cut_fit[k]  = (words_left_q != '0) || (level_q >= LEVEL_W'(step_q[k+1]));
    end
  end

  assign cut_end = (words_left_q == '0) && (level_q < LEVEL_W'(step_q[CANDS+1]));
  assign cut_ready = (state_q == StRun) && !drained_q &&
                     ((level_q >= LEVEL_W'(step_q[CANDS])) || (words_left_q == '0));
  assign cut = cut_ready && (!pipe_valid_q || advance);

  // ---------------------------------------------------------------------------
  // ACCEPT AND COMPACT
  // ---------------------------------------------------------------------------
  logic [CANDS-1:0] accept;
  logic [CANDS-1:0][PC_W-1:0] rank;  // accepted candidates before k
  logic [PC_W-1:0] accepted;
  logic finish;
  logic budget_fault;
  es_beat_t beat;

  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      accept[k] = pipe_fit_q[k] && (pipe_cand_q[k] < modulus_q) &&
                  (!nonzero_q || (pipe_cand_q[k] != '0));
    end
    accepted = '0;
    for (int k = 0; k < CANDS; k++) begin
      rank[k]  = accepted;
      accepted = accepted + PC_W'(accept[k]);
    end
  end

  assign advance = (state_q == StRun) && pipe_valid_q && (!out_valid_q || out_ready_i);
  assign finish = advance && (left_q <= COUNT_W'(accepted));

  // A needed candidate that does not fit in the budget only shows up in the
  // end group, as too few accepted candidates.
  assign budget_fault = advance && pipe_end_q && !finish;

  always_comb begin
    beat.elem = '0;
    for (int j = 0; j < CANDS; j++) begin
      for (int k = 0; k < CANDS; k++) begin
        if (accept[k] && (rank[k] == PC_W'(j))) beat.elem[j] = pipe_cand_q[k];
      end
    end
    beat.count = finish ? EPB_W'(left_q) : EPB_W'(accepted);
    beat.last  = finish;
  end

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    left_d = left_q;
    words_left_d = words_left_q - (pop ? WORDS_W'(1) : '0);
    buf_d = merged;
    level_d = merged_level;
    drained_d = drained_q;
    pipe_valid_d = pipe_valid_q;
    out_valid_d = out_valid_q && !out_ready_i;
    done_o = 1'b0;

    // cut stage
    if (advance) pipe_valid_d = 1'b0;
    if (cut) begin
      pipe_valid_d = 1'b1;
      if (cut_end) begin
        buf_d = '0;
        level_d = '0;
        drained_d = 1'b1;
      end else begin
        buf_d   = merged >> step_q[CANDS];
        level_d = merged_level - LEVEL_W'(step_q[CANDS]);
      end
    end

    // count stage
    if (advance) begin
      left_d = left_q - COUNT_W'(accepted);
      if (finish || (accepted != '0)) out_valid_d = 1'b1;
    end
    if (finish) begin
      left_d = '0;
      state_d = StFlush;
      pipe_valid_d = 1'b0;
      buf_d = '0;
      level_d = '0;
    end

    if (state_q == StFlush) begin
      buf_d   = '0;
      level_d = '0;
      if ((words_left_q == '0) && (!out_valid_q || out_ready_i)) begin
        state_d = StIdle;
        done_o  = 1'b1;
      end
    end

    if (budget_fault || framing_error) begin
      state_d = StFault;
      pipe_valid_d = 1'b0;
      out_valid_d = 1'b0;
    end

    if (start) begin
      left_d = cmd_i.count;
      words_left_d = WORDS_W'(budget_round >> 3);
      buf_d = '0;
      level_d = '0;
      drained_d = 1'b0;
      pipe_valid_d = 1'b0;
      state_d = (cmd_i.count == '0) ? StFlush : StRun;
    end

    if (abort_i) begin
      state_d = StIdle;
      words_left_d = '0;
      pipe_valid_d = 1'b0;
      out_valid_d = 1'b0;
      buf_d = '0;
      level_d = '0;
      done_o = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      left_q <= '0;
      words_left_q <= '0;
      buf_q <= '0;
      level_q <= '0;
      drained_q <= 1'b0;
      pipe_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      left_q <= left_d;
      words_left_q <= words_left_d;
      buf_q <= buf_d;
      level_q <= level_d;
      drained_q <= drained_d;
      pipe_valid_q <= pipe_valid_d;
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulus_q <= '0;
      elem_mask_q <= '0;
      nonzero_q <= 1'b0;
      dst_q <= SDST_ARITH;
      step_q <= '0;
      tail_bytes_q <= 4'd8;
    end else if (start) begin
      modulus_q <= modulus_i;
      elem_mask_q <= elem_t'((1 << width_i) - 1);
      nonzero_q <= (cmd_i.op == SMP_FP_STAR);
      dst_q <= cmd_i.dst;
      step_q <= step_start;
      tail_bytes_q <= (cmd_i.budget[2:0] == 3'd0) ? 4'd8 : {1'b0, cmd_i.budget[2:0]};
    end
  end

  // datapath registers, qualified by their valid flags
  always_ff @(posedge clk_i) begin
    if (cut) begin
      pipe_cand_q <= cut_cand;
      pipe_fit_q  <= cut_fit;
      pipe_end_q  <= cut_end;
    end
    if (advance) out_q <= beat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_dst_q <= SDST_ARITH;
    else if (advance) out_dst_q <= dst_q;
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign out_dst_o = out_dst_q;
  assign fault_o = (state_q == StFault);

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // The bit buffer is cleared at every start and at the end of a command, so
  // it holds data only while the sampler runs and is checked only then. The
  // state and the level say so, and are checked in every cycle.
  localparam int unsigned CTRL_W = $bits(state_e) + LEVEL_W;

  logic buf_error;
  logic ctrl_error;

  (* keep_hierarchy = "yes" *)
  cel_cpl_check #(
      .WIDTH(BUF_W)
  ) u_buf_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (buf_d),
      .q_i    (buf_q),
      .check_i(state_q == StRun),
      .error_o(buf_error)
  );

  (* keep_hierarchy = "yes" *)
  cel_cpl_check #(
      .WIDTH(CTRL_W)
  ) u_ctrl_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    ({state_d, level_d}),
      .q_i    ({state_q, level_q}),
      .check_i(1'b1),
      .error_o(ctrl_error)
  );

  assign parity_error_o = buf_error || ctrl_error;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT_HANDSHAKE(RejectOutHold, out_valid_o, out_ready_i, out_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(RejectCmdHold, cmd_valid_i, cmd_ready_o, cmd_i, abort_i)
  `CEL_ASSERT(RejectCountRange,
              out_valid_o |-> (out_o.count != '0) && (out_o.count <= EPB_W'(CANDS)))
  `CEL_ASSERT(RejectLevelRange, level_q <= LEVEL_W'(BUF_W))
  `CEL_ASSERT(RejectNoRefillOverflow,
              pop && (state_q == StRun) |-> (merged_level <= LEVEL_W'(BUF_W)))
  `CEL_ASSERT(RejectPopOwnBudget, word_ready_o |-> (words_left_q != '0))
  `CEL_ASSERT(RejectFitPrefix,
              pipe_valid_q |-> ((pipe_fit_q & (pipe_fit_q >> 1)) == (pipe_fit_q >> 1)))
  `CEL_ASSERT_KNOWN(RejectOutValidKnown, out_valid_o)
  `CEL_ASSERT_KNOWN(RejectOutKnown, out_valid_o ? out_o : '0)
  `CEL_COVER(RejectLastGroupFinish, finish && pipe_end_q)
  `CEL_COVER(RejectBudgetFault, budget_fault)
  `CEL_COVER(RejectFullBeat, advance && !finish && (accepted == PC_W'(CANDS)))
endmodule
