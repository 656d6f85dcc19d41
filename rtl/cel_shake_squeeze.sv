// Squeeze buffer and output aligner for the two parts of one output stream.
module cel_shake_squeeze
  import cel_pkg::*;
  import cel_shake_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          shake256_i,
    input  logic                          abort_i,
    input  logic                          wipe_i,       // zero the buffer
    // output lengths, taken at start_i
    input  logic                          start_i,
    input  squeeze_dst_e                  dst0_i,
    input  logic         [  BUDGET_W-1:0] len0_i,
    input  squeeze_dst_e                  dst1_i,
    input  logic         [  BUDGET_W-1:0] len1_i,
    // rate block copied from the state
    input  logic                          load_i,
    input  logic         [RATE_MAX_W-1:0] block_i,
    output logic                          can_load_o,
    output logic                          take_o,       // a buffer word moves this cycle
    output logic                          finish_o,     // last beat formed
    // output beat towards the sink named by out_dst_o
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output bs_beat_t                      out_o,
    output squeeze_dst_e                  out_dst_o,
    output logic                          done_o,       // last beat taken by its sink
    output logic                          empty_o,
    input  logic                          stop_i,       // a fault flag is up
    // parity of the buffer, the output queue or the part control failed
    input  logic                          check_i,
    output logic                          error_o
);
  `include "cel_assert.svh"

  // The beats pass a two-entry queue, so a sink ready never reaches the
  // buffer, core and state controls in the same cycle.
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    bs_beat_t     beat;
    squeeze_dst_e dst;
    logic         final_beat;
  } out_fields_t;

  typedef struct packed {
    out_fields_t fields;
    logic        parity;
  } out_entry_t;

  typedef struct packed {
    logic                  full;
    logic [WORD_IDX_W-1:0] read;
    logic                  active;
    logic                  second;         // emitting the dst1 part
    logic [BUDGET_W-1:0]   left;           // bytes left in the current part
    logic [BUDGET_W-1:0]   len1;
    squeeze_dst_e          dst;
    squeeze_dst_e          dst1;
    logic [55:0]           residue;        // bytes of a word not yet emitted
    logic [2:0]            residue_count;
  } part_t;

  logic [63:0] buffer_q[RATE_MAX_WORDS];
  logic [RATE_MAX_W-1:0] buffer_d;
  part_t part_q;
  part_t part_d;
  logic [WORD_IDX_W-1:0] last_word;

  logic [3:0] beat_bytes;
  logic need_word;
  logic out_free;
  logic emit;
  logic part_end;
  logic command_end;
  logic [63:0] word;
  logic [127:0] merged;
  logic [55:0] remainder;
  logic [63:0] beat_data;
  logic [3:0] residue_next;
  out_entry_t entry_in;
  (* keep *)
  out_entry_t queue_q[OUT_DEPTH];  // entry 0 is the head
  logic [OUT_LEVEL_W-1:0] queue_level_d;
  logic [OUT_LEVEL_W-1:0] queue_level_q;
  logic queue_level_error;
  logic [OUT_DEPTH-1:0] entry_bad;
  logic queue_push;
  logic queue_pop;

  assign last_word = shake256_i ? WORD_IDX_W'(RATE256_WORDS - 1) : WORD_IDX_W'(RATE128_WORDS - 1);

  // BEAT FORMING
  assign beat_bytes = (part_q.left >= BUDGET_W'(8)) ? 4'd8 : part_q.left[3:0];
  assign need_word = ({1'b0, part_q.residue_count} < beat_bytes);
  assign emit = part_q.active && out_free && (!need_word || part_q.full);
  assign take_o = emit && need_word;
  assign can_load_o = !part_q.full || (take_o && part_q.read == last_word);
  assign part_end = (part_q.left == BUDGET_W'(beat_bytes));
  assign command_end = part_end && (part_q.second || part_q.len1 == '0);
  assign finish_o = emit && command_end;

  always_comb begin
    word = '0;
    for (int w = 0; w < RATE_MAX_WORDS; w++) begin
      if (part_q.read == WORD_IDX_W'(w)) word = buffer_q[w];
    end
    merged = {72'b0, part_q.residue};
    if (take_o) merged = merged | ({64'b0, word} << (8 * part_q.residue_count));
    beat_data = merged[63:0];
    for (int b = 0; b < 8; b++) begin
      if (4'(b) >= beat_bytes) beat_data[8*b+:8] = '0;
    end
    remainder = 56'(merged >> (8 * beat_bytes));
    residue_next = 4'(part_q.residue_count) + (take_o ? 4'd8 : 4'd0) - beat_bytes;
  end

  // PART AND BUFFER CONTROL
  always_comb begin
    part_d = part_q;
    if (abort_i) begin
      part_d = '0;
      part_d.len1 = part_q.len1;
      part_d.dst = part_q.dst;
      part_d.dst1 = part_q.dst1;
    end else begin
      if (start_i) begin
        part_d.active = 1'b1;
        part_d.second = (len0_i == '0);
        part_d.left   = (len0_i == '0) ? len1_i : len0_i;
        part_d.dst    = (len0_i == '0) ? dst1_i : dst0_i;
        part_d.len1   = len1_i;
        part_d.dst1   = dst1_i;
        part_d.residue = '0;
      end

      if (load_i) begin
        part_d.full = 1'b1;
        part_d.read = '0;
      end else if (take_o) begin
        if (part_q.read == last_word) part_d.full = 1'b0;
        part_d.read = part_q.read + 1'b1;
      end

      if (emit) begin
        part_d.residue       = remainder;
        part_d.residue_count = residue_next[2:0];
        if (part_end) begin
          if (command_end) begin
            part_d.active        = 1'b0;
            part_d.left          = '0;
            part_d.full          = 1'b0;
            part_d.read          = '0;
            part_d.residue       = '0;
            part_d.residue_count = '0;
          end else begin
            part_d.second = 1'b1;
            part_d.left   = part_q.len1;
            part_d.dst    = part_q.dst1;
          end
        end else begin
          part_d.left = part_q.left - BUDGET_W'(beat_bytes);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) part_q <= '0;
    else part_q <= part_d;
  end

  // Squeezed bytes are zeroed once a command has used them, so discarded
  // output does not stay in flops.
  always_comb begin
    for (int w = 0; w < RATE_MAX_WORDS; w++) begin
      if (wipe_i) buffer_d[64*w+:64] = '0;
      else if (load_i) buffer_d[64*w+:64] = block_i[64*w+:64];
      else buffer_d[64*w+:64] = buffer_q[w];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < RATE_MAX_WORDS; w++) buffer_q[w] <= buffer_d[64*w+:64];
  end

  // OUTPUT QUEUE
  always_comb begin
    entry_in.fields.beat.data   = beat_data;
    entry_in.fields.beat.nbytes = beat_bytes;
    entry_in.fields.beat.last   = part_end;
    entry_in.fields.dst         = part_q.dst;
    entry_in.fields.final_beat  = command_end;
    entry_in.parity             = ^entry_in.fields;
  end

  // Entry 0 is always the head, so each entry has one fixed name. The parity
  // of every entry below the level is checked in every cycle, not only at the
  // head, and an entry above the level holds nothing and is not checked.
  assign out_free   = (queue_level_q != OUT_LEVEL_W'(OUT_DEPTH));
  assign queue_push = emit;
  assign queue_pop  = out_valid_o && out_ready_i;

  always_comb begin
    if (abort_i) queue_level_d = '0;
    else queue_level_d = queue_level_q + OUT_LEVEL_W'(queue_push) - OUT_LEVEL_W'(queue_pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) queue_level_q <= '0;
    else queue_level_q <= queue_level_d;
  end

  // storage needs no reset, the level guards every read
  always_ff @(posedge clk_i) begin
    if (queue_pop) queue_q[0] <= queue_q[1];
    if (queue_push && !abort_i) begin
      if (queue_level_q == OUT_LEVEL_W'(queue_pop)) queue_q[0] <= entry_in;
      else queue_q[1] <= entry_in;
    end
  end

  for (genvar e = 0; e < OUT_DEPTH; e++) begin : g_entry_check
    assign entry_bad[e] = (queue_level_q > OUT_LEVEL_W'(e)) &&
        (^queue_q[e].fields != queue_q[e].parity);
  end

  // A head that fails its parity, or a head behind a level that fails its
  // parity, is never offered, and no beat is offered once a fault flag is up,
  // because the sink would take it a cycle or more before the abort arrives.
  assign out_valid_o = (queue_level_q != '0) && !queue_level_error && !entry_bad[0] && !stop_i;
  assign out_o = queue_q[0].fields.beat;
  assign out_dst_o = queue_q[0].fields.dst;
  assign done_o = out_valid_o && out_ready_i && queue_q[0].fields.final_beat;
  assign empty_o = (queue_level_q == '0);

  // CHECKS
  // A buffer word is checked only while it holds squeezed bytes that are still
  // to be emitted, from the load until the word is taken. Every load writes
  // the whole buffer, so an upset of an empty word is overwritten before any
  // read, and flagging it would zeroize every slot for nothing. The full flag
  // and the read index that say which words are live sit in the part control,
  // which is checked in every cycle.
  logic [RATE_MAX_WORDS-1:0] word_live;
  logic [RATE_MAX_WORDS-1:0] word_error;
  logic buffer_error;
  logic part_error;
  logic part_cmd_error;

  for (genvar w = 0; w < RATE_MAX_WORDS; w++) begin : g_buffer_check
    assign word_live[w] = part_q.full && (part_q.read <= WORD_IDX_W'(w));

    (* keep_hierarchy = "yes" *)
    cel_par_check #(
        .WIDTH  (64),
        .GROUP_W(8)
    ) u_word_check (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .d_i    (buffer_d[64*w+:64]),
        .q_i    (buffer_q[w]),
        .check_i(check_i && word_live[w]),
        .error_o(word_error[w])
    );
  end

  assign buffer_error = (word_error != '0);

  // PART CONTROL
  // The flags, the read index and the residue count say what the buffer and
  // the residue hold, and stay checked while idle. The lengths, sinks and
  // residue bytes are written at every start and read only while the part is
  // active, so they are checked only then.
  localparam int unsigned PART_CTRL_W = 2 + WORD_IDX_W + 3;
  localparam int unsigned PART_CMD_W = $bits(part_t) - PART_CTRL_W;

  logic [PART_CTRL_W-1:0] part_ctrl_d;
  logic [PART_CTRL_W-1:0] part_ctrl_q;
  logic [ PART_CMD_W-1:0] part_cmd_d;
  logic [ PART_CMD_W-1:0] part_cmd_q;

  assign part_ctrl_d = {part_d.full, part_d.read, part_d.active, part_d.residue_count};
  assign part_ctrl_q = {part_q.full, part_q.read, part_q.active, part_q.residue_count};
  assign part_cmd_d = {
    part_d.second, part_d.left, part_d.len1, part_d.dst, part_d.dst1, part_d.residue
  };
  assign part_cmd_q = {
    part_q.second, part_q.left, part_q.len1, part_q.dst, part_q.dst1, part_q.residue
  };

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (PART_CTRL_W),
      .GROUP_W(PART_CTRL_W)
  ) u_part_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (part_ctrl_d),
      .q_i    (part_ctrl_q),
      .check_i(check_i),
      .error_o(part_error)
  );

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (PART_CMD_W),
      .GROUP_W(16)
  ) u_part_cmd_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (part_cmd_d),
      .q_i    (part_cmd_q),
      .check_i(check_i && part_q.active),
      .error_o(part_cmd_error)
  );

  // A flipped level would offer a stale entry whose own parity is good, or
  // drop a beat, so it is checked on its own and not only through the entries.
  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (OUT_LEVEL_W),
      .GROUP_W(OUT_LEVEL_W)
  ) u_level_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (queue_level_d),
      .q_i    (queue_level_q),
      .check_i(check_i),
      .error_o(queue_level_error)
  );

  assign error_o = buffer_error || part_error || part_cmd_error || queue_level_error ||
      (entry_bad != '0);

  `CEL_ASSERT_DIS(SqueezeLoadWhenFree, load_i |-> can_load_o, abort_i)
  `CEL_ASSERT_DIS(SqueezeStartIdle, start_i |-> !part_q.active, abort_i)
  `CEL_ASSERT(SqueezeBeatBytes, out_valid_o |-> (out_o.nbytes inside {[4'd1 : 4'd8]}))
  `CEL_ASSERT(SqueezeShortIsLast, (out_valid_o && out_o.nbytes != 4'd8) |-> out_o.last)
  `CEL_ASSERT_DIS(SqueezeResidueFits, emit |-> (residue_next < 4'd8), abort_i)
  `CEL_ASSERT_DIS(SqueezeStartLength, start_i |-> (len0_i != '0 || len1_i != '0), abort_i)
  `CEL_ASSERT(SqueezeQueueLevel, queue_level_q <= OUT_LEVEL_W'(OUT_DEPTH))
  `CEL_ASSERT(SqueezeFullWhenActive, part_q.full |-> part_q.active)
  `CEL_ASSERT(SqueezeIdleNoResidue, !part_q.active |-> (part_q.residue_count == '0))
  `CEL_ASSERT(SqueezeQueueLevelParity, !queue_level_error)
  `CEL_ASSERT(SqueezeQueueHold,
              (out_valid_o && !out_ready_i && !abort_i) |=> (out_valid_o && $stable(out_o)
              && $stable(out_dst_o)) || stop_i || queue_level_error || (entry_bad != '0))
endmodule
