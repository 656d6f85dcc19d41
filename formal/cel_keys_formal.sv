// Non-interference miter of two cel_keys copies that differ only in their seed_sk bytes.
module cel_keys_formal
  import cel_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = 4
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            abort_i,
    input  set_cfg_t        cfg_i,
    input  logic            cmd_valid_i,
    input  key_cmd_t        cmd_i,
    input  logic            zeroize_all_i,
    input  logic            pack_valid_i,
    input  bs_beat_t        pack_i,
    input  logic            pack_elem_valid_i,
    input  es_beat_t        pack_elem_i,
    // KEYGEN seed: valid and framing shared, bytes of each copy free
    input  logic            seed_valid_i,
    input  bs_beat_t        seed_i,
    input  logic     [63:0] seed_a_data_i,
    input  logic     [63:0] seed_b_data_i,
    input  logic            sqz_valid_i,
    input  bs_beat_t        sqz_i,
    input  logic            s_valid_i,
    input  es_beat_t        s_i,
    input  logic            secret_ready_i,
    input  logic            public_ready_i,
    input  logic            s_ready_i,
    input  logic            pk_ready_i,
    input  logic            pk_s_ready_i,
    // public RAM contents, shared by both copies in the proof
    input  logic     [71:0] seed_oracle_i,
    input  logic     [63:0] s_oracle_i,
    output logic            differ_o
);

  // ---------------------------------------------------------------------------
  // TWO COPIES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       cmd_ready;
    logic                       done;
    slot_info_t [KEY_SLOTS-1:0] slot_info;
    logic                       pack_ready;
    logic                       pack_elem_ready;
    logic                       seed_ready;
    logic                       sqz_ready;
    logic                       s_ready;
    logic                       secret_valid;
    logic                       public_valid;
    bs_beat_t                   public_beat;
    logic                       s_valid;
    es_beat_t                   s_beat;
    logic                       pk_valid;
    bs_beat_t                   pk_beat;
    logic                       pk_s_valid;
    es_beat_t                   pk_s_beat;
    logic [DIGEST_W-1:0]        seed_pk;
    logic                       sweep_done;
    logic                       fault;
    logic                       sec;
  } observed_t;

  observed_t obs_a;
  observed_t obs_b;
  bs_beat_t  seed_a;
  bs_beat_t  seed_b;
  bs_beat_t  secret_a;
  bs_beat_t  secret_b;

  always_comb begin
    seed_a      = seed_i;
    seed_a.data = seed_a_data_i;
    seed_b      = seed_i;
    seed_b.data = seed_b_data_i;
  end

  cel_keys #(
      .KEY_SLOTS(KEY_SLOTS)
  ) u_keys_a (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .cfg_i            (cfg_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (obs_a.cmd_ready),
      .cmd_i            (cmd_i),
      .done_o           (obs_a.done),
      .zeroize_all_i    (zeroize_all_i),
      .slot_info_o      (obs_a.slot_info),
      .pack_valid_i     (pack_valid_i),
      .pack_ready_o     (obs_a.pack_ready),
      .pack_i           (pack_i),
      .pack_elem_valid_i(pack_elem_valid_i),
      .pack_elem_ready_o(obs_a.pack_elem_ready),
      .pack_elem_i      (pack_elem_i),
      .seed_valid_i     (seed_valid_i),
      .seed_ready_o     (obs_a.seed_ready),
      .seed_i           (seed_a),
      .sqz_valid_i      (sqz_valid_i),
      .sqz_ready_o      (obs_a.sqz_ready),
      .sqz_i            (sqz_i),
      .s_valid_i        (s_valid_i),
      .s_ready_o        (obs_a.s_ready),
      .s_i              (s_i),
      .secret_valid_o   (obs_a.secret_valid),
      .secret_ready_i   (secret_ready_i),
      .secret_o         (secret_a),
      .public_valid_o   (obs_a.public_valid),
      .public_ready_i   (public_ready_i),
      .public_o         (obs_a.public_beat),
      .s_valid_o        (obs_a.s_valid),
      .s_ready_i        (s_ready_i),
      .s_o              (obs_a.s_beat),
      .pk_valid_o       (obs_a.pk_valid),
      .pk_ready_i       (pk_ready_i),
      .pk_o             (obs_a.pk_beat),
      .pk_s_valid_o     (obs_a.pk_s_valid),
      .pk_s_ready_i     (pk_s_ready_i),
      .pk_s_o           (obs_a.pk_s_beat),
      .seed_pk_o        (obs_a.seed_pk),
      .sweep_done_o     (obs_a.sweep_done),
      .fault_o          (obs_a.fault),
      .sec_o            (obs_a.sec)
  );

  cel_keys #(
      .KEY_SLOTS(KEY_SLOTS)
  ) u_keys_b (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .cfg_i            (cfg_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (obs_b.cmd_ready),
      .cmd_i            (cmd_i),
      .done_o           (obs_b.done),
      .zeroize_all_i    (zeroize_all_i),
      .slot_info_o      (obs_b.slot_info),
      .pack_valid_i     (pack_valid_i),
      .pack_ready_o     (obs_b.pack_ready),
      .pack_i           (pack_i),
      .pack_elem_valid_i(pack_elem_valid_i),
      .pack_elem_ready_o(obs_b.pack_elem_ready),
      .pack_elem_i      (pack_elem_i),
      .seed_valid_i     (seed_valid_i),
      .seed_ready_o     (obs_b.seed_ready),
      .seed_i           (seed_b),
      .sqz_valid_i      (sqz_valid_i),
      .sqz_ready_o      (obs_b.sqz_ready),
      .sqz_i            (sqz_i),
      .s_valid_i        (s_valid_i),
      .s_ready_o        (obs_b.s_ready),
      .s_i              (s_i),
      .secret_valid_o   (obs_b.secret_valid),
      .secret_ready_i   (secret_ready_i),
      .secret_o         (secret_b),
      .public_valid_o   (obs_b.public_valid),
      .public_ready_i   (public_ready_i),
      .public_o         (obs_b.public_beat),
      .s_valid_o        (obs_b.s_valid),
      .s_ready_i        (s_ready_i),
      .s_o              (obs_b.s_beat),
      .pk_valid_o       (obs_b.pk_valid),
      .pk_ready_i       (pk_ready_i),
      .pk_o             (obs_b.pk_beat),
      .pk_s_valid_o     (obs_b.pk_s_valid),
      .pk_s_ready_i     (pk_s_ready_i),
      .pk_s_o           (obs_b.pk_s_beat),
      .seed_pk_o        (obs_b.seed_pk),
      .sweep_done_o     (obs_b.sweep_done),
      .fault_o          (obs_b.fault),
      .sec_o            (obs_b.sec)
  );

  // ---------------------------------------------------------------------------
  // RAM TRAFFIC
  // ---------------------------------------------------------------------------
  // Both copies must address their RAMs alike and write the same data to
  // every word outside the seed_sk half.
  localparam int unsigned SEED_HALF_BIT = 3;  // seed words {slot, half, word[2:0]}

  logic seed_req_same;
  logic seed_write_same;
  logic s_req_same;
  logic s_write_same;

  assign seed_req_same =
      (u_keys_a.u_mem.u_seed_ram.req_i == u_keys_b.u_mem.u_seed_ram.req_i) &&
      (!u_keys_a.u_mem.u_seed_ram.req_i ||
       ((u_keys_a.u_mem.u_seed_ram.we_i == u_keys_b.u_mem.u_seed_ram.we_i) &&
        (u_keys_a.u_mem.u_seed_ram.addr_i == u_keys_b.u_mem.u_seed_ram.addr_i)));
  assign seed_write_same =
      !(u_keys_a.u_mem.u_seed_ram.req_i && u_keys_a.u_mem.u_seed_ram.we_i &&
        u_keys_a.u_mem.u_seed_ram.addr_i[SEED_HALF_BIT]) ||
      (u_keys_a.u_mem.u_seed_ram.wdata_i == u_keys_b.u_mem.u_seed_ram.wdata_i);
  assign s_req_same =
      (u_keys_a.u_mem.u_s_ram.req_i == u_keys_b.u_mem.u_s_ram.req_i) &&
      (!u_keys_a.u_mem.u_s_ram.req_i ||
       ((u_keys_a.u_mem.u_s_ram.we_i == u_keys_b.u_mem.u_s_ram.we_i) &&
        (u_keys_a.u_mem.u_s_ram.addr_i == u_keys_b.u_mem.u_s_ram.addr_i)));
  assign s_write_same = !(u_keys_a.u_mem.u_s_ram.req_i && u_keys_a.u_mem.u_s_ram.we_i) ||
      (u_keys_a.u_mem.u_s_ram.wdata_i == u_keys_b.u_mem.u_s_ram.wdata_i);

  assign differ_o = (obs_a != obs_b);

  // ---------------------------------------------------------------------------
  // SECRET WORDS
  // ---------------------------------------------------------------------------
  // Words that may hold seed_sk differ between the copies: the seed RAM read
  // register after a read of the seed_sk half, and the data bits of output
  // queue entries pushed during a KEY_READ_SK. Copy A's traffic marks them.
  localparam logic [2:0] READ_SELECT = 3'd0;  // read kinds in cel_keys
  localparam logic [2:0] READ_SECRET = 3'd3;
  localparam logic [3:0] KS_READ = 4'd4;  // read state of cel_keys
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam logic [1:0] BYTES_RNG = 2'd1;  // byte source of KEY_STORE_SK in cel_keys
  localparam logic HALF_SK = 1'b0;

  logic                   rword_secret_q = 1'b0;
  logic [QUEUE_DEPTH-1:0] queue_secret_q = '0;

  always_ff @(posedge clk_i) begin
    if (u_keys_a.u_mem.u_seed_ram.req_i && !u_keys_a.u_mem.u_seed_ram.we_i) begin
      rword_secret_q <= !u_keys_a.u_mem.u_seed_ram.addr_i[SEED_HALF_BIT];
    end
    if (u_keys_a.u_out.push && !u_keys_a.u_out.clear_i) begin
      queue_secret_q[u_keys_a.u_out.wr_ptr_q] <= (u_keys_a.kind_q == READ_SECRET);
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE AND READ INVARIANTS
  // ---------------------------------------------------------------------------
  // An occupied queue entry is word (recv - level + j) of the running read,
  // where j counts from the head. It carries the last flag exactly when it is
  // the final word, and it holds seed_sk only while KEY_READ_SK runs.
  logic       queue_last_ok;
  logic       queue_secret_ok;
  logic       pending_secret_ok;
  logic       secret_clean;
  logic       quiet_outside_read;
  logic       read_count_ok;
  logic       fifo_ptr_ok;
  logic [6:0] word_index;
  logic [1:0] entry;

  always_comb begin
    queue_last_ok   = 1'b1;
    queue_secret_ok = 1'b1;
    word_index      = '0;
    entry           = '0;
    for (int unsigned j = 0; j < QUEUE_DEPTH; j++) begin
      if (3'(j) < u_keys_a.out_level) begin
        entry = u_keys_a.u_out.rd_ptr_q + 2'(j);
        word_index = u_keys_a.recv_q - 7'(u_keys_a.out_level) + 7'(j);
        if (u_keys_a.u_out.mem_q[entry][64] != (word_index == u_keys_a.total_q - 1'b1)) begin
          queue_last_ok = 1'b0;
        end
        if (queue_secret_q[entry] && (u_keys_a.kind_q != READ_SECRET)) queue_secret_ok = 1'b0;
      end
    end
  end

  // a seed word in flight comes from the seed_sk half exactly for KEY_READ_SK
  assign pending_secret_ok = !u_keys_a.pending_q || u_keys_a.read_s_ram ||
                             (rword_secret_q == (u_keys_a.kind_q == READ_SECRET));
  // the RAM model returns seed_sk as a codeword, so its flags depend on no secret
  assign secret_clean = !rword_secret_q ||
                        (!u_keys_a.seed_single && !u_keys_a.seed_double &&
                         !u_keys_b.seed_single && !u_keys_b.seed_double);
  // the same statements as KeysQuietOutsideRead, KeysSelectNoQueue,
  // KeysReadCount, KeysReadBound, KeysQueueBound, FifoLevelRange and FifoPtrLevel
  assign quiet_outside_read = ((u_keys_a.state_q == KS_READ) ||
                               ((u_keys_a.out_level == '0) && !u_keys_a.pending_q)) &&
                              ((u_keys_a.kind_q != READ_SELECT) || (u_keys_a.out_level == '0));
  assign read_count_ok = (u_keys_a.state_q != KS_READ) ||
                         ((32'(u_keys_a.count_q) == 32'(u_keys_a.recv_q) + 32'(u_keys_a.pending_q)) &&
                          (32'(u_keys_a.count_q) <= 32'(u_keys_a.total_q)) &&
                          (32'(u_keys_a.out_level) <= 32'(u_keys_a.recv_q)));
  assign fifo_ptr_ok = (u_keys_a.out_level <= 3'(QUEUE_DEPTH)) &&
                       (u_keys_a.u_out.wr_ptr_q == u_keys_a.u_out.rd_ptr_q + 2'(u_keys_a.out_level));

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // Both copies start in the same state, power-up contents of the output
  // queue and the RAM read registers included, and must keep the same
  // control and public state. The comparison of every flop pair is written
  // by keys_state.py from the netlist. It also makes the checks inductive.
  logic first_q = 1'b1;
  logic state_same;

`ifdef KEYS_STATE_SKIP
  assign state_same = 1'b1;
`else
  `include "cel_keys_state.svh"
`endif

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (state_same);
    end
  end

  always_comb begin
    if (!first_q) LemStateSame : assert (state_same);
    // random bytes go to the seed_sk half and nothing else does
    LemSeedSource : assert ((u_keys_a.byte_src_q == BYTES_RNG) == (u_keys_a.half_q == HALF_SK));
    LemSecretPending : assert (pending_secret_ok);
    LemSecretQueue : assert (queue_secret_ok);
    LemSecretClean : assert (secret_clean);
    LemQueueLast : assert (queue_last_ok);
    LemQuietOutsideRead : assert (quiet_outside_read);
    LemReadCount : assert (read_count_ok);
    LemFifoPtr : assert (fifo_ptr_ok);
    if (rst_ni) begin
      OutputsSame : assert (obs_a == obs_b);
      SeedReqSame : assert (seed_req_same);
      SeedWriteSame : assert (seed_write_same);
      SReqSame : assert (s_req_same);
      SWriteSame : assert (s_write_same);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // four-state compare, because both copies start with unknown RAM and queue contents
  OutputsSameSva :
  assert property (obs_a === obs_b);
  SeedReqSameSva :
  assert property (seed_req_same);
  SeedWriteSameSva :
  assert property (u_keys_a.u_mem.u_seed_ram.req_i && u_keys_a.u_mem.u_seed_ram.we_i &&
                   u_keys_a.u_mem.u_seed_ram.addr_i[SEED_HALF_BIT] |->
                   u_keys_a.u_mem.u_seed_ram.wdata_i == u_keys_b.u_mem.u_seed_ram.wdata_i);
  SReqSameSva :
  assert property (s_req_same);
  SWriteSameSva :
  assert property (u_keys_a.u_mem.u_s_ram.req_i && u_keys_a.u_mem.u_s_ram.we_i |->
                   u_keys_a.u_mem.u_s_ram.wdata_i == u_keys_b.u_mem.u_s_ram.wdata_i);
  LemSeedSourceSva :
  assert property ((u_keys_a.byte_src_q == BYTES_RNG) == (u_keys_a.half_q == HALF_SK));
  LemSecretPendingSva :
  assert property (pending_secret_ok);
  LemSecretQueueSva :
  assert property (queue_secret_ok);
  LemSecretCleanSva :
  assert property (secret_clean);
  LemQueueLastSva :
  assert property (queue_last_ok);
  // LemQuietOutsideRead, LemReadCount and LemFifoPtr run in simulation as
  // the assertions of cel_keys and cel_fifo named above
`endif

endmodule
