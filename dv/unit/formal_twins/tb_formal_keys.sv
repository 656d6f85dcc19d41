// Random key-slot commands on the two-copy miter, whose copies get different seed_sk bytes.
module tb;
  import cel_pkg::*;

  localparam int unsigned KEY_SLOTS = 4;
  localparam int unsigned COMMANDS = 400;
  localparam int unsigned TIMEOUT = 4000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // MITER INPUTS
  logic            abort;
  set_cfg_t        cfg;
  logic            cmd_valid;
  key_cmd_t        cmd;
  logic            zeroize_all;
  logic            pack_valid;
  bs_beat_t        pack;
  logic            pack_elem_valid;
  es_beat_t        pack_elem;
  logic            seed_valid;
  bs_beat_t        seed;
  logic     [63:0] seed_a_data;
  logic     [63:0] seed_b_data;
  logic            sqz_valid;
  bs_beat_t        sqz;
  logic            s_valid;
  es_beat_t        s_in;
  logic            secret_ready;
  logic            public_ready;
  logic            s_ready;
  logic            pk_ready;
  logic            pk_s_ready;
  logic            differ;

  cel_keys_formal #(
      .KEY_SLOTS(KEY_SLOTS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .abort_i          (abort),
      .cfg_i            (cfg),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .zeroize_all_i    (zeroize_all),
      .pack_valid_i     (pack_valid),
      .pack_i           (pack),
      .pack_elem_valid_i(pack_elem_valid),
      .pack_elem_i      (pack_elem),
      .seed_valid_i     (seed_valid),
      .seed_i           (seed),
      .seed_a_data_i    (seed_a_data),
      .seed_b_data_i    (seed_b_data),
      .sqz_valid_i      (sqz_valid),
      .sqz_i            (sqz),
      .s_valid_i        (s_valid),
      .s_i              (s_in),
      .secret_ready_i   (secret_ready),
      .public_ready_i   (public_ready),
      .s_ready_i        (s_ready),
      .pk_ready_i       (pk_ready),
      .pk_s_ready_i     (pk_s_ready),
      .seed_oracle_i    ('0),
      .s_oracle_i       ('0),
      .differ_o         (differ)
  );

  // one simulator reads $urandom as signed, so every draw goes through an unsigned variable
  function automatic int unsigned below(input int unsigned limit);
    int unsigned draw;
    draw = $urandom;
    return draw % limit;
  endfunction

  function automatic logic chance(input int unsigned per_mille);
    return below(1000) < per_mille;
  endfunction

  // BACKGROUND TRAFFIC
  // The KEYGEN seed port carries different bytes into each copy, and the
  // output readies and unused streams toggle at random.
  always @(negedge clk) begin
    seed_valid = chance(500);
    seed.nbytes = 4'd8;
    seed.last = chance(250);
    seed.data = '0;
    seed_a_data = {$urandom, $urandom};
    seed_b_data = {$urandom, $urandom};
    sqz_valid = chance(300);
    sqz = '{data: {$urandom, $urandom}, nbytes: 4'd8, last: chance(250)};
    s_valid = chance(300);
    s_in = '{elem: {$urandom, $urandom}, count: 3'd4, last: chance(250)};
    secret_ready = chance(500);
    public_ready = chance(600);
    s_ready = chance(600);
    pk_ready = chance(600);
    pk_s_ready = chance(600);
  end

  // COMMANDS
  int unsigned public_beats = 0;
  int unsigned s_beats = 0;
  int unsigned imports = 0;
  int unsigned aborts = 0;
  int unsigned stores = 0;
  int unsigned secret_beats = 0;
  int unsigned read_zeroizes = 0;

  always @(posedge clk) begin
    if (rst_n && dut.obs_a.public_valid && public_ready) public_beats++;
    if (rst_n && dut.obs_a.s_valid && s_ready) s_beats++;
    if (rst_n && dut.obs_a.secret_valid && secret_ready) secret_beats++;
  end

  task automatic wait_ready();
    int unsigned waited = 0;
    while (!dut.obs_a.cmd_ready) begin
      @(negedge clk);
      if (++waited == TIMEOUT) $fatal(1, "command port never ready");
    end
  endtask

  task automatic issue(input key_op_e op, input int unsigned slot);
    wait_ready();
    cmd = '{op: op, slot: SLOT_W'(slot), set: SET_W'($urandom), gen: GEN_W'($urandom)};
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic wait_done();
    int unsigned waited = 0;
    while (!dut.obs_a.done) begin
      @(negedge clk);
      if (++waited == TIMEOUT) $fatal(1, "%s to slot %0d never done", cmd.op.name(), cmd.slot);
    end
  endtask

  // a beat offered at the negative edge moves at the next positive edge with ready
  task automatic wait_take(input logic elements);
    logic taken;
    do begin
      @(posedge clk);
      taken = elements ? dut.obs_a.pack_elem_ready : dut.obs_a.pack_ready;
      @(negedge clk);
    end while (!taken);
  endtask

  // seed_pk words then the s elements, as the parser sends them
  task automatic send_key();
    int unsigned words = cfg.lambda_bytes >> 2;
    int unsigned left = cfg.n_minus_k;

    for (int unsigned w = 0; w < words; w++) begin
      pack = '{data: {$urandom, $urandom}, nbytes: 4'd8, last: (w == words - 1)};
      pack_valid = 1'b1;
      wait_take(1'b0);
      pack_valid = 1'b0;
    end
    while (left != 0) begin
      automatic int unsigned count = 1 + below(4);
      if (count > left) count = left;
      pack_elem = '{elem: {$urandom, $urandom}, count: EPB_W'(count), last: (count == left)};
      pack_elem_valid = 1'b1;
      wait_take(1'b1);
      pack_elem_valid = 1'b0;
      left -= count;
    end
  endtask

  // an abort in the middle of a read, held for four cycles, or a one-cycle
  // zeroize of every slot
  task automatic read_maybe_aborted();
    if (chance(200)) begin
      repeat (below(6)) @(negedge clk);
      abort = 1'b1;
      repeat (4) @(negedge clk);
      abort = 1'b0;
      aborts++;
      wait_ready();
    end else if (chance(100)) begin
      repeat (below(6)) @(negedge clk);
      zeroize_all = 1'b1;
      @(negedge clk);
      zeroize_all = 1'b0;
      read_zeroizes++;
      wait_ready();
    end else begin
      wait_done();
    end
  endtask

  initial begin
    int unsigned seed_value;

    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    void'($urandom(seed_value));
    abort = 1'b0;
    cfg = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    zeroize_all = 1'b0;
    pack_valid = 1'b0;
    pack = '0;
    pack_elem_valid = 1'b0;
    pack_elem = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned c = 0; c < COMMANDS; c++) begin
      automatic int unsigned slot = below(KEY_SLOTS);
      automatic int unsigned pick = below(10);
      cfg.lambda_bytes = 6'(16 + 8 * below(3));
      cfg.n_minus_k = N_W'(1 + below(64));
      unique case (pick)
        0: begin
          issue(KEY_IMPORT, slot);
          send_key();
          wait_done();
          issue(KEY_COMMIT, slot);
          wait_done();
          imports++;
        end
        1: begin
          issue(KEY_READ_SEEDPK, slot);
          read_maybe_aborted();
        end
        2: begin
          issue(KEY_READ_S, slot);
          read_maybe_aborted();
        end
        3, 4: begin
          issue(KEY_SELECT, slot);
          read_maybe_aborted();
        end
        5: begin
          issue(KEY_ZEROIZE, slot);
          wait_done();
        end
        6: begin
          issue(KEY_STORE_SK, slot);
          wait_done();
          stores++;
        end
        7: begin
          issue(KEY_READ_SK, slot);
          read_maybe_aborted();
        end
        8: begin
          issue(KEY_EMIT_PK, slot);
          wait_done();
        end
        default: begin
          if (chance(100)) begin
            zeroize_all = 1'b1;
            @(negedge clk);
            zeroize_all = 1'b0;
          end
          repeat (below(8)) @(negedge clk);
        end
      endcase
    end

    $display("imports %0d, seed_sk stores %0d, public beats %0d, s beats %0d, secret beats %0d",
             imports, stores, public_beats, s_beats, secret_beats);
    $display("aborted reads %0d, reads cut by a zeroize %0d", aborts, read_zeroizes);
    if (imports == 0 || stores == 0 || public_beats == 0 || s_beats == 0 || secret_beats == 0 ||
        aborts == 0 || read_zeroizes == 0) begin
      $error("a command kind was never run");
    end
    $finish;
  end
endmodule
