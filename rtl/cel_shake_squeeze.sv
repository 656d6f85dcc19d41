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
    output logic                          empty_o
);
  `include "cel_assert.svh"

  // The beats pass a two-entry queue, so a sink ready never reaches the
  // buffer, core and state controls in the same cycle.
  localparam int unsigned OUT_DEPTH = 2;

  typedef struct packed {
    bs_beat_t     beat;
    squeeze_dst_e dst;
    logic         final_beat;
  } out_entry_t;

  logic [63:0] buffer_q[RATE_MAX_WORDS];
  logic full_q;
  logic [WORD_IDX_W-1:0] read_q;
  logic [WORD_IDX_W-1:0] last_word;
  logic active_q;
  logic second_q;  // emitting the dst1 part
  logic [BUDGET_W-1:0] left_q;  // bytes left in the current part
  logic [BUDGET_W-1:0] len1_q;
  squeeze_dst_e dst_q;
  squeeze_dst_e dst1_q;
  logic [55:0] residue_q;  // bytes of a word not yet emitted
  logic [2:0] residue_count_q;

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
  out_entry_t entry_out;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_level;

  assign last_word = shake256_i ? WORD_IDX_W'(RATE256_WORDS - 1) : WORD_IDX_W'(RATE128_WORDS - 1);

  // BEAT FORMING
  assign beat_bytes = (left_q >= BUDGET_W'(8)) ? 4'd8 : left_q[3:0];
  assign need_word = ({1'b0, residue_count_q} < beat_bytes);
  assign emit = active_q && out_free && (!need_word || full_q);
  assign take_o = emit && need_word;
  assign can_load_o = !full_q || (take_o && read_q == last_word);
  assign part_end = (left_q == BUDGET_W'(beat_bytes));
  assign command_end = part_end && (second_q || len1_q == '0);
  assign finish_o = emit && command_end;

  always_comb begin
    word = '0;
    for (int w = 0; w < RATE_MAX_WORDS; w++) begin
      if (read_q == WORD_IDX_W'(w)) word = buffer_q[w];
    end
    merged = {72'b0, residue_q};
    if (take_o) merged = merged | ({64'b0, word} << (8 * residue_count_q));
    beat_data = merged[63:0];
    for (int b = 0; b < 8; b++) begin
      if (4'(b) >= beat_bytes) beat_data[8*b+:8] = '0;
    end
    remainder = 56'(merged >> (8 * beat_bytes));
    residue_next = 4'(residue_count_q) + (take_o ? 4'd8 : 4'd0) - beat_bytes;
  end

  // PART AND BUFFER CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q          <= 1'b0;
      read_q          <= '0;
      active_q        <= 1'b0;
      second_q        <= 1'b0;
      left_q          <= '0;
      len1_q          <= '0;
      dst_q           <= SQZ_NONE;
      dst1_q          <= SQZ_NONE;
      residue_q       <= '0;
      residue_count_q <= '0;
    end else if (abort_i) begin
      full_q          <= 1'b0;
      read_q          <= '0;
      active_q        <= 1'b0;
      second_q        <= 1'b0;
      left_q          <= '0;
      residue_q       <= '0;
      residue_count_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        second_q <= (len0_i == '0);
        left_q   <= (len0_i == '0) ? len1_i : len0_i;
        dst_q    <= (len0_i == '0) ? dst1_i : dst0_i;
        len1_q   <= len1_i;
        dst1_q   <= dst1_i;
      end

      if (load_i) begin
        full_q <= 1'b1;
        read_q <= '0;
      end else if (take_o) begin
        if (read_q == last_word) full_q <= 1'b0;
        read_q <= read_q + 1'b1;
      end

      if (emit) begin
        residue_q       <= remainder;
        residue_count_q <= residue_next[2:0];
        if (part_end) begin
          if (command_end) begin
            active_q        <= 1'b0;
            left_q          <= '0;
            full_q          <= 1'b0;
            read_q          <= '0;
            residue_q       <= '0;
            residue_count_q <= '0;
          end else begin
            second_q <= 1'b1;
            left_q   <= len1_q;
            dst_q    <= dst1_q;
          end
        end else begin
          left_q <= left_q - BUDGET_W'(beat_bytes);
        end
      end
    end
  end

  // Squeezed bytes are zeroed once a command has used them, so discarded
  // output does not stay in flops.
  always_ff @(posedge clk_i) begin
    for (int w = 0; w < RATE_MAX_WORDS; w++) begin
      if (wipe_i) buffer_q[w] <= '0;
      else if (load_i) buffer_q[w] <= block_i[64*w+:64];
    end
  end

  // OUTPUT QUEUE
  always_comb begin
    entry_in.beat.data   = beat_data;
    entry_in.beat.nbytes = beat_bytes;
    entry_in.beat.last   = part_end;
    entry_in.dst         = dst_q;
    entry_in.final_beat  = command_end;
  end

  cel_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (emit),
      .in_ready_o (out_free),
      .in_data_i  (entry_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (entry_out),
      .level_o    (out_level)
  );

  assign out_o = entry_out.beat;
  assign out_dst_o = entry_out.dst;
  assign done_o = out_valid_o && out_ready_i && entry_out.final_beat;
  assign empty_o = (out_level == '0);

  `CEL_ASSERT_DIS(SqueezeLoadWhenFree, load_i |-> can_load_o, abort_i)
  `CEL_ASSERT_DIS(SqueezeStartIdle, start_i |-> !active_q, abort_i)
  `CEL_ASSERT(SqueezeBeatBytes, out_valid_o |-> (out_o.nbytes inside {[4'd1 : 4'd8]}))
  `CEL_ASSERT(SqueezeShortIsLast, (out_valid_o && out_o.nbytes != 4'd8) |-> out_o.last)
  `CEL_ASSERT_DIS(SqueezeResidueFits, emit |-> (residue_next < 4'd8), abort_i)
  `CEL_ASSERT_DIS(SqueezeStartLength, start_i |-> (len0_i != '0 || len1_i != '0), abort_i)
endmodule
