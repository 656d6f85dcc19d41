// Section packer: elements and bytes into one byte-aligned output stream.
module cel_pack_emit
  import cel_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     abort_i,
    input  set_cfg_t                 cfg_i,
    // commands in order
    input  logic                     cmd_valid_i,
    output logic                     cmd_ready_o,
    input  pack_cmd_t                cmd_i,
    output logic                     done_o,
    input  logic                     done_ready_i,     // done is held while another engine reports
    // sections
    input  logic                     arith_s_valid_i,
    output logic                     arith_s_ready_o,
    input  es_beat_t                 arith_s_i,
    input  logic                     arith_y_valid_i,
    output logic                     arith_y_ready_o,
    input  es_beat_t                 arith_y_i,
    input  elem_t     [   MAX_N-1:0] mat_v_i,
    input  logic      [DIGEST_W-1:0] salt_verify_i,
    input  logic      [DIGEST_W-1:0] salt_sign_i,
    input  logic                     tree_in_valid_i,
    output logic                     tree_in_ready_o,
    input  bs_beat_t                 tree_in_i,
    input  logic                     key_pk_valid_i,
    output logic                     key_pk_ready_o,
    input  bs_beat_t                 key_pk_i,
    input  logic                     key_s_valid_i,
    output logic                     key_s_ready_o,
    input  es_beat_t                 key_s_i,
    // packed output, towards the shake to core cmd.core
    output logic      [   PATHS-1:0] shake_valid_o,
    input  logic      [   PATHS-1:0] shake_ready_i,
    output bs_beat_t                 shake_o,
    output logic                     dma_valid_o,
    input  logic                     dma_ready_i,
    output bs_beat_t                 dma_o
);
  `include "cel_assert.svh"

  localparam int unsigned ACC_W = 192;
  localparam int unsigned ACNT_W = $clog2(ACC_W + 1);
  localparam int unsigned MAT_PER_CYCLE = 8;  // 64 bits or more of v per cycle
  localparam int unsigned CHUNK_W = MAT_PER_CYCLE * ELEM_W;
  localparam int unsigned SEC_W = 2;

  typedef enum logic [1:0] {
    E_IDLE,
    E_RUN,
    E_FLUSH,
    E_DONE
  } state_e;

  state_e state_q;
  pack_cmd_t cmd_q;
  logic [SEC_W-1:0] sec_q;
  logic [N_W-1:0] remain_q;  // elements or bytes of the current section
  logic [N_W-1:0] index_q;  // next element or byte of the current section
  logic [ACC_W-1:0] acc_q;
  logic [ACNT_W-1:0] acc_bits_q;

  section_t section;
  logic section_open;

  always_comb begin
    unique case (sec_q)
      2'd0: section = cmd_q.sec[0];
      2'd1: section = cmd_q.sec[1];
      default: section = cmd_q.sec[2];
    endcase
  end
  assign section_open = (state_q == E_RUN) && (remain_q != '0);
  assign cmd_ready_o  = (state_q == E_IDLE) && !abort_i;

  // OUTPUT BEAT
  logic out_ready;
  logic out_offer;
  logic out_fire;
  logic out_last;
  logic [3:0] out_bytes;
  bs_beat_t beat;
  logic [PATHS-1:0] core_hot;  // the core that a shake stream goes to

  // The core comes from the held command, so it stays fixed for a whole stream.
  if (PATHS > 1) begin : g_core
    assign core_hot = PATHS'(1) << cmd_q.core;
  end else begin : g_one_core
    assign core_hot = 1'b1;
  end

  assign out_ready = cmd_q.to_dma ? dma_ready_i : |(shake_ready_i & core_hot);

  // A full beat goes out while running only when more bits follow it, so the
  // final beat always carries last.
  always_comb begin
    out_offer = 1'b0;
    out_last  = 1'b0;
    out_bytes = 4'd8;
    if ((state_q == E_RUN) && (acc_bits_q > ACNT_W'(64))) out_offer = 1'b1;
    if ((state_q == E_FLUSH) && (acc_bits_q != '0)) begin
      out_offer = 1'b1;
      if (acc_bits_q <= ACNT_W'(64)) begin
        out_last  = 1'b1;
        out_bytes = 4'((acc_bits_q + ACNT_W'(7)) >> 3);
      end
    end
    beat = '0;
    beat.data = acc_q[63:0];
    beat.nbytes = out_bytes;
    beat.last = out_last;
    shake_o = beat;
    dma_o = beat;
    shake_valid_o = {PATHS{out_offer && !cmd_q.to_dma && !abort_i}} & core_hot;
    dma_valid_o = out_offer && cmd_q.to_dma && !abort_i;
  end

  assign out_fire = out_offer && out_ready && !abort_i;

  // SECTION INPUT
  logic in_room;
  logic in_fire;
  logic [CHUNK_W-1:0] chunk;
  logic [ACNT_W-1:0] chunk_bits;
  logic [N_W-1:0] chunk_count;
  logic [ELEM_W-1:0] elem_mask_q;
  logic [MAT_PER_CYCLE:0][ACNT_W-1:0] offset_q;  // j element widths, j = 0..8
  logic [DIGEST_W-1:0] salt;
  logic [63:0] salt_word;
  es_beat_t elem_beat;
  logic [3:0] mat_take;
  elem_t [MAT_PER_CYCLE-1:0] mat_group;  // the eight v elements from index_q

  assign in_room = (acc_bits_q <= ACNT_W'(ACC_W - CHUNK_W));
  assign salt = (cmd_q.side == TSIDE_SIGN) ? salt_sign_i : salt_verify_i;
  assign salt_word = salt[index_q[5:3]*64+:64];
  always_comb begin
    unique case (section.src)
      SEC_ARITH_S: elem_beat = arith_s_i;
      SEC_KEY_S:   elem_beat = key_s_i;
      default:     elem_beat = arith_y_i;
    endcase
  end
  assign mat_take  = (remain_q >= N_W'(MAT_PER_CYCLE)) ? 4'(MAT_PER_CYCLE) : 4'(remain_q);

  // A v section starts at element 0 and steps by eight, so index_q selects a whole
  // group of eight and needs no adder ahead of the element select.
  assign mat_group = mat_v_i[index_q[N_W-2:3]*MAT_PER_CYCLE+:MAT_PER_CYCLE];

  always_comb begin
    chunk = '0;
    chunk_bits = '0;
    chunk_count = '0;
    in_fire = 1'b0;
    arith_s_ready_o = abort_i;
    arith_y_ready_o = abort_i;
    tree_in_ready_o = abort_i;
    key_pk_ready_o = abort_i;
    key_s_ready_o = abort_i;
    unique case (section.src)
      SEC_ARITH_S, SEC_ARITH_Y, SEC_KEY_S: begin
        unique case (section.src)
          SEC_ARITH_S: begin
            arith_s_ready_o = section_open && in_room && !abort_i;
            in_fire = arith_s_ready_o && arith_s_valid_i;
          end
          SEC_KEY_S: begin
            key_s_ready_o = section_open && in_room && !abort_i;
            in_fire = key_s_ready_o && key_s_valid_i;
          end
          default: begin
            arith_y_ready_o = section_open && in_room && !abort_i;
            in_fire = arith_y_ready_o && arith_y_valid_i;
          end
        endcase
        for (int unsigned j = 0; j < ELEMS_PER_BEAT; j++) begin
          if (j < elem_beat.count) begin
            chunk = chunk | (CHUNK_W'(elem_beat.elem[j] & elem_mask_q) << offset_q[j]);
          end
        end
        chunk_bits  = offset_q[elem_beat.count];
        chunk_count = N_W'(elem_beat.count);
      end
      SEC_MAT_V: begin
        in_fire = section_open && in_room && !abort_i;
        for (int unsigned j = 0; j < MAT_PER_CYCLE; j++) begin
          if ((j < mat_take) && (index_q < N_W'(MAX_N))) begin
            chunk = chunk | (CHUNK_W'(mat_group[j] & elem_mask_q) << offset_q[j]);
          end
        end
        chunk_bits  = mat_take[3] ? offset_q[MAT_PER_CYCLE] : offset_q[mat_take[2:0]];  // 0..8
        chunk_count = N_W'(mat_take);
      end
      SEC_SALT: begin
        in_fire = section_open && in_room && !abort_i;
        for (int unsigned k = 0; k < 8; k++) begin
          if (N_W'(k) < remain_q) chunk[k*8+:8] = salt_word[k*8+:8];
        end
        chunk_count = (remain_q >= N_W'(8)) ? N_W'(8) : remain_q;
        chunk_bits  = ACNT_W'(chunk_count) << 3;
      end
      SEC_TREE: begin
        tree_in_ready_o = section_open && in_room && !abort_i;
        in_fire = section_open && in_room && !abort_i && tree_in_valid_i;
        chunk = CHUNK_W'(tree_in_i.data);
        chunk_bits = ACNT_W'(tree_in_i.nbytes) << 3;
        chunk_count = N_W'(tree_in_i.nbytes);
      end
      SEC_KEY_SEEDPK: begin
        key_pk_ready_o = section_open && in_room && !abort_i;
        in_fire = section_open && in_room && !abort_i && key_pk_valid_i;
        chunk = CHUNK_W'(key_pk_i.data);
        chunk_bits = ACNT_W'(key_pk_i.nbytes) << 3;
        chunk_count = N_W'(key_pk_i.nbytes);
      end
      default: ;
    endcase
  end

  // NEXT SECTION
  logic [SEC_W-1:0] next_sec;
  logic next_is_open;
  section_t next_section;

  assign next_sec = sec_q + 1'b1;
  always_comb begin
    unique case (sec_q)
      2'd0: next_section = cmd_q.sec[1];
      2'd1: next_section = cmd_q.sec[2];
      default: next_section = '0;
    endcase
  end

  assign next_is_open = (next_section.src != SEC_NONE);

  // SECTION WIDTH
  // The element width, its mask and the element offsets are registered when a section
  // starts, to keep the section select and the multiplies off the packing shifters.
  section_e start_source;
  logic [3:0] start_width;
  logic [MAT_PER_CYCLE:0][ACNT_W-1:0] start_offset;

  always_comb begin
    start_source = (state_q == E_IDLE) ? cmd_i.sec[0].src : next_section.src;
    start_width  = (start_source == SEC_MAT_V) ? cfg_i.width_z : cfg_i.width_p;
    for (int unsigned j = 0; j <= MAT_PER_CYCLE; j++) begin
      start_offset[j] = ACNT_W'(j) * ACNT_W'(start_width);
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= E_IDLE;
      cmd_q <= '0;
      sec_q <= '0;
      remain_q <= '0;
      index_q <= '0;
      acc_q <= '0;
      acc_bits_q <= '0;
      elem_mask_q <= '0;
      offset_q <= '0;
    end else if (abort_i) begin
      state_q <= E_IDLE;
      acc_q <= '0;
      acc_bits_q <= '0;
    end else begin
      logic [ACC_W-1:0] acc;
      logic [ACNT_W-1:0] bits;
      logic section_end;
      acc  = acc_q;
      bits = acc_bits_q;
      if (out_fire) begin
        acc  = acc >> 64;
        bits = (bits > ACNT_W'(64)) ? bits - ACNT_W'(64) : '0;
      end
      section_end = 1'b0;

      unique case (state_q)
        E_IDLE: begin
          if (cmd_valid_i) begin
            cmd_q <= cmd_i;
            sec_q <= '0;
            remain_q <= (cmd_i.sec[0].src == SEC_NONE) ? '0 : cmd_i.sec[0].count;
            index_q <= '0;
            elem_mask_q <= ELEM_W'((11'd1 << start_width) - 1'b1);
            offset_q <= start_offset;
            acc  = '0;
            bits = '0;
            state_q <= (cmd_i.sec[0].src == SEC_NONE) ? E_FLUSH : E_RUN;
          end
        end

        E_RUN: begin
          if (in_fire) begin
            acc  = acc | (ACC_W'(chunk) << bits);
            bits = bits + chunk_bits;
            index_q  <= index_q + chunk_count;
            remain_q <= (chunk_count >= remain_q) ? '0 : remain_q - chunk_count;
            section_end = (chunk_count >= remain_q);
          end
          if (remain_q == '0) section_end = 1'b1;
          if (section_end) begin
            // pad the section to a byte
            bits = (bits + ACNT_W'(7)) & ~ACNT_W'(7);
            index_q <= '0;
            sec_q <= next_sec;
            elem_mask_q <= ELEM_W'((11'd1 << start_width) - 1'b1);
            offset_q <= start_offset;
            remain_q <= next_is_open ? next_section.count : '0;
            if (!next_is_open) state_q <= E_FLUSH;
          end
        end

        E_FLUSH: begin
          if ((acc_bits_q == '0) || (out_fire && out_last)) state_q <= E_DONE;
        end

        E_DONE: if (done_ready_i) state_q <= E_IDLE;

        default: state_q <= E_IDLE;
      endcase

      acc_q <= acc;
      acc_bits_q <= bits;
    end
  end

  assign done_o = (state_q == E_DONE) && done_ready_i;

  // ASSERTIONS
  for (genvar c = 0; c < PATHS; c++) begin : g_shake_hold
    `CEL_ASSERT_HANDSHAKE(ShakeHold, shake_valid_o[c], shake_ready_i[c], shake_o, abort_i)
  end
  `CEL_ASSERT(OneShakeStream, $onehot0(shake_valid_o))
  `CEL_ASSERT(CoreBuilt,
              (cmd_valid_i && cmd_ready_o && !cmd_i.to_dma) |-> (32'(cmd_i.core) < PATHS))
  `CEL_ASSERT_HANDSHAKE(DmaHold, dma_valid_o, dma_ready_i, dma_o, abort_i)
  `CEL_ASSERT(AccRange, acc_bits_q <= ACNT_W'(ACC_W))
  `CEL_ASSERT_DIS(MatGroupAligned,
                  section_open && (section.src == SEC_MAT_V) |-> (index_q[2:0] == '0), abort_i)
  `CEL_ASSERT_DIS(
      WidthHeld,
      (state_q == E_RUN) |-> (offset_q[1] == ACNT_W'((section.src == SEC_MAT_V) ? cfg_i.width_z : cfg_i.width_p)),
      abort_i)
  `CEL_ASSERT_DIS(
      KeySeedLastAtEnd,
      (in_fire && (section.src == SEC_KEY_SEEDPK)) |-> (key_pk_i.last == (chunk_count >= remain_q)),
      abort_i)
  `CEL_ASSERT_DIS(
      BeatFitsSection,
      (in_fire && (section.src inside {SEC_ARITH_S, SEC_ARITH_Y, SEC_TREE, SEC_KEY_SEEDPK, SEC_KEY_S})) |-> (chunk_count <= remain_q),
      abort_i)
endmodule
