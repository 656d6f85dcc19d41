// TRNG word buffer and test seed registers feeding seed and salt byte streams.
module cel_csr_entropy
  import cel_pkg::*;
  import cel_csr_pkg::*;
#(
    parameter int unsigned BUFFER_WORDS = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // TRNG words
    input  logic                       entropy_valid_i,
    output logic                       entropy_ready_o,
    input  logic     [           31:0] entropy_data_i,
    // TEST_SEED and TEST_SALT writes
    input  logic                       test_write_i,
    input  logic                       test_salt_i,
    input  logic     [TEST_WORD_W-1:0] test_index_i,
    input  logic     [           31:0] test_data_i,
    input  logic                       test_clear_i,
    // source latched at job start, requests dropped at job end
    input  logic                       test_mode_i,
    input  logic                       flush_i,
    // requests and byte streams
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  rng_req_t                   req_i,
    output logic                       keys_valid_o,
    input  logic                       keys_ready_i,
    output bs_beat_t                   keys_o,
    output logic                       tree_valid_o,
    input  logic                       tree_ready_i,
    output bs_beat_t                   tree_o,
    // cycles a request may wait for a TRNG word, and its expiry
    input  logic     [    BOUND_W-1:0] bound_i,
    output logic                       starved_o,
    // a destination that fails its check, within a job
    output logic                       fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned LEVEL_W = $clog2(BUFFER_WORDS + 1);
  localparam int unsigned MAX_REQ_BYTES = 64;

  // ---------------------------------------------------------------------------
  // INPUT STAGE
  // ---------------------------------------------------------------------------
  // The TRNG port meets only flops, and ready comes from a flop too. A word
  // taken in one cycle enters the buffer in the next, so ready is offered
  // only while the buffer has room for the staged word, the word that may be
  // taken now and one more.
  localparam int unsigned CREDIT_W = LEVEL_W + 1;

  logic stage_ready_q;
  logic stage_valid_q;
  logic stage_valid_copy_q;
  logic stage_push;
  logic [31:0] stage_word_q;
  logic word_taken;
  logic [CREDIT_W-1:0] committed;

  logic fifo_in_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [31:0] fifo_word;
  logic [LEVEL_W-1:0] fifo_level;

  assign word_taken = entropy_valid_i && stage_ready_q;
  assign committed  = CREDIT_W'(fifo_level) + CREDIT_W'(stage_valid_q || stage_valid_copy_q) +
      CREDIT_W'(stage_ready_q);

  // The staged word enters the buffer only when both valid copies agree. A
  // flip that raises one copy would otherwise pass the previous word on a
  // second time, while a word dropped by a flip is only a lost TRNG word.
  assign stage_push = stage_valid_q && stage_valid_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_ready_q      <= 1'b0;
      stage_valid_q      <= 1'b0;
      stage_valid_copy_q <= 1'b0;
      stage_word_q       <= '0;
    end else begin
      stage_ready_q      <= (committed < CREDIT_W'(BUFFER_WORDS));
      stage_valid_q      <= word_taken;
      stage_valid_copy_q <= word_taken;
      if (word_taken) stage_word_q <= entropy_data_i;
    end
  end

  assign entropy_ready_o = stage_ready_q;

  // ---------------------------------------------------------------------------
  // TRNG BUFFER
  // ---------------------------------------------------------------------------
  cel_fifo #(
      .WIDTH(32),
      .DEPTH(BUFFER_WORDS)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (stage_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (stage_word_q),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_word),
      .level_o    (fifo_level)
  );

  // ---------------------------------------------------------------------------
  // TEST REGISTERS
  // ---------------------------------------------------------------------------
  logic [TEST_WORDS-1:0][31:0] test_seed_q;
  logic [TEST_WORDS-1:0][31:0] test_salt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_seed_q <= '0;
      test_salt_q <= '0;
    end else if (test_clear_i) begin
      test_seed_q <= '0;
      test_salt_q <= '0;
    end else if (test_write_i) begin
      if (test_salt_i) test_salt_q[test_index_i] <= test_data_i;
      else test_seed_q[test_index_i] <= test_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST AND BEAT ASSEMBLY
  // ---------------------------------------------------------------------------
  logic active_q;
  logic use_test_q;
  logic use_salt_q;
  rng_dst_e dst_q;
  logic [6:0] remain_q;  // bytes not yet placed in the beat
  logic [TEST_BYTE_W-1:0] test_byte_q;
  logic [1:0] head_offset_q;  // bytes of the buffer head already used
  logic [63:0] acc_q;
  logic [3:0] fill_q;

  logic out_valid_q;
  rng_dst_e out_dst_q;
  bs_beat_t out_q;
  logic out_ready;
  logic out_free;

  logic [31:0] source_word;
  logic [1:0] source_offset;
  logic source_valid;
  logic [2:0] avail;
  logic [3:0] base;
  logic [3:0] space;
  logic [3:0] take;
  logic emit;
  logic place;
  logic [63:0] placed;
  logic accept;

  assign out_ready = (out_dst_q == RNG_TO_KEYS) ? keys_ready_i : tree_ready_i;
  assign out_free = !out_valid_q || out_ready;
  assign req_ready_o = !active_q && !flush_i;
  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    if (use_test_q) begin
      source_word = use_salt_q ? test_salt_q[test_byte_q[TEST_BYTE_W-1:2]] :
                                 test_seed_q[test_byte_q[TEST_BYTE_W-1:2]];
      source_offset = test_byte_q[1:0];
      source_valid = 1'b1;
    end else begin
      source_word   = fifo_word;
      source_offset = head_offset_q;
      source_valid  = fifo_valid;
    end
  end

  // a full beat, or the rest of a request, leaves as the next bytes arrive
  assign emit  = active_q && (fill_q != '0) && ((fill_q == 4'd8) || (remain_q == '0)) && out_free;
  assign base  = emit ? 4'd0 : fill_q;
  assign space = 4'd8 - base;
  assign avail = 3'd4 - 3'(source_offset);

  always_comb begin
    take = 4'(avail);
    if (space < take) take = space;
    if (4'(remain_q) < take && remain_q < 7'd8) take = 4'(remain_q);
  end

  assign place = active_q && !flush_i && (remain_q != '0) && source_valid && (space != '0);

  // Only bytes placed in this cycle may enter the beat. The buffer storage has
  // no reset, so its head holds an old word, even one from before a reset,
  // while the buffer is empty.
  always_comb begin
    logic [31:0] shifted;
    logic [31:0] kept;
    shifted = source_word >> {source_offset, 3'b000};
    kept = '0;
    for (int unsigned b = 0; b < 4; b++) begin
      if (place && 4'(b) < take) kept[8*b+:8] = shifted[8*b+:8];
    end
    placed = {32'b0, kept} << {base, 3'b000};
  end

  assign fifo_pop = place && !use_test_q && (3'(take) == avail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      use_test_q <= 1'b0;
      use_salt_q <= 1'b0;
      dst_q <= RNG_TO_KEYS;
      remain_q <= '0;
      test_byte_q <= '0;
      head_offset_q <= '0;
      acc_q <= '0;
      fill_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      remain_q <= '0;
      acc_q <= '0;
      fill_q <= '0;
    end else begin
      if (accept) begin
        active_q <= (req_i.len != '0);
        use_test_q <= test_mode_i;
        use_salt_q <= (req_i.kind == RNG_SALT);
        dst_q <= req_i.dst;
        remain_q <= req_i.len;
        test_byte_q <= '0;
      end else if (emit && remain_q == '0) begin
        active_q <= 1'b0;
      end

      if (place) begin
        remain_q <= remain_q - 7'(take);
        if (use_test_q) test_byte_q <= test_byte_q + TEST_BYTE_W'(take);
        else head_offset_q <= head_offset_q + 2'(take);
      end

      if (emit || place) begin
        acc_q  <= (emit ? 64'b0 : acc_q) | placed;
        fill_q <= base + (place ? take : 4'd0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WAIT BOUND
  // ---------------------------------------------------------------------------
  // A request waits for the TRNG while it has bytes to place and the buffer
  // is empty. The count restarts at every word taken from the buffer and
  // its expiry holds until the job's end flushes the request. A count that
  // fails its parity starts again from zero, so an upset never ends a job
  // early and delays its end by one bound at most.
  logic [BOUND_W-1:0] wait_q;
  logic               wait_parity_q;
  logic               wait_error;
  logic               starved_q;
  logic               waiting;

  assign waiting = active_q && !use_test_q && (remain_q != '0) && !fifo_valid;
  assign wait_error = (^wait_q) != wait_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= '0;
      wait_parity_q <= 1'b0;
      starved_q     <= 1'b0;
    end else if (flush_i || !waiting || wait_error) begin
      wait_q        <= '0;
      wait_parity_q <= 1'b0;
      starved_q     <= starved_q && !flush_i;
    end else if (wait_q < bound_i) begin
      wait_q        <= wait_q + 1'b1;
      wait_parity_q <= ^(wait_q + 1'b1);
    end else begin
      starved_q <= 1'b1;
    end
  end

  assign starved_o = starved_q;

  // ---------------------------------------------------------------------------
  // OUTPUT BEAT
  // ---------------------------------------------------------------------------
  // Both destinations are held with a complement. A beat whose destination
  // fails the check is offered to neither consumer, because a seed_sk beat
  // must never reach the tree, and the job ends with a parity fault.
  rng_dst_e dst_copy_q;
  rng_dst_e out_dst_copy_q;
  logic     dst_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_copy_q     <= rng_dst_e'(~RNG_TO_KEYS);
      out_dst_copy_q <= rng_dst_e'(~RNG_TO_KEYS);
    end else begin
      if (!flush_i && accept) dst_copy_q <= rng_dst_e'(~req_i.dst);
      if (!flush_i && emit) out_dst_copy_q <= rng_dst_e'(~dst_q);
    end
  end

  assign dst_error = (active_q && (dst_q != rng_dst_e'(~dst_copy_q))) ||
      (out_valid_q && (out_dst_q != rng_dst_e'(~out_dst_copy_q)));
  assign fault_o = dst_error && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_dst_q <= RNG_TO_KEYS;
      out_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
      out_dst_q <= dst_q;
      out_q.data <= acc_q;
      out_q.nbytes <= fill_q;
      out_q.last <= (remain_q == '0);
    end else if (out_valid_q && out_ready) begin
      // the beat may hold secret bytes, so it is cleared once taken
      out_valid_q <= 1'b0;
      out_q <= '0;
    end
  end

  assign keys_valid_o = out_valid_q && (out_dst_q == RNG_TO_KEYS) && !dst_error;
  assign tree_valid_o = out_valid_q && (out_dst_q == RNG_TO_TREE) && !dst_error;
  // seed_sk bytes never show on the tree stream
  assign keys_o = keys_valid_o ? out_q : '0;
  assign tree_o = tree_valid_o ? out_q : '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(EntropyReqLength,
              (req_valid_i && req_ready_o) |-> (req_i.len != '0 && req_i.len <= 7'(MAX_REQ_BYTES)))
  `CEL_ASSERT(EntropyStageRoom, stage_valid_q |-> fifo_in_ready)
  `CEL_ASSERT(EntropyFillRange, fill_q <= 4'd8)
  `CEL_ASSERT(EntropyBeatClean, (acc_q >> {fill_q, 3'b000}) == '0)
  `CEL_ASSERT(EntropyLevelRange, fifo_level <= LEVEL_W'(BUFFER_WORDS))
  `CEL_ASSERT(EntropyTestRange,
              (place && use_test_q) |-> (7'(test_byte_q) + 7'(take) <= 7'(MAX_REQ_BYTES)))
  `CEL_ASSERT(EntropyNoTrngInTest, (active_q && use_test_q) |-> !fifo_pop)
  `CEL_ASSERT_HANDSHAKE(EntropyKeysHold, keys_valid_o, keys_ready_i, keys_o, flush_i)
  `CEL_ASSERT_HANDSHAKE(EntropyTreeHold, tree_valid_o, tree_ready_i, tree_o, flush_i)
  `CEL_ASSERT(EntropyBeatBytes, out_valid_q |-> (out_q.nbytes != '0 && out_q.nbytes <= 4'd8))
  `CEL_ASSERT(EntropyFullBeats, (out_valid_q && !out_q.last) |-> (out_q.nbytes == 4'd8))

`ifndef SYNTHESIS
  // checked without the reset disable, from the second clock edge in reset
  EntropyNotReadyInReset :
  assert property (@(posedge clk_i) (!rst_ni && $past(!rst_ni)) |-> !entropy_ready_o)
  else $error("%m: entropy accepted in reset");
`endif
endmodule
