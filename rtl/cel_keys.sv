// Key slots with use policy, SECDED storage and zeroization.
module cel_keys
  import cel_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       abort_i,
    input  set_cfg_t                   cfg_i,
    // commands from cel_seq
    input  logic                       cmd_valid_i,
    output logic                       cmd_ready_o,
    input  key_cmd_t                   cmd_i,
    output logic                       done_o,
    // every slot erased, from cel_csr (lifecycle change or fault outside a job)
    input  logic                       zeroize_all_i,
    output slot_info_t [KEY_SLOTS-1:0] slot_info_o,
    // public key from the parser
    input  logic                       pack_valid_i,
    output logic                       pack_ready_o,
    input  bs_beat_t                   pack_i,
    input  logic                       pack_elem_valid_i,
    output logic                       pack_elem_ready_o,
    input  es_beat_t                   pack_elem_i,
    // KEYGEN inputs: seed_sk bytes, squeezed seed_pk, computed s
    input  logic                       seed_valid_i,
    output logic                       seed_ready_o,
    input  bs_beat_t                   seed_i,
    input  logic                       sqz_valid_i,
    output logic                       sqz_ready_o,
    input  bs_beat_t                   sqz_i,
    input  logic                       s_valid_i,
    output logic                       s_ready_o,
    input  es_beat_t                   s_i,
    // outputs
    output logic                       secret_valid_o,
    input  logic                       secret_ready_i,
    output bs_beat_t                   secret_o,
    output logic                       public_valid_o,
    input  logic                       public_ready_i,
    output bs_beat_t                   public_o,
    output logic                       s_valid_o,
    input  logic                       s_ready_i,
    output es_beat_t                   s_o,
    // public key towards the packer: seed_pk bytes, then s elements
    output logic                       pk_valid_o,
    input  logic                       pk_ready_i,
    output bs_beat_t                   pk_o,
    output logic                       pk_s_valid_o,
    input  logic                       pk_s_ready_i,
    output es_beat_t                   pk_s_o,
    output logic       [ DIGEST_W-1:0] seed_pk_o,
    output logic                       sweep_done_o,
    output logic                       fault_o,
    output logic                       sec_o
);

  `include "cel_assert.svh"

  // ---------------------------------------------------------------------------
  // STORAGE LAYOUT
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOT_BITS = (KEY_SLOTS > 1) ? $clog2(KEY_SLOTS) : 1;
  localparam int unsigned SEED_WORDS = DIGEST_W / 64;  // per seed
  localparam int unsigned SEED_WORD_W = $clog2(2 * SEED_WORDS);
  localparam int unsigned S_PER_WORD = 4;
  localparam int unsigned S_WORDS = MAX_N / S_PER_WORD;
  localparam int unsigned S_WORD_W = $clog2(S_WORDS);
  localparam int unsigned S_DATA_W = S_PER_WORD * ELEM_W;
  localparam int unsigned SEED_DEPTH = KEY_SLOTS * 2 * SEED_WORDS;
  localparam int unsigned S_DEPTH = KEY_SLOTS * S_WORDS;
  localparam int unsigned SEED_ADDR_W = $clog2(SEED_DEPTH);
  localparam int unsigned S_ADDR_W = $clog2(S_DEPTH);
  localparam int unsigned SWEEP_W = S_ADDR_W + 1;
  localparam int unsigned OUT_DEPTH = 4;

  typedef enum logic [3:0] {
    KS_SWEEP,
    KS_IDLE,
    KS_STORE_SEED,
    KS_STORE_S,
    KS_READ,
    KS_ZERO,
    KS_COMMIT
  } key_state_e;

  typedef enum logic [2:0] {
    READ_SELECT,  // seed_pk into seed_pk_o
    READ_PUBLIC,  // seed_pk on public_o
    READ_S,  // s on s_o
    READ_SECRET,  // seed_sk on secret_o
    READ_PK_SEED,  // seed_pk on pk_o, then READ_PK_S
    READ_PK_S  // s on pk_s_o
  } read_kind_e;

  typedef enum logic [1:0] {
    BYTES_PARSER,
    BYTES_RNG,
    BYTES_SQUEEZE
  } byte_src_e;

  localparam logic HALF_SK = 1'b0;  // seed words of a slot: seed_sk, then seed_pk
  localparam logic HALF_PK = 1'b1;

  // ---------------------------------------------------------------------------
  // CONTROL STATE
  // ---------------------------------------------------------------------------
  key_state_e                 state_q;
  key_state_e                 state_d;
  read_kind_e                 kind_q;
  logic       [SLOT_BITS-1:0] slot_q;
  logic       [  SWEEP_W-1:0] count_q;  // words written or requested
  logic       [  SWEEP_W-1:0] count_d;
  logic       [   S_WORD_W:0] recv_q;  // words returned by a read
  logic       [   S_WORD_W:0] total_q;  // words of the running command
  logic       [      N_W-1:0] left_q;  // elements still to store
  byte_src_e                  byte_src_q;
  logic                       half_q;  // seed half written by KS_STORE_SEED
  logic                       then_s_q;  // KEY_IMPORT goes on to s
  logic                       elem_arith_q;  // s comes from cel_arith
  logic                       pending_q;  // read data arrives next cycle
  logic                       zeroize_all_q;
  (* keep *)
  slot_info_t [KEY_SLOTS-1:0] info_q;
  (* keep *)
  slot_info_t [KEY_SLOTS-1:0] info_copy_q;
  (* keep *)
  logic       [KEY_SLOTS-1:0] info_parity_q;
  (* keep *)
  logic       [KEY_SLOTS-1:0] info_copy_parity_q;
  slot_info_t [KEY_SLOTS-1:0] info;
  slot_info_t [KEY_SLOTS-1:0] info_d;
  logic                       info_repaired;
  logic       [ DIGEST_W-1:0] seed_pk_q;
  logic                       done_q;
  logic                       fault_q;
  logic                       sec_q;
  logic                       sweep_done_q;

  logic       [   S_WORD_W:0] seed_total;
  logic       [   S_WORD_W:0] s_total;
  logic       [          1:0] s_last_count;

  // 2 LB bytes in 8-byte words, n - k elements in words of four
  assign seed_total = (S_WORD_W + 1)'(cfg_i.lambda_bytes >> 2);
  assign s_total = (S_WORD_W + 1)'((cfg_i.n_minus_k + N_W'(S_PER_WORD - 1)) >> 2);
  assign s_last_count = cfg_i.n_minus_k[1:0];

  // ---------------------------------------------------------------------------
  // RAMS WITH SECDED
  // ---------------------------------------------------------------------------
  logic                   seed_req;
  logic                   seed_we;
  logic [SEED_ADDR_W-1:0] seed_addr;
  logic [           63:0] seed_wdata;
  logic [           63:0] seed_rdata;
  logic                   seed_single;
  logic                   seed_double;
  logic                   s_req;
  logic                   s_we;
  logic [   S_ADDR_W-1:0] s_addr;
  logic [   S_DATA_W-1:0] s_wdata;
  logic [   S_DATA_W-1:0] s_rdata;
  logic                   s_single;
  logic                   s_double;

  cel_keys_mem #(
      .SEED_DEPTH(SEED_DEPTH),
      .S_DEPTH   (S_DEPTH),
      .S_DATA_W  (S_DATA_W)
  ) u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seed_req_i   (seed_req),
      .seed_we_i    (seed_we),
      .seed_addr_i  (seed_addr),
      .seed_wdata_i (seed_wdata),
      .seed_rdata_o (seed_rdata),
      .seed_single_o(seed_single),
      .seed_double_o(seed_double),
      .s_req_i      (s_req),
      .s_we_i       (s_we),
      .s_addr_i     (s_addr),
      .s_wdata_i    (s_wdata),
      .s_rdata_o    (s_rdata),
      .s_single_o   (s_single),
      .s_double_o   (s_double)
  );

  // ---------------------------------------------------------------------------
  // ELEMENT GATHERING FOR STORE
  // ---------------------------------------------------------------------------
  logic                    gather_write;
  logic     [S_DATA_W-1:0] gather_word;
  logic                    gather_empty;
  logic                    elem_take;
  logic                    elem_open;
  es_beat_t                elem_in;

  assign elem_open = (state_q == KS_STORE_S) && (left_q != '0);
  assign elem_in = elem_arith_q ? s_i : pack_elem_i;
  assign pack_elem_ready_o = (elem_open && !elem_arith_q) || abort_i;
  assign s_ready_o = (elem_open && elem_arith_q) || abort_i;
  assign elem_take = elem_open && !abort_i && (elem_arith_q ? s_valid_i : pack_elem_valid_i);

  cel_keys_gather #(
      .S_PER_WORD(S_PER_WORD)
  ) u_gather (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (state_q == KS_STORE_S),
      .left_zero_i(left_q == '0),
      .take_i     (elem_take),
      .elem_i     (elem_in.elem),
      .count_i    (elem_in.count),
      .write_o    (gather_write),
      .word_o     (gather_word),
      .empty_o    (gather_empty)
  );

  // ---------------------------------------------------------------------------
  // READ RETURN
  // ---------------------------------------------------------------------------
  logic                           out_push;
  logic                           out_ready;
  logic                           out_valid;
  logic [                   64:0] out_data;  // word and last flag
  logic [                   64:0] out_head;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_level;
  logic                           out_pop;
  logic                           read_last;
  logic                           read_room;
  logic [                   63:0] read_word;
  logic                           read_s_ram;
  logic                           read_half;
  logic                           pk_seed_end;

  assign read_s_ram = (kind_q == READ_S) || (kind_q == READ_PK_S);
  assign read_half = (kind_q == READ_SECRET) ? HALF_SK : HALF_PK;
  assign read_word = read_s_ram ? 64'(s_rdata) : seed_rdata;
  assign read_last = (recv_q == total_q - 1'b1);
  assign out_push = pending_q && (kind_q != READ_SELECT);
  assign out_data = {read_last, read_word};

  // requests stop while the words in flight could overrun the output queue
  assign read_room = (kind_q == READ_SELECT) || ((32'(out_level) + 32'(pending_q)) < OUT_DEPTH - 1);

  cel_fifo #(
      .WIDTH(65),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i || zeroize_all_q),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .level_o    (out_level)
  );

  bs_beat_t seed_beat;
  es_beat_t s_beat;

  assign seed_beat = '{data: out_head[63:0], nbytes: 4'd8, last: out_head[64]};
  always_comb begin
    s_beat = '0;
    for (int unsigned e = 0; e < S_PER_WORD; e++) begin
      s_beat.elem[e] = out_head[e*ELEM_W+:ELEM_W];
    end
    s_beat.last = out_head[64];
    s_beat.count = (out_head[64] && (s_last_count != '0)) ? EPB_W'(s_last_count) :
                                                            EPB_W'(S_PER_WORD);
  end

  // Every output shows data only while it is the one being read, so the words
  // of seed_sk in the queue never reach another port.
  assign secret_valid_o = out_valid && (kind_q == READ_SECRET) && !abort_i;
  assign public_valid_o = out_valid && (kind_q == READ_PUBLIC) && !abort_i;
  assign s_valid_o = out_valid && (kind_q == READ_S) && !abort_i;
  assign pk_valid_o = out_valid && (kind_q == READ_PK_SEED) && !abort_i;
  assign pk_s_valid_o = out_valid && (kind_q == READ_PK_S) && !abort_i;
  assign secret_o = secret_valid_o ? seed_beat : '0;
  assign public_o = public_valid_o ? seed_beat : '0;
  assign s_o = s_valid_o ? s_beat : '0;
  assign pk_o = pk_valid_o ? seed_beat : '0;
  assign pk_s_o = pk_s_valid_o ? s_beat : '0;

  assign out_pop = (secret_valid_o && secret_ready_i) || (public_valid_o && public_ready_i) ||
                   (s_valid_o && s_ready_i) || (pk_valid_o && pk_ready_i) ||
                   (pk_s_valid_o && pk_s_ready_i);

  // ---------------------------------------------------------------------------
  // SEQUENCING
  // ---------------------------------------------------------------------------
  logic     take_cmd;
  logic     seed_take;
  logic     seed_open;
  bs_beat_t seed_in;
  logic     cmd_built;
  logic     read_req;
  logic     read_done;

  assign cmd_ready_o = (state_q == KS_IDLE) && !zeroize_all_q && !abort_i;
  assign take_cmd = cmd_valid_i && cmd_ready_o;
  assign cmd_built = (cmd_i.op <= KEY_COMMIT_SIGN);

  // seed bytes from the parser, the random bytes or the squeeze stream
  assign seed_open = (state_q == KS_STORE_SEED) && !abort_i;
  assign pack_ready_o = (seed_open && (byte_src_q == BYTES_PARSER)) || abort_i;
  assign seed_ready_o = (seed_open && (byte_src_q == BYTES_RNG)) || abort_i;
  assign sqz_ready_o = (seed_open && (byte_src_q == BYTES_SQUEEZE)) || abort_i;
  always_comb begin
    unique case (byte_src_q)
      BYTES_RNG: begin
        seed_take = seed_open && seed_valid_i;
        seed_in   = seed_i;
      end
      BYTES_SQUEEZE: begin
        seed_take = seed_open && sqz_valid_i;
        seed_in   = sqz_i;
      end
      default: begin
        seed_take = seed_open && pack_valid_i;
        seed_in   = pack_i;
      end
    endcase
  end

  assign read_req = (state_q == KS_READ) && (count_q < SWEEP_W'(total_q)) && read_room;
  assign read_done = (kind_q == READ_SELECT) ? (pending_q && read_last) : (out_pop && out_head[64]);
  assign pk_seed_end = read_done && (kind_q == READ_PK_SEED);

  always_comb begin
    state_d = state_q;
    count_d = count_q;

    seed_req = 1'b0;
    seed_we = 1'b0;
    seed_addr = '0;
    seed_wdata = '0;
    s_req = 1'b0;
    s_we = 1'b0;
    s_addr = '0;
    s_wdata = '0;

    unique case (state_q)
      KS_SWEEP: begin
        seed_req = (count_q < SWEEP_W'(SEED_DEPTH));
        seed_we = 1'b1;
        seed_addr = SEED_ADDR_W'(count_q);
        s_req = 1'b1;
        s_we = 1'b1;
        s_addr = S_ADDR_W'(count_q);
        count_d = count_q + 1'b1;
        if (count_q == SWEEP_W'(S_DEPTH - 1)) state_d = KS_IDLE;
      end
      KS_IDLE: begin
        count_d = '0;
        if (take_cmd) begin
          unique case (cmd_i.op)
            KEY_IMPORT, KEY_STORE_SK, KEY_STORE_SEEDPK: state_d = KS_STORE_SEED;
            KEY_STORE_S: state_d = KS_STORE_S;
            KEY_SELECT, KEY_READ_SEEDPK, KEY_READ_S, KEY_READ_SK, KEY_EMIT_PK: state_d = KS_READ;
            KEY_ZEROIZE: state_d = KS_ZERO;
            KEY_COMMIT, KEY_COMMIT_SIGN: state_d = KS_COMMIT;
            default: state_d = KS_IDLE;
          endcase
        end
      end
      KS_STORE_SEED: begin
        seed_req  = seed_take;
        seed_we   = 1'b1;
        seed_addr = {slot_q, half_q, count_q[SEED_WORD_W-2:0]};
        for (int unsigned b = 0; b < 8; b++) begin
          if (4'(b) < seed_in.nbytes) seed_wdata[b*8+:8] = seed_in.data[b*8+:8];
        end
        if (seed_take) begin
          count_d = count_q + 1'b1;
          if (count_q == SWEEP_W'(seed_total - 1'b1)) begin
            state_d = then_s_q ? KS_STORE_S : KS_IDLE;
            count_d = '0;
          end
        end
      end
      KS_STORE_S: begin
        s_req = gather_write;
        s_we = 1'b1;
        s_addr = {slot_q, count_q[S_WORD_W-1:0]};
        s_wdata = gather_word;
        if (gather_write) count_d = count_q + 1'b1;
        if ((left_q == '0) && gather_empty) state_d = KS_IDLE;
      end
      KS_READ: begin
        if (read_s_ram) begin
          s_req  = read_req;
          s_addr = {slot_q, count_q[S_WORD_W-1:0]};
        end else begin
          seed_req  = read_req;
          seed_addr = {slot_q, read_half, count_q[SEED_WORD_W-2:0]};
        end
        if (read_req) count_d = count_q + 1'b1;
        if (pk_seed_end) count_d = '0;
        else if (read_done) state_d = KS_IDLE;
      end
      KS_ZERO: begin
        seed_req = (count_q < SWEEP_W'(2 * SEED_WORDS));
        seed_we = 1'b1;
        seed_addr = {slot_q, count_q[SEED_WORD_W-1:0]};
        s_req = 1'b1;
        s_we = 1'b1;
        s_addr = {slot_q, count_q[S_WORD_W-1:0]};
        count_d = count_q + 1'b1;
        if (count_q == SWEEP_W'(S_WORDS - 1)) state_d = KS_IDLE;
      end
      KS_COMMIT: state_d = KS_IDLE;
      default:   state_d = KS_IDLE;
    endcase

    // an abort drops the command, a zeroize of every slot sweeps again
    if (abort_i && (state_q != KS_SWEEP) && (state_q != KS_ZERO)) state_d = KS_IDLE;
    if (zeroize_all_q) begin
      state_d = KS_SWEEP;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= KS_SWEEP;
      kind_q        <= READ_SELECT;
      byte_src_q    <= BYTES_PARSER;
      half_q        <= HALF_PK;
      then_s_q      <= 1'b0;
      elem_arith_q  <= 1'b0;
      slot_q        <= '0;
      count_q       <= '0;
      recv_q        <= '0;
      total_q       <= '0;
      left_q        <= '0;
      pending_q     <= 1'b0;
      zeroize_all_q <= 1'b0;
      sweep_done_q  <= 1'b0;
    end else begin
      state_q       <= state_d;
      count_q       <= count_d;
      zeroize_all_q <= zeroize_all_i;
      // a read issued as a zeroize of every slot starts must not land in the
      // cleared queue, or the next read would return it first
      pending_q     <= read_req && !abort_i && !zeroize_all_q;
      if ((state_q == KS_SWEEP) && (state_d == KS_IDLE)) sweep_done_q <= 1'b1;

      if (take_cmd) begin
        slot_q  <= cmd_i.slot[SLOT_BITS-1:0];
        recv_q  <= '0;
        total_q <= seed_total;
        unique case (cmd_i.op)
          KEY_READ_S: begin
            kind_q  <= READ_S;
            total_q <= s_total;
          end
          KEY_READ_SEEDPK: kind_q <= READ_PUBLIC;
          KEY_READ_SK:     kind_q <= READ_SECRET;
          KEY_EMIT_PK:     kind_q <= READ_PK_SEED;
          default:         kind_q <= READ_SELECT;
        endcase
        unique case (cmd_i.op)
          KEY_STORE_SK:     byte_src_q <= BYTES_RNG;
          KEY_STORE_SEEDPK: byte_src_q <= BYTES_SQUEEZE;
          default:          byte_src_q <= BYTES_PARSER;
        endcase
        half_q <= (cmd_i.op == KEY_STORE_SK) ? HALF_SK : HALF_PK;
        then_s_q <= (cmd_i.op == KEY_IMPORT);
        elem_arith_q <= (cmd_i.op == KEY_STORE_S);
        left_q <= cfg_i.n_minus_k;
      end else if (pk_seed_end) begin
        kind_q  <= READ_PK_S;
        total_q <= s_total;
        recv_q  <= '0;
      end else begin
        if (pending_q) recv_q <= recv_q + 1'b1;
        if (elem_take) left_q <= left_q - N_W'(elem_in.count);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT FLAGS AND SELECTED SEED_PK
  // ---------------------------------------------------------------------------
  // The flags of each slot are held twice, each copy with a parity bit. One
  // copy that fails its parity is rewritten from the other and counted as
  // corrected. Both failing, or both passing while they differ, cannot be
  // resolved, and the slot reads empty.
  logic [KEY_SLOTS-1:0] info_fixed;

  for (genvar k = 0; k < KEY_SLOTS; k++) begin : g_info_check
    logic first_bad;
    logic copy_bad;
    logic unresolved;

    assign first_bad = (^info_q[k]) != info_parity_q[k];
    assign copy_bad = (^info_copy_q[k]) != info_copy_parity_q[k];
    assign unresolved = (first_bad && copy_bad) ||
        (!first_bad && !copy_bad && (info_q[k] != info_copy_q[k]));
    assign info[k] = unresolved ? '0 : first_bad ? info_copy_q[k] : info_q[k];
    assign info_fixed[k] = !unresolved && (first_bad || copy_bad);
  end

  assign info_repaired = |info_fixed;

  always_comb begin
    info_d = info;
    if (zeroize_all_i || zeroize_all_q) begin
      info_d = '0;
    end else if (take_cmd) begin
      unique case (cmd_i.op)
        KEY_IMPORT, KEY_STORE_SK, KEY_ZEROIZE: info_d[cmd_i.slot[SLOT_BITS-1:0]] = '0;
        KEY_COMMIT, KEY_COMMIT_SIGN: begin
          info_d[cmd_i.slot[SLOT_BITS-1:0]] = '{
              valid: 1'b1,
              policy: (cmd_i.op == KEY_COMMIT_SIGN) ? POLICY_SIGN_VERIFY : POLICY_VERIFY,
              set: cmd_i.set,
              gen: cmd_i.gen
          };
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q             <= '0;
      info_copy_q        <= '0;
      info_parity_q      <= '0;
      info_copy_parity_q <= '0;
    end else begin
      info_q      <= info_d;
      info_copy_q <= info_d;
      for (int unsigned k = 0; k < KEY_SLOTS; k++) begin
        info_parity_q[k]      <= ^info_d[k];
        info_copy_parity_q[k] <= ^info_d[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_pk_q <= '0;
    end else if (!(zeroize_all_i || zeroize_all_q)) begin
      if (take_cmd && (cmd_i.op == KEY_SELECT)) seed_pk_q <= '0;
      if (pending_q && (kind_q == READ_SELECT)) begin
        seed_pk_q[recv_q[SEED_WORD_W-2:0]*64+:64] <= seed_rdata;
      end
    end
  end

  assign slot_info_o = info;
  assign seed_pk_o   = seed_pk_q;

  // ---------------------------------------------------------------------------
  // DONE, FAULTS AND UNUSED PORTS
  // ---------------------------------------------------------------------------
  logic quiet_q;  // the running command was dropped by an abort

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      fault_q <= 1'b0;
      sec_q   <= 1'b0;
      quiet_q <= 1'b0;
    end else begin
      // An erase runs to its end after an abort, but reports nothing. An
      // erase cut short by a zeroize of every slot reports done, because the
      // sweep erases its slot too and the sequencer's revoke of a slot runs
      // with no abort that would clear its wait.
      if (take_cmd) quiet_q <= 1'b0;
      else if (abort_i && (state_q != KS_IDLE)) quiet_q <= 1'b1;
      done_q <= !abort_i && !quiet_q &&
                ((!zeroize_all_q &&
                  (((state_q == KS_STORE_SEED) && (state_d == KS_IDLE)) ||
                   ((state_q == KS_STORE_S) && (state_d == KS_IDLE)) ||
                   ((state_q == KS_READ) && read_done && !pk_seed_end) ||
                   ((state_q == KS_ZERO) && (state_d == KS_IDLE)) ||
                   (state_q == KS_COMMIT))) ||
                 (zeroize_all_q && (state_q == KS_ZERO)));
      // an unknown operation faults instead of completing
      fault_q <= (pending_q && (read_s_ram ? s_double : seed_double)) || (take_cmd && !cmd_built);
      sec_q <= (pending_q && (read_s_ram ? s_single : seed_single)) || info_repaired;
    end
  end

  assign done_o = done_q;
  assign fault_o = fault_q;
  assign sec_o = sec_q;
  assign sweep_done_o = sweep_done_q;


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(KeysSlotInRange, cmd_valid_i |-> (int'(cmd_i.slot) < int'(KEY_SLOTS)))
  `CEL_ASSERT(KeysOnlyBuiltOps, take_cmd |-> cmd_built)
  `CEL_ASSERT(
      KeysSecretOnlyOwnPort,
      (public_valid_o || s_valid_o || pk_valid_o || pk_s_valid_o) |-> (kind_q != READ_SECRET))
  `CEL_ASSERT_DIS(KeysElemCount, elem_take |-> (N_W'(elem_in.count) <= left_q), abort_i)
  `CEL_ASSERT_DIS(KeysElemLast, elem_take |-> (elem_in.last == (N_W'(elem_in.count) == left_q)),
                  abort_i)
  `CEL_ASSERT_DIS(
      KeysSeedBeatFull,
      seed_take |-> ((seed_in.nbytes == 4'd8) || ((count_q == SWEEP_W'(seed_total - 1'b1)) && seed_in.last)),
      abort_i)
`ifndef SYNTHESIS
  // beats offered and not taken; a zeroize of every slot may cut them
  logic [4:0] out_held;
  assign out_held = {
    secret_valid_o && !secret_ready_i,
    pk_valid_o && !pk_ready_i,
    pk_s_valid_o && !pk_s_ready_i,
    public_valid_o && !public_ready_i,
    s_valid_o && !s_ready_i
  } & {5{!zeroize_all_q}};
`endif
  `CEL_ASSERT_DIS(KeysSecretHold, out_held[4] |=> $stable({secret_valid_o, secret_o}), abort_i)
  `CEL_ASSERT_DIS(KeysPkHold, out_held[3] |=> $stable({pk_valid_o, pk_o}), abort_i)
  `CEL_ASSERT_DIS(KeysPkSHold, out_held[2] |=> $stable({pk_s_valid_o, pk_s_o}), abort_i)
  `CEL_ASSERT_DIS(KeysPublicHold, out_held[1] |=> $stable({public_valid_o, public_o}), abort_i)
  `CEL_ASSERT_DIS(KeysSHold, out_held[0] |=> $stable({s_valid_o, s_o}), abort_i)
  `CEL_ASSERT_DIS(KeysOutNoOverflow, out_push |-> out_ready, abort_i)
  `CEL_ASSERT(KeysCmdOnlyIdle, take_cmd |-> (state_q == KS_IDLE))

  // read counters and output queue
  `CEL_ASSERT(KeysQuietOutsideRead, (state_q != KS_READ) |-> ((out_level == '0) && !pending_q))
  `CEL_ASSERT(KeysSelectNoQueue, (kind_q == READ_SELECT) |-> (out_level == '0))
  `CEL_ASSERT(KeysReadCount,
              (state_q == KS_READ) |-> (32'(count_q) == 32'(recv_q) + 32'(pending_q)))
  `CEL_ASSERT(KeysReadBound, (state_q == KS_READ) |-> (count_q <= SWEEP_W'(total_q)))
  `CEL_ASSERT(KeysQueueBound, (state_q == KS_READ) |-> (32'(out_level) <= 32'(recv_q)))
  `CEL_ASSERT(
      KeysLastAtEnd,
      (out_valid && out_head[64]) |-> ((out_level == 1) && !pending_q && (recv_q == total_q)))
endmodule
