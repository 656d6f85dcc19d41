// Fisher-Yates sampler of chall2 with one swap per cycle in a flop vector.
module cel_sample_chall2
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
    input  logic        [   T_W-1:0] t_i,
    input  logic        [   T_W-1:0] w_i,
    // squeezed words of FIFO C
    input  logic                     word_valid_i,
    output logic                     word_ready_o,
    input  logic        [WORD_W-1:0] word_i,
    input  logic                     word_last_i,
    output logic        [ MAX_T-1:0] chall2_o,
    output logic                     done_o,
    output logic                     fault_o,
    // the bit buffer, its level or the state failed their parity
    output logic                     parity_error_o
);
  `include "cel_assert.svh"

  localparam int unsigned BUF_W = 128;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned WIDTH_W = 4;  // bit length of an index
  localparam int unsigned WORDS_W = BUDGET_W - 2;
  localparam logic [LEVEL_W-1:0] REFILL_LEVEL = LEVEL_W'(BUF_W - WORD_W);

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StFlush,
    StFault
  } state_e;

  typedef logic [ROUND_W-1:0] index_t;

  function automatic logic [WIDTH_W-1:0] bit_length(input index_t value);
    bit_length = '0;
    for (int b = 0; b < ROUND_W; b++) begin
      if (value[b]) bit_length = WIDTH_W'(b + 1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_e state_q, state_d;

  logic [MAX_T-1:0] bits_q, bits_d;
  index_t index_q, index_d;  // position being fixed, t-1 down to 1
  logic [WIDTH_W-1:0] width_q, width_d;
  logic [T_W-1:0] weight_q;
  logic [T_W-1:0] t_q;
  logic [WORDS_W-1:0] words_left_q, words_left_d;
  logic [3:0] tail_bytes_q;

  logic [BUF_W-1:0] buf_q, buf_d;
  logic [LEVEL_W-1:0] level_q, level_d;

  // ---------------------------------------------------------------------------
  // COMMAND START
  // ---------------------------------------------------------------------------
  logic start;
  logic [BUDGET_W:0] budget_round;
  index_t first_index;
  logic [MAX_T-1:0] initial_bits;

  assign cmd_ready_o = (state_q == StIdle) && !abort_i;
  assign start = cmd_valid_i && cmd_ready_o;
  assign budget_round = {1'b0, cmd_i.budget} + (BUDGET_W + 1)'(7);
  assign first_index = (t_i == '0) ? '0 : index_t'(t_i - T_W'(1));

  always_comb begin
    for (int j = 0; j < MAX_T; j++) begin
      initial_bits[j] = (T_W'(j) < w_i) && (T_W'(j) < t_i);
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

  assign word_bits = final_word ? LEVEL_W'({tail_bytes_q, 3'b000}) : LEVEL_W'(WORD_W);

  // A last flag off the final word of the budget means the squeeze and the
  // command disagree on the object's length.
  assign framing_error = pop && (word_last_i != final_word);

  // ---------------------------------------------------------------------------
  // CANDIDATES
  // ---------------------------------------------------------------------------
  logic [BUF_W-1:0] merged;
  logic [LEVEL_W-1:0] merged_level;
  logic [LEVEL_W-1:0] width_bits;
  logic [LEVEL_W-1:0] double_bits;
  index_t mask;
  index_t first_cand;
  index_t second_cand;
  logic first_fit;
  logic second_fit;
  logic first_ok;
  logic second_ok;
  logic draw;
  logic swap;
  logic budget_fault;
  index_t partner;
  logic [LEVEL_W-1:0] consumed;

  assign merged = buf_q | (pop ? (BUF_W'(word_i) << level_q) : '0);
  assign merged_level = level_q + (pop ? word_bits : '0);
  assign width_bits = LEVEL_W'(width_q);
  assign double_bits = LEVEL_W'({width_q, 1'b0});
  assign mask = index_t'((1 << width_q) - 1);
  assign first_cand = index_t'(buf_q) & mask;
  assign second_cand = index_t'(buf_q[2*ROUND_W-1:0] >> width_q) & mask;
  assign first_fit = (level_q >= width_bits);
  assign second_fit = (level_q >= double_bits);
  assign first_ok = first_fit && (first_cand <= index_q);
  assign second_ok = second_fit && (second_cand <= index_q);

  // Wait for two candidates unless the budget has no more words.
  assign draw = (state_q == StRun) && (second_fit || (words_left_q == '0));
  assign budget_fault = draw && (!first_fit || (!first_ok && !second_fit));
  assign swap = draw && !budget_fault && (first_ok || second_ok);
  assign partner = first_ok ? first_cand : second_cand;

  always_comb begin
    consumed = '0;
    if (draw && !budget_fault) consumed = first_ok ? width_bits : double_bits;
  end

  // ---------------------------------------------------------------------------
  // SWAP
  // ---------------------------------------------------------------------------
  logic index_bit;
  logic partner_bit;

  // Both candidates' bits are read in parallel with the range compares.
  assign index_bit   = bits_q[index_q];
  assign partner_bit = first_ok ? bits_q[first_cand] : bits_q[second_cand];

  always_comb begin
    bits_d = bits_q;
    if (swap) begin
      bits_d[partner] = index_bit;
      bits_d[index_q] = partner_bit;
    end
    if (start) bits_d = initial_bits;
  end

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    index_d = index_q;
    width_d = width_q;
    words_left_d = words_left_q - (pop ? WORDS_W'(1) : '0);
    buf_d = merged >> consumed;
    level_d = merged_level - consumed;
    done_o = 1'b0;

    if (swap) begin
      index_d = index_q - index_t'(1);
      width_d = bit_length(index_q - index_t'(1));
      if (index_q == index_t'(1)) begin
        state_d = StFlush;
        buf_d   = '0;
        level_d = '0;
      end
    end

    if (state_q == StFlush) begin
      buf_d   = '0;
      level_d = '0;
      if (words_left_q == '0) begin
        state_d = StIdle;
        done_o  = 1'b1;
      end
    end

    if (budget_fault || framing_error) state_d = StFault;

    if (start) begin
      index_d = first_index;
      width_d = bit_length(first_index);
      words_left_d = WORDS_W'(budget_round >> 3);
      buf_d = '0;
      level_d = '0;
      state_d = (first_index == '0) ? StFlush : StRun;
    end

    if (abort_i) begin
      state_d = StIdle;
      words_left_d = '0;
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
      index_q <= '0;
      width_q <= '0;
      words_left_q <= '0;
      buf_q <= '0;
      level_q <= '0;
      bits_q <= '0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      width_q <= width_d;
      words_left_q <= words_left_d;
      buf_q <= buf_d;
      level_q <= level_d;
      bits_q <= bits_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
      t_q <= '0;
      tail_bytes_q <= 4'd8;
    end else if (start) begin
      weight_q <= w_i;
      t_q <= t_i;
      tail_bytes_q <= (cmd_i.budget[2:0] == 3'd0) ? 4'd8 : {1'b0, cmd_i.budget[2:0]};
    end
  end

  assign chall2_o = bits_q;
  assign fault_o  = (state_q == StFault);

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
`ifndef SYNTHESIS
  logic [MAX_T-1:0] beyond_t;

  always_comb begin
    for (int j = 0; j < MAX_T; j++) beyond_t[j] = (T_W'(j) >= t_q);
  end
`endif

  `CEL_ASSERT_HANDSHAKE(Chall2CmdHold, cmd_valid_i, cmd_ready_o, cmd_i, abort_i)
  `CEL_ASSERT(Chall2Weight, done_o |-> ($countones(bits_q) == 32'(weight_q)))
  `CEL_ASSERT(Chall2BeyondT, done_o |-> ((bits_q & beyond_t) == '0))
  `CEL_ASSERT(Chall2PartnerRange, swap |-> (partner <= index_q))
  `CEL_ASSERT(Chall2LevelRange, level_q <= LEVEL_W'(BUF_W))
  `CEL_ASSERT(Chall2PopOwnBudget, word_ready_o |-> (words_left_q != '0))
  `CEL_ASSERT(Chall2StableIdle, (state_q == StIdle) && !start |=> $stable(bits_q))
  `CEL_COVER(Chall2SecondCandidate, swap && !first_ok)
  `CEL_COVER(Chall2BothRejected, draw && !budget_fault && !swap)
  `CEL_COVER(Chall2BudgetFault, budget_fault)
endmodule
