// Signature and key parser: byte queue, element unpacker and format checks.
module cel_pack_parse
  import cel_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      abort_i,
    input  set_cfg_t  cfg_i,
    // commands in order
    input  logic      cmd_valid_i,
    output logic      cmd_ready_o,
    input  pack_cmd_t cmd_i,
    output logic      done_o,
    output logic      invalid_o,
    output logic      invalid_n_o,        // complement of invalid_o
    // bytes read by the DMA
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  bs_beat_t  in_i,
    // byte destinations
    output logic      tree_valid_o,
    input  logic      tree_ready_i,
    output bs_beat_t  tree_o,
    output logic      keys_valid_o,
    input  logic      keys_ready_i,
    output bs_beat_t  keys_o,
    // element destinations
    output logic      keys_elem_valid_o,
    input  logic      keys_elem_ready_i,
    output es_beat_t  keys_elem_o,
    output logic      arith_valid_o,
    input  logic      arith_ready_i,
    output es_beat_t  arith_o,
    output logic      mat_valid_o,
    input  logic      mat_ready_i,
    output es_beat_t  mat_o
);
  `include "cel_assert.svh"

  localparam int unsigned QUEUE_BYTES = 16;
  localparam int unsigned QCNT_W = $clog2(QUEUE_BYTES + 1);
  localparam int unsigned ACC_W = 128;
  localparam int unsigned ACNT_W = $clog2(ACC_W + 1);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned BYTES_W = 18;

  typedef enum logic [2:0] {
    P_IDLE,
    P_BYTES,
    P_END,
    P_ELEMS,
    P_PADDING,
    P_DONE
  } state_e;

  // BYTE QUEUE
  logic [QUEUE_BYTES-1:0][7:0] queue_q;
  logic [QUEUE_BYTES-1:0] queue_last_q;
  logic [QCNT_W-1:0] queue_count_q;
  // A second copy of the fill feeds the write side, to keep the load small on the
  // copy that the pop logic reads. Synthesis must keep the two apart.
  (* keep *)
  logic [QCNT_W-1:0] queue_tail_q;
  logic [3:0] pop_count;  // 0..8 bytes leave the queue this cycle
  logic in_fire;
  logic [QUEUE_BYTES-1:0][7:0] queue_bytes;
  logic [QUEUE_BYTES-1:0] queue_lasts;
  logic [QCNT_W-1:0] queue_fill;
  logic [QUEUE_BYTES-1:0][QCNT_W-1:0] in_offset;

  assign in_ready_o = abort_i || (queue_tail_q <= QCNT_W'(QUEUE_BYTES - 8));
  assign in_fire = in_valid_i && in_ready_o && !abort_i;

  // Arriving bytes are written behind the registered fill before the popped bytes
  // are shifted out. This keeps the pop count off the write index, where it made the
  // longest path of the parser. A beat is accepted only while at most eight bytes are held.
  always_comb begin
    queue_bytes = queue_q;
    queue_lasts = queue_last_q;
    queue_fill  = queue_tail_q;
    for (int unsigned s = 0; s < QUEUE_BYTES; s++) begin
      in_offset[s] = QCNT_W'(s) - queue_tail_q;
      if (in_fire && (QCNT_W'(s) >= queue_tail_q) && (in_offset[s] < QCNT_W'(in_i.nbytes))) begin
        queue_bytes[s] = in_i.data[in_offset[s][2:0]*8+:8];
        queue_lasts[s] = in_i.last && (in_offset[s] + 1'b1 == QCNT_W'(in_i.nbytes));
      end
    end
    if (in_fire) queue_fill = queue_tail_q + QCNT_W'(in_i.nbytes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      queue_last_q <= '0;
      queue_count_q <= '0;
      queue_tail_q <= '0;
    end else if (abort_i) begin
      queue_last_q  <= '0;
      queue_count_q <= '0;
      queue_tail_q  <= '0;
    end else begin
      queue_q <= queue_bytes >> (8 * pop_count);
      queue_last_q <= queue_lasts >> pop_count;
      queue_count_q <= queue_fill - QCNT_W'(pop_count);
      queue_tail_q <= queue_fill - QCNT_W'(pop_count);
    end
  end

  // COMMAND STATE
  state_e state_q;
  pack_cmd_t cmd_q;
  logic [BYTES_W-1:0] bytes_left_q;  // bytes still to take from the queue
  logic [COUNT_W-1:0] elems_left_q;
  // The verdict is held as a complementary pair up to the sequencer.
  (* keep *)
  logic invalid_q;  // sticky until PK_PARSE_END reports it
  (* keep *)
  logic invalid_n_q;
  logic read_ended_q;  // the last byte of the current read has left the queue
  logic [ACC_W-1:0] acc_q;
  logic [ACNT_W-1:0] acc_bits_q;
  logic [3:0] cmd_width;
  logic [ELEM_W-1:0] bound_q;
  logic [ACNT_W-1:0] w1_q, w2_q, w3_q, w4_q;  // one to four element widths
  logic [ELEM_W-1:0] elem_mask_q;

  assign cmd_width   = cmd_i.field_z ? cfg_i.width_z : cfg_i.width_p;
  assign cmd_ready_o = (state_q == P_IDLE) && !abort_i;

  // BYTES OF THE FRONT BEAT
  logic [3:0] take;
  logic take_ready;
  logic [63:0] front;
  logic [63:0] front_masked;
  logic [7:0] front_mask;

  always_comb begin
    take = (bytes_left_q >= BYTES_W'(8)) ? 4'd8 : 4'(bytes_left_q);
    take_ready = (queue_count_q >= QCNT_W'(take));
    front = queue_q[7:0];
    for (int unsigned k = 0; k < 8; k++) front_mask[k] = (k < take);
    for (int unsigned k = 0; k < 8; k++)
    front_masked[k*8+:8] = front_mask[k] ? front[k*8+:8] : 8'h00;
  end

  // END: bytes up to the read's last
  logic [3:0] end_take;
  logic end_found;
  logic [7:0] end_mask;

  always_comb begin
    end_take  = (queue_count_q >= QCNT_W'(8)) ? 4'd8 : 4'(queue_count_q);
    end_found = 1'b0;
    for (int k = 7; k >= 0; k--) begin
      if ((k < int'(end_take)) && queue_last_q[k]) begin
        end_take  = 4'(k + 1);
        end_found = 1'b1;
      end
    end
    for (int unsigned k = 0; k < 8; k++) end_mask[k] = (k < end_take);
  end

  // BYTE OUTPUT
  logic byte_dst_ready;
  logic bytes_fire;

  always_comb begin
    tree_o = '0;
    tree_o.data = front_masked;
    tree_o.nbytes = take;
    tree_o.last = (bytes_left_q == BYTES_W'(take));
    keys_o = tree_o;
    tree_valid_o = (state_q == P_BYTES) && (cmd_q.dst == PDST_TREE) && take_ready && !abort_i;
    keys_valid_o = (state_q == P_BYTES) && (cmd_q.dst == PDST_KEYS) && take_ready && !abort_i;
    unique case (cmd_q.dst)
      PDST_TREE: byte_dst_ready = tree_ready_i;
      PDST_KEYS: byte_dst_ready = keys_ready_i;
      default:   byte_dst_ready = 1'b1;
    endcase
    bytes_fire = (state_q == P_BYTES) && take_ready && byte_dst_ready && !abort_i;
  end

  // ELEMENT UNPACKER
  // The elements of a beat are cut from the accumulator by the width
  // multiples taken at the command, and the beat waits in elem_q for its
  // destination. The stage takes a new beat in the cycle the old one leaves.
  logic [2:0] avail;
  logic [2:0] elem_count;
  logic [3:0][ELEM_W-1:0] elem_raw;
  logic [3:0][ELEM_W-1:0] elem_out;
  logic [3:0] elem_bad;
  logic elem_dst_ready;
  logic elem_stage_ready;
  logic elems_fire;
  logic [ACNT_W-1:0] used_bits;
  logic acc_fill;
  logic [3:0] fill_bytes;
  es_beat_t elem_q;
  logic elem_valid_q;
  parse_dst_e elem_dst_q;

  always_comb begin
    avail = (acc_bits_q >= w4_q) ? 3'd4 : (acc_bits_q >= w3_q) ? 3'd3 :
        (acc_bits_q >= w2_q) ? 3'd2 : (acc_bits_q >= w1_q) ? 3'd1 : 3'd0;
    // Only whole beats are offered, so a later fill cannot change a waiting beat.
    elem_count = (elems_left_q < COUNT_W'(4)) ? 3'(elems_left_q) : 3'd4;
    if (avail < elem_count) elem_count = 3'd0;
    elem_raw[0] = ELEM_W'(acc_q) & elem_mask_q;
    elem_raw[1] = ELEM_W'(acc_q >> w1_q) & elem_mask_q;
    elem_raw[2] = ELEM_W'(acc_q >> w2_q) & elem_mask_q;
    elem_raw[3] = ELEM_W'(acc_q >> w3_q) & elem_mask_q;
    for (int unsigned j = 0; j < 4; j++) begin
      elem_bad[j] = (j < elem_count) && (elem_raw[j] >= bound_q);
      elem_out[j] = elem_bad[j] ? '0 : elem_raw[j];
    end
  end

  always_comb begin
    arith_o = elem_q;
    mat_o = elem_q;
    keys_elem_o = elem_q;
    arith_valid_o = elem_valid_q && (elem_dst_q == PDST_ARITH) && !abort_i;
    mat_valid_o = elem_valid_q && (elem_dst_q == PDST_MAT) && !abort_i;
    keys_elem_valid_o = elem_valid_q && (elem_dst_q == PDST_KEYS) && !abort_i;
    unique case (elem_dst_q)
      PDST_ARITH: elem_dst_ready = arith_ready_i;
      PDST_MAT: elem_dst_ready = mat_ready_i;
      PDST_KEYS: elem_dst_ready = keys_elem_ready_i;
      default: elem_dst_ready = 1'b1;
    endcase
    elem_stage_ready = !elem_valid_q || elem_dst_ready;
    elems_fire = (state_q == P_ELEMS) && (elem_count != 0) && elem_stage_ready && !abort_i;
    unique case (elem_count)
      3'd1: used_bits = w1_q;
      3'd2: used_bits = w2_q;
      3'd3: used_bits = w3_q;
      3'd4: used_bits = w4_q;
      default: used_bits = '0;
    endcase
    if (!elems_fire) used_bits = '0;
    fill_bytes = (bytes_left_q >= BYTES_W'(8)) ? 4'd8 : 4'(bytes_left_q);
    if (QCNT_W'(fill_bytes) > queue_count_q) fill_bytes = 4'(queue_count_q);
    acc_fill = (state_q == P_ELEMS) && (acc_bits_q <= ACNT_W'(ACC_W - 64)) && (fill_bytes != 0) &&
        !abort_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_q <= '0;
      elem_valid_q <= 1'b0;
      elem_dst_q <= PDST_ARITH;
    end else if (abort_i) begin
      elem_valid_q <= 1'b0;
    end else if (elem_stage_ready) begin
      elem_valid_q <= elems_fire;
      if (elems_fire) begin
        elem_q.elem  <= elem_out;
        elem_q.count <= EPB_W'(elem_count);
        elem_q.last  <= (elems_left_q == COUNT_W'(elem_count));
        elem_dst_q   <= cmd_q.dst;
      end
    end
  end

  // QUEUE POPS
  always_comb begin
    pop_count = '0;
    unique case (state_q)
      P_BYTES: if (bytes_fire) pop_count = take;
      P_END:   if (!read_ended_q) pop_count = end_take;
      P_ELEMS: if (acc_fill) pop_count = fill_bytes;
      default: pop_count = '0;
    endcase
  end

  // CONTROL
  logic [BYTES_W-1:0] packed_bytes;
  logic [BYTES_W+3:0] packed_bits;
  logic popped_last;
  logic [63:0] fill_data;

  assign packed_bits  = (BYTES_W + 4)'(cmd_i.count) * (BYTES_W + 4)'(cmd_width);
  assign packed_bytes = BYTES_W'((packed_bits + (BYTES_W + 4)'(7)) >> 3);

  always_comb begin
    popped_last = 1'b0;
    for (int unsigned k = 0; k < 8; k++) begin
      if ((k < pop_count) && queue_last_q[k]) popped_last = 1'b1;
    end
    for (int unsigned k = 0; k < 8; k++)
    fill_data[k*8+:8] = (k < fill_bytes) ? front[k*8+:8] : 8'h00;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= P_IDLE;
      cmd_q <= '0;
      bound_q <= '0;
      w1_q <= '0;
      w2_q <= '0;
      w3_q <= '0;
      w4_q <= '0;
      elem_mask_q <= '0;
      bytes_left_q <= '0;
      elems_left_q <= '0;
      invalid_q <= 1'b0;
      invalid_n_q <= 1'b1;
      read_ended_q <= 1'b1;
      acc_q <= '0;
      acc_bits_q <= '0;
    end else if (abort_i) begin
      state_q <= P_IDLE;
      invalid_q <= 1'b0;
      invalid_n_q <= 1'b1;
      read_ended_q <= 1'b1;
      acc_q <= '0;
      acc_bits_q <= '0;
    end else begin
      if (pop_count != '0) read_ended_q <= popped_last;

      unique case (state_q)
        P_IDLE: begin
          if (cmd_valid_i) begin
            cmd_q <= cmd_i;
            bound_q <= cmd_i.field_z ? cfg_i.desc.z : cfg_i.desc.p;
            w1_q <= ACNT_W'(cmd_width);
            w2_q <= ACNT_W'(cmd_width) << 1;
            w3_q <= (ACNT_W'(cmd_width) << 1) + ACNT_W'(cmd_width);
            w4_q <= ACNT_W'(cmd_width) << 2;
            elem_mask_q <= ELEM_W'((11'd1 << cmd_width) - 1'b1);
            bytes_left_q <= BYTES_W'(cmd_i.count);
            elems_left_q <= cmd_i.count;
            acc_q <= '0;
            acc_bits_q <= '0;
            unique case (cmd_i.op)
              PK_PARSE_BYTES: state_q <= (cmd_i.count == '0) ? P_DONE : P_BYTES;
              PK_PARSE_END: state_q <= read_ended_q ? P_DONE : P_END;
              PK_PARSE_ELEMS: begin
                bytes_left_q <= packed_bytes;
                state_q <= (cmd_i.count == '0) ? P_DONE : P_ELEMS;
              end
              default: state_q <= P_DONE;
            endcase
          end
        end

        P_BYTES: begin
          if (bytes_fire) begin
            bytes_left_q <= bytes_left_q - BYTES_W'(take);
            if (bytes_left_q == BYTES_W'(take)) state_q <= P_DONE;
          end
        end

        P_END: begin
          if (end_take != '0) begin
            for (int unsigned k = 0; k < 8; k++) begin
              if (end_mask[k] && (front[k*8+:8] != 8'h00)) invalid_q <= 1'b1;
              if (end_mask[k] && (front[k*8+:8] != 8'h00)) invalid_n_q <= 1'b0;
            end
            if (end_found) state_q <= P_DONE;
          end
        end

        P_ELEMS: begin
          logic [ ACC_W-1:0] acc;
          logic [ACNT_W-1:0] bits;
          // The fill is merged at the held bit count before the beat's elements are
          // shifted out. The element decision then drives one shifter and not the
          // fill's shift amount as well. A fill is taken only with at most 64 bits held.
          acc  = acc_q;
          bits = acc_bits_q;
          if (acc_fill) begin
            acc  = acc | (ACC_W'(fill_data) << acc_bits_q);
            bits = bits + ACNT_W'({fill_bytes, 3'b000});
            bytes_left_q <= bytes_left_q - BYTES_W'(fill_bytes);
          end
          acc_q <= acc >> used_bits;
          acc_bits_q <= bits - used_bits;
          if (elems_fire) begin
            if (elem_bad != '0) invalid_q <= 1'b1;
            if (elem_bad != '0) invalid_n_q <= 1'b0;
            elems_left_q <= elems_left_q - COUNT_W'(elem_count);
            if (elems_left_q == COUNT_W'(elem_count)) state_q <= P_PADDING;
          end
        end

        // the bits left in the last byte are padding and must be zero
        // and the last beat leaves the stage before the command is done
        P_PADDING: begin
          if (elem_stage_ready) begin
            if (acc_q != '0) invalid_q <= 1'b1;
            if (acc_q != '0) invalid_n_q <= 1'b0;
            state_q <= P_DONE;
          end
        end

        P_DONE: begin
          if (cmd_q.op == PK_PARSE_END) begin
            invalid_q   <= 1'b0;
            invalid_n_q <= 1'b1;
          end
          state_q <= P_IDLE;
        end

        default: state_q <= P_IDLE;
      endcase
    end
  end

  assign done_o = (state_q == P_DONE);
  assign invalid_o = invalid_q;
  assign invalid_n_o = invalid_n_q;

  // ASSERTIONS
  `CEL_ASSERT_HANDSHAKE(TreeHold, tree_valid_o, tree_ready_i, tree_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(KeysHold, keys_valid_o, keys_ready_i, keys_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(ArithHold, arith_valid_o, arith_ready_i, arith_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(MatHold, mat_valid_o, mat_ready_i, mat_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(KeysElemHold, keys_elem_valid_o, keys_elem_ready_i, keys_elem_o, abort_i)
  `CEL_ASSERT(QueueRange, queue_count_q <= QCNT_W'(QUEUE_BYTES))
  `CEL_ASSERT(QueueTailCopy, queue_tail_q == queue_count_q)
  `CEL_ASSERT(AccRange, acc_bits_q <= ACNT_W'(ACC_W))
  `CEL_ASSERT_DIS(PopAvailable, QCNT_W'(pop_count) <= queue_count_q, abort_i)
endmodule
