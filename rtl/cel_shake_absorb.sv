// Absorb buffer that packs byte-stream beats into rate blocks at any byte offset.
module cel_shake_absorb
  import cel_pkg::*;
  import cel_shake_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      shake256_i,
    // zero the buffer bytes
    input  logic                      clear_i,
    // next command starts at start_pos_i
    input  logic                      start_i,
    input  logic     [     POS_W-1:0] start_pos_i,
    // one beat of up to eight bytes at the current position
    input  logic                      write_i,
    input  logic     [          63:0] write_data_i,
    input  logic     [           3:0] write_bytes_i,
    // whole fast-forward input with its domain value and padding
    input  logic                      ff_load_i,
    input  ff_beat_t                  ff_i,
    input  logic                      ds_en_i,
    input  logic     [      DS_W-1:0] ds_i,
    // block leaves for the state this cycle
    input  logic                      take_i,
    input  logic                      final_i,        // add the closing pad bit
    output logic     [     POS_W-1:0] pos_o,
    output logic                      full_o,         // at least one rate block
    output logic                      full_next_o,
    output logic                      over_next_o,
    output logic     [RATE_MAX_W-1:0] block_o,
    // parity of the buffer or the position failed
    input  logic                      check_i,
    input  logic                      live_i,         // a command holds the buffer
    input  logic                      fresh_i,        // its first cycle, the buffer reads zero
    output logic                      error_o
);
  `include "cel_assert.svh"

  localparam int unsigned FF_BYTES = FF_W / 8;

  logic [                63:0] buffer_q      [ABSORB_WORDS];
  logic [                63:0] buffer_d      [ABSORB_WORDS];
  logic [                63:0] base          [ABSORB_WORDS];
  logic [           POS_W-1:0] pos_q;
  logic [           POS_W-1:0] pos_d;
  logic [           POS_W-1:0] rate_bytes;
  logic                        over;
  logic [           POS_W-1:0] base_pos;
  logic [                 2:0] byte_offset;
  logic [      WORD_IDX_W-1:0] word_index;
  logic [                63:0] rotated;
  logic [                15:0] enables;
  logic [                63:0] overflow_word;
  logic [8*8*ABSORB_WORDS-1:0] ff_block;
  logic [                 8:0] ff_length;

  assign rate_bytes = shake256_i ? POS_W'(RATE256_BYTES) : POS_W'(RATE128_BYTES);
  assign full_o = (pos_q >= rate_bytes);
  assign over = (pos_q > rate_bytes);  // bytes past the rate block
  assign pos_o = pos_q;
  assign full_next_o = (pos_d >= rate_bytes);
  assign over_next_o = (pos_d > rate_bytes);

  // BLOCK OUT
  always_comb begin
    for (int w = 0; w < RATE_MAX_WORDS; w++) begin
      block_o[64*w+:64] = (shake256_i && w >= RATE256_WORDS) ? '0 : buffer_q[w];
    end
    if (final_i) begin
      if (shake256_i) block_o[8*RATE256_BYTES-8+:8] = block_o[8*RATE256_BYTES-8+:8] | PAD_LAST;
      else block_o[8*RATE128_BYTES-8+:8] = block_o[8*RATE128_BYTES-8+:8] | PAD_LAST;
    end
  end

  // BEAT PLACEMENT
  // A taken block leaves its overflow bytes at the start of the buffer, so a
  // beat written in the same cycle lands behind them.
  assign overflow_word = shake256_i ? buffer_q[RATE256_WORDS] : buffer_q[RATE128_WORDS];

  always_comb begin
    base_pos = pos_q;
    for (int w = 0; w < ABSORB_WORDS; w++) base[w] = fresh_i ? '0 : buffer_q[w];
    if (take_i) begin
      base_pos = full_o ? pos_q - rate_bytes : '0;
      for (int w = 0; w < ABSORB_WORDS; w++) base[w] = '0;
      base[0] = overflow_word;
    end
  end

  assign byte_offset = base_pos[2:0];
  assign word_index  = base_pos[POS_W-1:3];

  always_comb begin
    rotated = write_data_i;
    if (byte_offset != 0) begin
      rotated = (write_data_i << (8 * byte_offset)) | (write_data_i >> (64 - 8 * byte_offset));
    end
    enables = '0;
    if (write_i) enables = ((16'h1 << write_bytes_i) - 16'h1) << byte_offset;
  end

  // FAST-FORWARD BLOCK
  // Input bytes, then the domain value, then the first pad byte.
  always_comb begin
    ff_length = 9'(ff_i.nbytes);
    ff_block  = '0;
    for (int b = 0; b < FF_BYTES; b++) begin
      if (9'(b) < ff_length) ff_block[8*b+:8] = ff_i.data[8*b+:8];
    end
    for (int b = 0; b < 8 * ABSORB_WORDS; b++) begin
      if (9'(b) == ff_length) ff_block[8*b+:8] = ds_en_i ? ds_i[7:0] : PAD_FIRST;
      else if (9'(b) == ff_length + 9'd1) ff_block[8*b+:8] = ds_en_i ? ds_i[15:8] : '0;
      else if (9'(b) == ff_length + 9'd2) ff_block[8*b+:8] = ds_en_i ? PAD_FIRST : '0;
    end
  end

  // NEXT BUFFER
  always_comb begin
    for (int w = 0; w < ABSORB_WORDS; w++) begin
      buffer_d[w] = base[w];
      for (int b = 0; b < 8; b++) begin
        if ((WORD_IDX_W'(w) == word_index && enables[b])
            || (WORD_IDX_W'(w) == word_index + 1'b1 && enables[8+b])) begin
          buffer_d[w][8*b+:8] = rotated[8*b+:8];
        end
      end
    end
    pos_d = base_pos + (write_i ? POS_W'(write_bytes_i) : '0);

    if (ff_load_i) begin
      for (int w = 0; w < ABSORB_WORDS; w++) buffer_d[w] = ff_block[64*w+:64];
      pos_d = POS_W'(ff_i.nbytes) + (ds_en_i ? POS_W'(3) : POS_W'(1));
    end

    if (clear_i) begin
      for (int w = 0; w < ABSORB_WORDS; w++) buffer_d[w] = '0;
    end
    if (start_i) pos_d = start_pos_i;
  end

  // STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pos_q <= '0;
    else pos_q <= pos_d;
  end

  // Buffer bytes are data. The clear after every command, and the zero base in
  // the first cycle of the next one, both precede every use.
  always_ff @(posedge clk_i) begin
    for (int w = 0; w < ABSORB_WORDS; w++) buffer_q[w] <= buffer_d[w];
  end

  // CHECKS
  // Every buffer byte and the position carry parity compared in every cycle
  // of a command, so an upset is seen before it can reach a block. Between
  // commands they hold nothing, and the next command starts from a zero base
  // and a written position, so an upset there is dropped, not flagged. The
  // buffer is not checked in the first cycle of a command, which discards it.
  localparam int unsigned BUFFER_W = 64 * ABSORB_WORDS;

  logic [BUFFER_W-1:0] buffer_d_flat;
  logic [BUFFER_W-1:0] buffer_q_flat;
  logic                buffer_error;
  logic                pos_error;

  always_comb begin
    for (int w = 0; w < ABSORB_WORDS; w++) begin
      buffer_d_flat[64*w+:64] = buffer_d[w];
      buffer_q_flat[64*w+:64] = buffer_q[w];
    end
  end

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (BUFFER_W),
      .GROUP_W(8)
  ) u_buffer_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (buffer_d_flat),
      .q_i    (buffer_q_flat),
      .check_i(check_i && live_i && !fresh_i),
      .error_o(buffer_error)
  );

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (POS_W),
      .GROUP_W(POS_W)
  ) u_pos_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (pos_d),
      .q_i    (pos_q),
      .check_i(check_i && live_i),
      .error_o(pos_error)
  );

  assign error_o = buffer_error || pos_error;

  `CEL_ASSERT(AbsorbPosRange, pos_q < POS_W'(8 * ABSORB_WORDS))
  `CEL_ASSERT(AbsorbNoWriteWhenFull, write_i |-> (!full_o || take_i))
  `CEL_ASSERT(AbsorbWriteBytes, write_i |-> (write_bytes_i inside {[4'd1 : 4'd8]}))
  `CEL_ASSERT(AbsorbFinalFits, (take_i && final_i) |-> !over)
  `CEL_ASSERT(AbsorbFreshNoTake, fresh_i |-> !take_i)
  `CEL_ASSERT(AbsorbFfFromEmpty, ff_load_i |-> (pos_q == '0))
  `CEL_ASSERT(AbsorbFfFits, ff_load_i |-> (32'(ff_i.nbytes) + (ds_en_i ? 3 : 1) <= 32'(rate_bytes)))
endmodule
