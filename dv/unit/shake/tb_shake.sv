// Unit testbench of cel_shake against OpenSSL SHAKE through DPI-C.
module tb_shake;
  import cel_pkg::*;

  parameter int unsigned KECCAK_ROUNDS = 2;

  import "DPI-C" function void ref_begin();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int ref_run(
    input int shake256,
    input int out_len
  );
  import "DPI-C" function int ref_out(input int index);

  localparam int SOURCES = 5;  // DMA, PACK, TREE, KEY_SECRET, KEY_PUBLIC
  localparam int SINKS = 5;  // FIFO_P, FIFO_Z, FIFO_C, TREE, KEYS
  localparam int CONTEXTS = 3;
  localparam int RATE128 = 168;
  localparam int RATE256 = 136;
  localparam int TIMEOUT_CYCLES = 4_000_000;

  class shake_job;
    shake_cmd_t   cmd;
    byte unsigned data[$];
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic abort = 1'b0;

  logic seq_valid = 1'b0;
  logic seq_ready;
  shake_cmd_t seq_cmd = '0;
  logic seq_done;
  logic tree_valid = 1'b0;
  logic tree_ready;
  shake_cmd_t tree_cmd = '0;
  logic tree_done;

  logic src_valid[SOURCES];
  logic src_ready[SOURCES];
  bs_beat_t src_beat[SOURCES];
  logic ff_valid = 1'b0;
  logic ff_ready;
  ff_beat_t ff_beat = '0;

  logic sink_valid[SINKS];
  logic sink_ready[SINKS];
  bs_beat_t sink_beat[SINKS];

  logic busy;
  logic fault;
  logic parity_fault;

  always #5 clk = ~clk;

  cel_shake #(
      .KECCAK_ROUNDS(KECCAK_ROUNDS)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .abort_i           (abort),
      .seq_cmd_valid_i   (seq_valid),
      .seq_cmd_ready_o   (seq_ready),
      .seq_cmd_i         (seq_cmd),
      .seq_done_o        (seq_done),
      .tree_cmd_valid_i  (tree_valid),
      .tree_cmd_ready_o  (tree_ready),
      .tree_cmd_i        (tree_cmd),
      .tree_done_o       (tree_done),
      .dma_valid_i       (src_valid[0]),
      .dma_ready_o       (src_ready[0]),
      .dma_i             (src_beat[0]),
      .pack_valid_i      (src_valid[1]),
      .pack_ready_o      (src_ready[1]),
      .pack_i            (src_beat[1]),
      .tree_valid_i      (src_valid[2]),
      .tree_ready_o      (src_ready[2]),
      .tree_i            (src_beat[2]),
      .tree_ff_valid_i   (ff_valid),
      .tree_ff_ready_o   (ff_ready),
      .tree_ff_i         (ff_beat),
      .key_secret_valid_i(src_valid[3]),
      .key_secret_ready_o(src_ready[3]),
      .key_secret_i      (src_beat[3]),
      .key_public_valid_i(src_valid[4]),
      .key_public_ready_o(src_ready[4]),
      .key_public_i      (src_beat[4]),
      .fifo_p_valid_o    (sink_valid[0]),
      .fifo_p_ready_i    (sink_ready[0]),
      .fifo_p_o          (sink_beat[0]),
      .fifo_z_valid_o    (sink_valid[1]),
      .fifo_z_ready_i    (sink_ready[1]),
      .fifo_z_o          (sink_beat[1]),
      .fifo_c_valid_o    (sink_valid[2]),
      .fifo_c_ready_i    (sink_ready[2]),
      .fifo_c_o          (sink_beat[2]),
      .tree_sqz_valid_o  (sink_valid[3]),
      .tree_sqz_ready_i  (sink_ready[3]),
      .tree_sqz_o        (sink_beat[3]),
      .keys_sqz_valid_o  (sink_valid[4]),
      .keys_sqz_ready_i  (sink_ready[4]),
      .keys_sqz_o        (sink_beat[4]),
      .busy_o            (busy),
      .fault_o           (fault),
      .parity_fault_o    (parity_fault)
  );

  // ---------------------------------------------------------------------------
  // TRAFFIC KNOBS AND SCOREBOARD STATE
  // ---------------------------------------------------------------------------
  int source_gap = 0;  // percent of cycles a source holds back a beat
  int sink_stall = 0;  // percent of cycles a sink is not ready
  int cmd_gap = 0;  // percent of cycles a command port holds back
  bit fault_expected = 1'b0;
  bit parity_expected = 1'b0;
  int output_seen = 0;  // beats delivered while an upset is planted
  bs_beat_t upset_beats[$];  // and those beats
  bit verbose = 1'b0;
  int errors = 0;

  shake_job seq_jobs[$];
  shake_job tree_jobs[$];
  shake_job seq_shown;
  shake_job tree_shown;
  shake_job reset_job;  // shown on the tree port while reset is low
  bit hold_in_reset = 1'b0;
  bs_beat_t src_queue[SOURCES][$];
  ff_beat_t ff_queue[$];

  byte unsigned expect_bytes[SINKS][$];
  int expect_parts[SINKS][$];
  int part_left[SINKS];

  byte unsigned ctx_msg[CONTEXTS][$];
  bit ctx_valid[CONTEXTS];

  bit running = 1'b0;
  bit running_tree = 1'b0;
  int commands_done = 0;
  int perm_expected = 0;
  int perm_seen = 0;
  logic [1599:0] flipped;  // shadow state with one planted flip

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic int sink_index(input squeeze_dst_e dst);
    case (dst)
      SQZ_FIFO_P: return 0;
      SQZ_FIFO_Z: return 1;
      SQZ_FIFO_C: return 2;
      SQZ_TREE: return 3;
      SQZ_KEYS: return 4;
      default: return -1;
    endcase
  endfunction

  function automatic int source_index(input absorb_src_e src);
    case (src)
      ABS_DMA: return 0;
      ABS_PACK: return 1;
      ABS_TREE: return 2;
      ABS_KEY_SECRET: return 3;
      ABS_KEY_PUBLIC: return 4;
      default: return -1;
    endcase
  endfunction

  function automatic int rate_of(input bit shake256);
    return shake256 ? RATE256 : RATE128;
  endfunction

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  function automatic squeeze_dst_e random_dst();
    squeeze_dst_e table_dst[6] = '{
        SQZ_FIFO_P,
        SQZ_FIFO_Z,
        SQZ_FIFO_C,
        SQZ_TREE,
        SQZ_KEYS,
        SQZ_DISCARD
    };
    return table_dst[$urandom_range(5)];
  endfunction

  function automatic absorb_src_e stream_source(input int index);
    absorb_src_e table_src[5] = '{ABS_DMA, ABS_PACK, ABS_TREE, ABS_KEY_SECRET, ABS_KEY_PUBLIC};
    return table_src[index%5];
  endfunction

  function automatic shake_cmd_t one_shot(input bit shake256, input absorb_src_e src,
                                          input int len0, input int len1);
    shake_cmd_t cmd;
    cmd = '0;
    cmd.shake256 = shake256;
    cmd.secret = ($urandom_range(3) == 0);
    cmd.src = src;
    cmd.append_ds = $urandom_range(1);
    cmd.ds = 16'($urandom);
    cmd.dst0 = (len0 == 0) ? SQZ_NONE : random_dst();
    cmd.len0 = 16'(len0);
    cmd.dst1 = (len1 == 0) ? SQZ_NONE : random_dst();
    cmd.len1 = 16'(len1);
    return cmd;
  endfunction

  task automatic add_job(input bit tree, input shake_cmd_t cmd, input int length);
    shake_job job;
    job = new();
    job.cmd = cmd;
    for (int i = 0; i < length; i++) job.data.push_back(8'($urandom));
    if (tree) tree_jobs.push_back(job);
    else seq_jobs.push_back(job);
  endtask

  // ---------------------------------------------------------------------------
  // SOURCES AND SINKS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n || abort) begin
        src_valid[s] <= 1'b0;
        src_queue[s].delete();
      end else if (!src_valid[s] || src_ready[s]) begin
        if (src_queue[s].size() > 0 && $urandom_range(99) >= source_gap) begin
          src_valid[s] <= 1'b1;
          src_beat[s]  <= src_queue[s].pop_front();
        end else begin
          src_valid[s] <= 1'b0;
          src_beat[s]  <= '0;
        end
      end
    end
    if (!rst_n || abort) begin
      ff_valid <= 1'b0;
      ff_queue.delete();
    end else if (!ff_valid || ff_ready) begin
      if (ff_queue.size() > 0 && $urandom_range(99) >= source_gap) begin
        ff_valid <= 1'b1;
        ff_beat  <= ff_queue.pop_front();
      end else begin
        ff_valid <= 1'b0;
      end
    end
    for (int d = 0; d < SINKS; d++) sink_ready[d] <= ($urandom_range(99) >= sink_stall);
  end

  initial begin
    for (int s = 0; s < SOURCES; s++) begin
      src_valid[s] = 1'b0;
      src_beat[s]  = '0;
    end
    for (int d = 0; d < SINKS; d++) sink_ready[d] = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  function automatic void expect_part(input squeeze_dst_e dst, input int first, input int count);
    int d;
    d = sink_index(dst);
    if (d < 0 || count == 0) return;
    for (int i = 0; i < count; i++) expect_bytes[d].push_back(8'(ref_out(first + i)));
    expect_parts[d].push_back(count);
  endfunction

  function automatic void accept_job(input shake_job job, input bit tree);
    shake_cmd_t cmd;
    byte unsigned msg[$];
    int rate;
    int previous;
    int total;
    int s;
    cmd  = job.cmd;
    rate = rate_of(cmd.shake256);
    if (verbose) begin
      $display(
          "%0t accept %s: src %s %0d bytes, shake256 %0d, secret %0d, resume %0d, suspend %0d, ctx %0d, ds %0d:%04x, %s %0d, %s %0d",
          $time, tree ? "tree" : "seq", cmd.src.name(), job.data.size(), cmd.shake256, cmd.secret,
          cmd.resume, cmd.suspend, cmd.ctx, cmd.append_ds, cmd.ds, cmd.dst0.name(), cmd.len0,
          cmd.dst1.name(), cmd.len1);
    end
    if (running) fail("command accepted while another runs");
    running = 1'b1;
    running_tree = tree;

    // source beats
    s = source_index(cmd.src);
    if (cmd.src == ABS_TREE_FF) begin
      ff_beat_t beat;
      beat = '0;
      beat.nbytes = 8'(job.data.size());
      foreach (job.data[i]) beat.data[8*i+:8] = job.data[i];
      ff_queue.push_back(beat);
    end else if (s >= 0) begin
      for (int i = 0; i < job.data.size(); i += 8) begin
        bs_beat_t beat;
        int n;
        n = (job.data.size() - i >= 8) ? 8 : job.data.size() - i;
        beat = '0;
        beat.nbytes = 4'(n);
        beat.last = (i + n == job.data.size());
        for (int b = 0; b < n; b++) beat.data[8*b+:8] = job.data[i+b];
        src_queue[s].push_back(beat);
      end
    end

    // message so far
    previous = 0;
    if (cmd.resume && ctx_valid[cmd.ctx]) begin
      msg = ctx_msg[cmd.ctx];
      previous = msg.size();
    end
    foreach (job.data[i]) msg.push_back(job.data[i]);

    if (cmd.suspend) begin
      ctx_msg[cmd.ctx]   = msg;
      ctx_valid[cmd.ctx] = 1'b1;
      perm_expected += msg.size() / rate - previous / rate;
      return;
    end

    if (cmd.append_ds) begin
      msg.push_back(cmd.ds[7:0]);
      msg.push_back(cmd.ds[15:8]);
    end
    total = int'(cmd.len0) + int'(cmd.len1);
    perm_expected += ceil_div(msg.size() + 1, rate) - previous / rate;
    if (total == 0) begin
      perm_expected -= 1;
      return;
    end
    perm_expected += ceil_div(total, rate) - 1;
    ref_begin();
    foreach (msg[i]) ref_push(int'(msg[i]));
    if (ref_run(int'(cmd.shake256), total) != 0) fail("reference SHAKE failed");
    expect_part(cmd.dst0, 0, int'(cmd.len0));
    expect_part(cmd.dst1, int'(cmd.len0), int'(cmd.len1));
  endfunction

  function automatic void check_beat(input int d, input bs_beat_t beat);
    int n;
    if (expect_parts[d].size() == 0) begin
      fail($sformatf("sink %0d: beat with no output expected", d));
      return;
    end
    if (part_left[d] == 0) part_left[d] = expect_parts[d][0];
    n = (part_left[d] >= 8) ? 8 : part_left[d];
    if (parity_expected) begin
      output_seen++;
      upset_beats.push_back(beat);
    end
    if (beat.nbytes !== $bits(beat.nbytes)'(n) && !parity_expected)
      fail($sformatf("sink %0d: %0d bytes, expected %0d", d, beat.nbytes, n));
    if (beat.last !== (part_left[d] == n) && !parity_expected)
      fail($sformatf("sink %0d: last flag wrong", d));
    for (int b = 0; b < n; b++) begin
      byte unsigned want;
      want = expect_bytes[d].pop_front();
      if (beat.data[8*b+:8] !== want && !parity_expected) begin
        fail($sformatf("sink %0d: byte %0d is %02x, expected %02x", d, b, beat.data[8*b+:8], want));
      end
    end
    part_left[d] -= n;
    if (part_left[d] == 0) void'(expect_parts[d].pop_front());
  endfunction

  function automatic void drop_everything();
    seq_jobs.delete();
    tree_jobs.delete();
    for (int d = 0; d < SINKS; d++) begin
      expect_bytes[d].delete();
      expect_parts[d].delete();
      part_left[d] = 0;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_msg[c].delete();
      ctx_valid[c] = 1'b0;
    end
    running = 1'b0;
    perm_expected = perm_seen;
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR AND COMMAND PORTS
  // ---------------------------------------------------------------------------
  // One process checks the cycle and then drives the command ports, so a done
  // is seen before the next accept and a shown job before it is replaced.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_everything();
    end else if (abort) begin
      drop_everything();
      for (int s = 0; s < SOURCES; s++) if (!src_ready[s]) fail("source ready low in abort");
      if (!ff_ready || !seq_ready || !tree_ready) fail("ready low in abort");
      for (int d = 0; d < SINKS; d++) if (sink_valid[d]) fail("sink valid high in abort");
      if (seq_done || tree_done) fail("done in abort");
    end else begin
      if (seq_done || tree_done) begin
        if (seq_done && tree_done) fail("both done outputs high");
        if (!running) fail("done with no command running");
        else if (tree_done !== running_tree) fail("done on the wrong port");
        for (int d = 0; d < SINKS; d++) begin
          if (expect_parts[d].size() != 0) fail($sformatf("done before sink %0d drained", d));
        end
        running = 1'b0;
        commands_done++;
      end
      if (tree_valid && tree_ready) accept_job(tree_shown, 1'b1);
      else if (seq_valid && seq_ready) accept_job(seq_shown, 1'b0);
      if (seq_valid && tree_valid && seq_ready) fail("seq command taken while tree waits");
      for (int d = 0; d < SINKS; d++) begin
        if (sink_valid[d] && sink_ready[d]) check_beat(d, sink_beat[d]);
      end
      if (dut.perm_start) perm_seen++;
    end
    if (fault && !fault_expected) fail("fault_o raised without a planted fault");
    if (parity_fault && !parity_expected) fail("parity_fault_o raised without a planted upset");

    // command ports
    if (!rst_n && reset_job != null) begin
      tree_shown = reset_job;
      reset_job  = null;
      tree_valid <= 1'b1;
      tree_cmd   <= tree_shown.cmd;
      hold_in_reset = 1'b1;
    end else if (!rst_n && hold_in_reset) begin
      tree_valid <= 1'b1;
    end else if (!rst_n || abort) begin
      seq_valid  <= 1'b0;
      tree_valid <= 1'b0;
    end else begin
      hold_in_reset = 1'b0;
      if (!seq_valid || seq_ready) begin
        if (seq_jobs.size() > 0 && $urandom_range(99) >= cmd_gap) begin
          seq_shown = seq_jobs.pop_front();
          seq_valid <= 1'b1;
          seq_cmd   <= seq_shown.cmd;
        end else begin
          seq_valid <= 1'b0;
        end
      end
      if (!tree_valid || tree_ready) begin
        if (tree_jobs.size() > 0 && $urandom_range(99) >= cmd_gap) begin
          tree_shown = tree_jobs.pop_front();
          tree_valid <= 1'b1;
          tree_cmd   <= tree_shown.cmd;
        end else begin
          tree_valid <= 1'b0;
        end
      end
    end
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "time-out");
  end

  // ---------------------------------------------------------------------------
  // SEQUENCING
  // ---------------------------------------------------------------------------
  task automatic wait_idle();
    int cycles;
    cycles = 0;
    while (seq_jobs.size() != 0 || tree_jobs.size() != 0 || seq_valid || tree_valid || running) begin
      @(posedge clk);
      cycles++;
      if (cycles > 200_000) begin
        fail("commands did not finish");
        return;
      end
    end
    @(posedge clk);
    for (int s = 0; s < SOURCES; s++) begin
      if (src_queue[s].size() != 0 || src_valid[s]) fail($sformatf("source %0d not drained", s));
    end
    for (int d = 0; d < SINKS; d++) begin
      if (expect_bytes[d].size() != 0) fail($sformatf("sink %0d still expects bytes", d));
    end
    if (perm_seen != perm_expected) begin
      fail($sformatf("%0d permutations, expected %0d", perm_seen, perm_expected));
      perm_expected = perm_seen;
    end
  endtask

  task automatic do_abort(input int cycles);
    @(posedge clk);
    abort <= 1'b1;
    repeat (cycles) @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
  endtask

  task automatic random_knobs();
    source_gap = $urandom_range(60);
    sink_stall = $urandom_range(60);
    cmd_gap = $urandom_range(50);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // every length 0..600 over every stream source
  task automatic run_lengths(input int first, input int last, input int step);
    for (int len = first; len <= last; len += step) begin
      absorb_src_e src;
      shake_cmd_t cmd;
      int len0;
      int len1;
      if (len % 100 == 0) random_knobs();
      src  = (len == 0) ? ABS_NONE : stream_source(len);
      len0 = ($urandom_range(3) == 0) ? 8 * $urandom_range(1, 25) : $urandom_range(1, 200);
      len1 = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 120);
      cmd  = one_shot(1'($urandom_range(1)), src, len0, len1);
      add_job(1'($urandom_range(1)), cmd, len);
    end
    wait_idle();
  endtask

  // fast-forward inputs of 3 LB and 4 LB bytes
  task automatic run_fast_forward();
    int lb[3] = '{16, 24, 32};
    for (int l = 0; l < 3; l++) begin
      for (int m = 3; m <= 4; m++) begin
        for (int ds = 0; ds <= 1; ds++) begin
          shake_cmd_t cmd;
          cmd = one_shot(lb[l] != 16, ABS_TREE_FF, $urandom_range(1, 100), $urandom_range(0, 600));
          cmd.append_ds = 1'(ds);
          add_job(1'b1, cmd, m * lb[l]);
          cmd = one_shot(lb[l] == 16, ABS_TREE_FF, 2 * lb[l], 0);
          cmd.append_ds = 1'(ds);
          add_job(1'b1, cmd, m * lb[l]);
        end
      end
    end
    // odd lengths at the edges of the port
    for (int i = 0; i < 8; i++) begin
      shake_cmd_t cmd;
      cmd = one_shot(1'($urandom_range(1)), ABS_TREE_FF, $urandom_range(1, 300), 0);
      add_job(1'b1, cmd, (i == 0) ? 1 : (i == 1) ? 128 : $urandom_range(1, 128));
    end
    wait_idle();
  endtask

  // long and two-part squeezes
  task automatic run_squeezes();
    int len0[10] = '{0, 1, 7, 135, 136, 168, 169, 1000, 1361, 2048};
    int len1[10] = '{3000, 2000, 1, 137, 0, 840, 9, 1500, 7, 1};
    for (int i = 0; i < 10; i++) begin
      shake_cmd_t cmd;
      cmd = one_shot(1'(i % 2), stream_source(i), len0[i], len1[i]);
      add_job(1'(i % 2), cmd, $urandom_range(1, 300));
    end
    // no output at all
    add_job(1'b0, one_shot(1'b1, ABS_DMA, 0, 0), 40);
    add_job(1'b0, one_shot(1'b0, ABS_NONE, 0, 0), 0);
    wait_idle();
  endtask

  // suspended contexts interleaved with one-shot commands on both ports
  task automatic run_contexts(input int rounds);
    for (int c = 0; c < CONTEXTS; c++) ctx_valid[c] = 1'b0;
    for (int r = 0; r < rounds; r++) begin
      shake_cmd_t cmd;
      if (r % 8 == 0) random_knobs();
      // dig_cmt1 style: one 2 LB commitment per round into context 0
      cmd = '0;
      cmd.shake256 = 1'b1;
      cmd.secret = 1'(r % 2);
      cmd.resume = (r != 0);
      cmd.suspend = 1'b1;
      cmd.ctx = 2'd0;
      cmd.src = ABS_TREE;
      add_job(1'b1, cmd, 64);
      // dig_chall2 style: packed y of odd length into context 1
      cmd.secret = 1'b0;
      cmd.ctx = 2'd1;
      cmd.src = ABS_PACK;
      add_job(1'b0, cmd, (r % 5 == 4) ? 136 : $urandom_range(1, 300));
      // fast-tree middle node into context 2, SHAKE-128
      cmd.shake256 = 1'b0;
      cmd.ctx = 2'd2;
      cmd.src = (r % 7 == 3) ? ABS_NONE : ABS_TREE;
      add_job(1'b1, cmd, (cmd.src == ABS_NONE) ? 0 : 32);
      // one-shot work in between, on both ports
      add_job(1'b0, one_shot(1'b1, ABS_TREE_FF, 150, 100), 96);
      add_job(1'($urandom_range(1)), one_shot(
              1'($urandom_range(1)), stream_source(r), $urandom_range(0, 80), $urandom_range(0, 80)
              ), $urandom_range(1, 200));
    end
    // finalize each context
    for (int c = 0; c < CONTEXTS; c++) begin
      shake_cmd_t cmd;
      cmd = '0;
      cmd.shake256 = (c != 2);
      cmd.resume = 1'b1;
      cmd.ctx = 2'(c);
      cmd.src = (c == 1) ? ABS_PACK : ABS_NONE;
      cmd.append_ds = 1'b1;
      cmd.ds = 16'h0000;
      cmd.dst0 = SQZ_TREE;
      cmd.len0 = (c == 2) ? 16'd32 : 16'd64;
      cmd.dst1 = (c == 1) ? SQZ_FIFO_C : SQZ_NONE;
      cmd.len1 = (c == 1) ? 16'd333 : 16'd0;
      add_job(1'(c % 2), cmd, (c == 1) ? 57 : 0);
    end
    wait_idle();
    // a resumed context must not change the running one
    for (int c = 0; c < CONTEXTS; c++) begin
      shake_cmd_t cmd;
      cmd = '0;
      cmd.shake256 = (c != 2);
      cmd.resume = 1'b1;
      cmd.ctx = 2'(c);
      cmd.src = ABS_KEY_PUBLIC;
      cmd.dst0 = SQZ_FIFO_P;
      cmd.len0 = 16'd20;
      add_job(1'b0, cmd, 11);
    end
    wait_idle();
  endtask

  // abort at random points, each followed by a clean command
  task automatic run_aborts(input int count);
    for (int i = 0; i < count; i++) begin
      shake_cmd_t cmd;
      int kind;
      random_knobs();
      // a saved context that the abort must drop
      cmd = one_shot(1'b1, ABS_TREE, 0, 0);
      cmd.suspend = 1'b1;
      cmd.ctx = 2'((i + 1) % 3);
      add_job(1'b1, cmd, 50);
      wait_idle();
      kind = i % 5;
      case (kind)
        0: add_job(1'b0, one_shot(1'b1, ABS_DMA, 64, 0), 1500);
        1: add_job(1'b1, one_shot(1'b0, ABS_TREE_FF, 3000, 500), 64);
        2: begin
          cmd = one_shot(1'b1, ABS_PACK, 0, 0);
          cmd.suspend = 1'b1;
          cmd.ctx = 2'(i % 3);
          add_job(1'b0, cmd, 400);
        end
        3: add_job(1'b1, one_shot(1'b1, ABS_NONE, 2000, 2000), 0);
        default: add_job(1'b0, one_shot(1'b0, ABS_KEY_SECRET, 100, 100), 64);
      endcase
      repeat ($urandom_range(1, 250)) @(posedge clk);
      do_abort($urandom_range(4, 6));
      if (fault) fail("fault_o high after abort");
      add_job(1'($urandom_range(1)), one_shot(
              1'($urandom_range(1)), stream_source(i), $urandom_range(1, 300), $urandom_range(0, 50)
              ), $urandom_range(1, 400));
      cmd = one_shot(1'b1, ABS_DMA, 40, 0);
      cmd.resume = 1'b1;
      cmd.ctx = 2'((i + 1) % 3);
      add_job(1'b0, cmd, 30);
      wait_idle();
    end
  endtask

  // reset in mid-traffic, then a command in the first cycle after reset
  task automatic run_reset();
    add_job(1'b0, one_shot(1'b1, ABS_DMA, 500, 0), 700);
    repeat (60) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (busy || fault) fail("busy or fault during reset");
    // the command is shown during reset and held into the first cycle after it
    reset_job = new();
    reset_job.cmd = one_shot(1'b1, ABS_TREE, 40, 0);
    for (int i = 0; i < 17; i++) reset_job.data.push_back(8'($urandom));
    repeat (2) @(posedge clk);
    if (tree_ready || seq_ready) fail("command port ready during reset");
    @(negedge clk);
    rst_n <= 1'b1;
    wait_idle();
  endtask

  // cycles per permutation and per absorbed block, with no gaps or stalls
  task automatic run_measure();
    shake_cmd_t cmd;
    int blocks;
    int first_beat;
    int last_beat;
    int cycle;
    int step_cycles;
    int starts;
    int busy_cycles;
    int busy_at_last;
    int absorb_span;
    real per_block;
    real per_perm;
    real per_squeeze;
    source_gap = 0;
    sink_stall = 0;
    cmd_gap = 0;
    blocks = 40;
    cmd = one_shot(1'b1, ABS_DMA, 8 * RATE256, 0);
    cmd.dst0 = SQZ_FIFO_P;
    add_job(1'b0, cmd, blocks * RATE256 - 1);
    first_beat = -1;
    last_beat = -1;
    cycle = 0;
    step_cycles = 0;
    starts = 0;
    busy_cycles = 0;
    busy_at_last = 0;
    while (seq_jobs.size() != 0 || seq_valid || running) begin
      @(posedge clk);
      cycle++;
      if (src_valid[0] && src_ready[0]) begin
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
      end
      if (first_beat >= 0 && busy) busy_cycles++;
      if (first_beat >= 0 && busy && last_beat == cycle) busy_at_last = busy_cycles;
      if (dut.core_step) step_cycles++;
      if (dut.perm_start) starts++;
    end
    wait_idle();
    absorb_span = last_beat - first_beat + 1;
    per_block = real'(absorb_span) / real'(blocks);
    per_perm = real'(step_cycles) / real'(starts);

    // squeeze of many blocks into one sink
    cmd = one_shot(1'b1, ABS_NONE, blocks * RATE256, 0);
    cmd.dst0 = SQZ_FIFO_Z;
    add_job(1'b0, cmd, 0);
    first_beat = -1;
    last_beat = -1;
    cycle = 0;
    while (seq_jobs.size() != 0 || seq_valid || running) begin
      @(posedge clk);
      cycle++;
      if (sink_valid[1] && sink_ready[1]) begin
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
      end
    end
    wait_idle();
    per_squeeze = real'(last_beat - first_beat + 1) / real'(blocks);
    $display("perf: KECCAK_ROUNDS=%0d cycles per 136-byte block squeezed %0.2f", KECCAK_ROUNDS,
             per_squeeze);
    if (KECCAK_ROUNDS == 2 && per_squeeze > 17.0) fail("squeeze slower than one word per cycle");
    if (KECCAK_ROUNDS == 1 && per_squeeze > 24.0)
      fail("squeeze slower than one block per permutation");

    $display("perf: KECCAK_ROUNDS=%0d cycles per permutation %0.2f", KECCAK_ROUNDS, per_perm);
    $display("perf: KECCAK_ROUNDS=%0d cycles per 136-byte block absorbed %0.2f", KECCAK_ROUNDS,
             per_block);
    $display("perf: busy in %0d of %0d absorb cycles", busy_at_last, absorb_span);
    if (per_perm != real'(24 / KECCAK_ROUNDS)) fail("permutation takes more than 24/R cycles");
    if (KECCAK_ROUNDS == 2 && per_block > 17.0) fail("absorb slower than one word per cycle");
    if (KECCAK_ROUNDS == 1 && per_block > 24.0)
      fail("absorb slower than one block per permutation");
    if (busy_at_last != absorb_span) fail("busy_o low while absorbing at full rate");
  endtask

  // planted main-shadow mismatch
  task automatic run_fault();
    shake_cmd_t cmd;
    int bit_index;
    int seen;
    for (int trial = 0; trial < 4; trial++) begin
      source_gap = 0;
      sink_stall = 0;
      cmd = one_shot(1'b1, (trial == 3) ? ABS_KEY_SECRET : ABS_TREE_FF, 400, 0);
      cmd.secret = (trial != 3);
      add_job(1'b1, cmd, 96);
      while (!dut.perm_q) @(posedge clk);
      repeat (trial + 1) @(posedge clk);
      #1;
      // lane 0, a random rate bit, the first capacity bit and the last bit
      case (trial)
        0: bit_index = $urandom_range(63);
        1: bit_index = $urandom_range(1343);
        2: bit_index = 1344;
        default: bit_index = 1599;
      endcase
      fault_expected = 1'b1;
      flipped = dut.u_shadow.state_q;
      flipped[bit_index] = ~flipped[bit_index];
      force dut.u_shadow.state_q = flipped;
      @(posedge clk);
      #1;
      release dut.u_shadow.state_q;
      seen = -1;
      for (int c = 1; c <= 4; c++) begin
        if (fault && seen < 0) seen = c;
        @(posedge clk);
        #1;
      end
      if (seen != 1)
        fail($sformatf("planted flip of shadow bit %0d not flagged at the next edge", bit_index));
      if (seen > 0)
        $display("fault: shadow bit %0d flagged at clock edge %0d after the flip", bit_index, seen);
      repeat (20) @(posedge clk);
      if (!fault) fail("fault_o not sticky");
      do_abort(4);
      #1;
      if (fault) fail("fault_o not cleared by abort");
      fault_expected = 1'b0;
      add_job(1'b0, one_shot(1'b1, ABS_DMA, 100, 0), 77);
      wait_idle();
    end
    // no compare without lockstep
    cmd = one_shot(1'b0, ABS_DMA, 300, 0);
    cmd.secret = 1'b0;
    add_job(1'b0, cmd, 50);
    while (!dut.perm_q) @(posedge clk);
    #1;
    flipped = dut.u_shadow.state_q;
    flipped[5] = ~flipped[5];
    force dut.u_shadow.state_q = flipped;
    @(posedge clk);
    #1;
    release dut.u_shadow.state_q;
    wait_idle();
    if (fault) fail("fault_o raised by the idle shadow of a public command");
    // the shadow is reloaded by the next secret command
    add_job(1'b0, one_shot(1'b1, ABS_KEY_SECRET, 64, 0), 64);
    wait_idle();
  endtask

  // PLANTED UPSETS
  // Each upset is deposited by a force released in the same cycle, so the
  // register keeps the flipped value until its next write, as after an SEU.
  logic [1599:0] upset_value;
  int upset_index;

  `define SHAKE_FLIP(path, index) \
    begin \
      upset_value = '0; \
      upset_value[$bits(path)-1:0] = path; \
      upset_index = index; \
      upset_value[upset_index] = ~upset_value[upset_index]; \
      force path = upset_value[$bits(path)-1:0]; \
      #1 release path; \
    end

  // wait for the parity flag, then abort and check the recovery
  task automatic expect_parity(input string what, input int limit, input int allowed_beats = 0);
    int seen;
    int early_beats;
    seen = -1;
    early_beats = 0;
    for (int c = 0; c <= limit; c++) begin
      if (parity_fault && seen < 0) begin
        seen = c;
        early_beats = output_seen;
      end
      @(posedge clk);
      #2;
    end
    if (seen < 0) fail($sformatf("upset in %s not flagged within %0d cycles", what, limit));
    else $display("upset: %s flagged after %0d cycles", what, seen);
    if (early_beats > allowed_beats)
      fail($sformatf("upset in %s: %0d beats left before the flag", what, early_beats));
    if (!parity_fault && seen >= 0) fail("parity_fault_o not sticky");
    do_abort(4);
    #1;
    if (parity_fault) fail("parity_fault_o not cleared by abort");
    parity_expected = 1'b0;
    output_seen = 0;
    upset_beats.delete();
    source_gap = 0;
    sink_stall = 0;
    add_job(1'b0, one_shot(1'b1, ABS_DMA, 100, 0), 77);
    wait_idle();
  endtask

  // a suspended Sign-style digest, left in context ctx
  task automatic park_context(input int ctx, input int length);
    shake_cmd_t cmd;
    cmd = '0;
    cmd.shake256 = 1'b1;
    cmd.secret = 1'b1;
    cmd.suspend = 1'b1;
    cmd.ctx = 2'(ctx);
    cmd.src = ABS_TREE;
    add_job(1'b1, cmd, length);
    wait_idle();
  endtask

  // finish context ctx into the tree sink
  function automatic shake_cmd_t finish_context(input int ctx);
    shake_cmd_t cmd;
    cmd = '0;
    cmd.shake256 = 1'b1;
    cmd.secret = 1'b1;
    cmd.resume = 1'b1;
    cmd.ctx = 2'(ctx);
    cmd.src = ABS_NONE;
    cmd.append_ds = 1'b1;
    cmd.dst0 = SQZ_TREE;
    cmd.len0 = 16'd64;
    return cmd;
  endfunction

  task automatic wait_for(input string what, ref logic flag);
    int cycles;
    cycles = 0;
    while (!flag) begin
      @(posedge clk);
      cycles++;
      if (cycles > 20_000) begin
        fail($sformatf("never reached %s", what));
        return;
      end
    end
    #1;
  endtask

  logic absorbing;
  logic queue_full;
  assign absorbing  = dut.src_ready && (dut.u_absorb.pos_q > 8'd40);
  assign queue_full = (dut.u_squeeze.queue_level_q == 2);

  task automatic run_upsets();
    shake_cmd_t cmd;
    int ctx;
    int pick;

    // context words, position and valid bits, each context in turn
    for (int trial = 0; trial < 9; trial++) begin
      ctx = trial % 3;
      park_context(ctx, 40 + 17 * trial);
      parity_expected = 1'b1;
      // position bits 6 and 7 would also break AbsorbPosRange
      pick = (trial / 3 == 0) ? $urandom_range(1599) : $urandom_range(5);
      case (trial)
        0: `SHAKE_FLIP(dut.u_ctx.state_q[0], pick)
        1: `SHAKE_FLIP(dut.u_ctx.state_q[1], pick)
        2: `SHAKE_FLIP(dut.u_ctx.state_q[2], pick)
        3: `SHAKE_FLIP(dut.u_ctx.pos_q[0], pick)
        4: `SHAKE_FLIP(dut.u_ctx.pos_q[1], pick)
        5: `SHAKE_FLIP(dut.u_ctx.pos_q[2], pick)
        default: `SHAKE_FLIP(dut.u_ctx.valid_q, ctx)
      endcase
      if (trial / 3 == 2) begin
        expect_parity($sformatf("valid bit of context %0d", ctx), 2);
      end else begin
        add_job(1'b0, finish_context(ctx), 0);
        expect_parity($sformatf("%s of context %0d", (trial < 3) ? "state" : "position", ctx), 40);
      end
    end

    // a valid bit set on an empty context
    parity_expected = 1'b1;
    `SHAKE_FLIP(dut.u_ctx.valid_q, 1)
    expect_parity("valid bit of an empty context", 2);

    // absorb buffer and position in mid-message
    for (int trial = 0; trial < 4; trial++) begin
      cmd = one_shot(1'b1, ABS_DMA, 64, 0);
      cmd.secret = 1'b1;
      source_gap = 50;
      add_job(1'b0, cmd, 500);
      wait_for("absorb", absorbing);
      parity_expected = 1'b1;
      pick = $urandom_range(63);
      case (trial)
        0: `SHAKE_FLIP(dut.u_absorb.buffer_q[0], pick)
        1: `SHAKE_FLIP(dut.u_absorb.buffer_q[2], pick)
        2: `SHAKE_FLIP(dut.u_absorb.buffer_q[4], pick)
        default: `SHAKE_FLIP(dut.u_absorb.pos_q, pick % 6)
      endcase
      expect_parity((trial < 3) ? "absorb buffer" : "absorb position", 2);
    end

    // squeeze buffer, part control and the output queue, sinks stalled
    for (int trial = 0; trial < 4; trial++) begin
      cmd = one_shot(1'b0, ABS_TREE, 500, 0);
      cmd.secret = 1'b1;
      cmd.dst0 = SQZ_FIFO_P;
      add_job(1'b0, cmd, 30);
      sink_stall = 100;
      wait_for("full output queue", queue_full);
      parity_expected = 1'b1;
      case (trial)
        0: `SHAKE_FLIP(dut.u_squeeze.buffer_q[20], $urandom_range(63))
        1: `SHAKE_FLIP(dut.u_squeeze.part_q, $urandom_range($bits(dut.u_squeeze.part_q) - 1))
        2: begin
          // The entry behind the head is flipped, because a changed head
          // would break the hold assertions.
          `SHAKE_FLIP(dut.u_squeeze.queue_q[1], $urandom_range($bits(dut.u_squeeze.queue_q[1]) - 1))
          sink_stall = 0;
        end
        default: `SHAKE_FLIP(dut.u_ctrl.squeeze_left_q, $urandom_range(10))
      endcase
      expect_parity($sformatf("squeeze store %0d", trial), 2);
    end

    // command, phase and round counter while permuting
    for (int trial = 0; trial < 3; trial++) begin
      cmd = one_shot(1'b1, ABS_KEY_SECRET, 64, 0);
      add_job(1'b0, cmd, 300);
      wait_for("a permutation", dut.perm_q);
      parity_expected = 1'b1;
      case (trial)
        0: `SHAKE_FLIP(dut.u_ctrl.cmd_q, $urandom_range($bits(dut.u_ctrl.cmd_q) - 1))
        1: `SHAKE_FLIP(dut.u_ctrl.lockstep_q, 0)
        default: `SHAKE_FLIP(dut.u_ctrl.cycle_q, $urandom_range(3))
      endcase
      expect_parity($sformatf("control register %0d", trial), 2);
    end
  endtask

  // QUEUED OUTPUT BEAT
  // The beat behind the head of the full output queue is flipped, with the
  // sink stalled or with the sink taking the head in the next cycle, so the
  // flipped beat becomes the head at the edge where the flag rises. The clean
  // head may leave, the flipped beat must never be offered.
  task automatic run_queue_upsets();
    shake_cmd_t cmd;
    bs_beat_t head;
    int seen;
    int offered;
    int bit_index;
    for (int trial = 0; trial < 6; trial++) begin
      cmd = one_shot(1'b0, ABS_TREE, 500, 0);
      cmd.secret = 1'b1;
      cmd.dst0 = SQZ_FIFO_P;
      add_job(1'b0, cmd, 30);
      sink_stall = 100;
      wait_for("full output queue", queue_full);
      if (trial % 2 == 1) begin
        sink_stall = 0;
        @(posedge clk);
        #1;
        if (!queue_full || !sink_ready[0]) fail("queue not full with the sink ready");
      end
      head = dut.u_squeeze.queue_q[0].fields.beat;
      // a data bit in the first two trials, any bit of the entry after that
      bit_index = (trial < 2) ? $bits(dut.u_squeeze.queue_q[1]) - 1 - $urandom_range(63) :
          $urandom_range($bits(dut.u_squeeze.queue_q[1]) - 1);
      parity_expected = 1'b1;
      `SHAKE_FLIP(dut.u_squeeze.queue_q[1], bit_index)
      sink_stall = 0;
      seen = -1;
      offered = 0;
      for (int c = 0; c <= 8; c++) begin
        if (parity_fault && seen < 0) seen = c;
        @(posedge clk);
        if (sink_valid[0] && seen >= 0) offered++;
        #2;
      end
      if (seen < 0) fail($sformatf("queued beat bit %0d: no flag", bit_index));
      else if (seen > 1)
        fail($sformatf("queued beat bit %0d: flag after %0d cycles", bit_index, seen));
      if (offered != 0) fail($sformatf("queued beat bit %0d: %0d beats offered after the flag",
                                       bit_index, offered));
      if (upset_beats.size() > ((trial % 2 == 1) ? 1 : 0))
        fail($sformatf("queued beat bit %0d: %0d beats taken after the flip", bit_index,
                       upset_beats.size()));
      foreach (upset_beats[i]) begin
        if (upset_beats[i] !== head)
          fail($sformatf("queued beat bit %0d: the flipped beat was taken", bit_index));
      end
      $display("queued beat: bit %0d flagged after %0d cycles, %0d clean beats taken", bit_index,
               seen, upset_beats.size());
      expect_parity($sformatf("queued beat bit %0d", bit_index), 0, upset_beats.size());
    end
  endtask

  // OUTPUT QUEUE LEVEL
  // Each bit of the queue level is flipped at each level the queue reaches,
  // and then the level's parity bit alone. A wrong level offers a stale entry
  // whose own parity is good, or drops a queued beat, so the flag must rise
  // within two edges and no beat may be offered from the flip on.
  task automatic run_level_upsets();
    shake_cmd_t cmd;
    int level;
    int bit_index;
    int seen;
    int offered;
    int cycles;
    string what;
    for (int trial = 0; trial < 7; trial++) begin
      level = (trial < 6) ? trial / 2 : 2;
      bit_index = trial % 2;
      source_gap = 0;
      sink_stall = 0;

      // a finished command leaves its last beat in the head entry
      cmd = one_shot(1'b0, ABS_TREE, 40, 0);
      cmd.dst0 = SQZ_FIFO_P;
      add_job(1'b0, cmd, 30);
      wait_idle();

      cmd = one_shot(1'b0, ABS_TREE, (level == 0) ? 40 : 500, 0);
      cmd.dst0 = SQZ_FIFO_P;
      add_job(1'b0, cmd, (level == 0) ? 500 : 30);
      if (level == 0) begin
        wait_for("a permutation while absorbing", dut.perm_q);
      end else if (level == 1) begin
        cycles = 0;
        do begin
          @(posedge clk);
          #1;
          cycles++;
        end while (!(dut.u_squeeze.queue_level_q == 1 && dut.u_squeeze.part_q.active) &&
                   cycles < 20_000);
        if (cycles >= 20_000) fail("never reached a queue of one beat");
      end else begin
        sink_stall = 100;
        wait_for("full output queue", queue_full);
      end
      if (dut.u_squeeze.queue_level_q != 2'(level) || parity_fault)
        fail($sformatf("level %0d not reached before the flip", level));

      // the flipped level breaks the queue's own invariants on purpose
      $assertkill(0, dut);
      parity_expected = 1'b1;
      if (trial < 6) begin
        what = $sformatf("queue level %0d bit %0d", level, bit_index);
        `SHAKE_FLIP(dut.u_squeeze.queue_level_q, bit_index)
      end else begin
        what = "queue level parity";
        `SHAKE_FLIP(dut.u_squeeze.u_level_check.parity_q, 0)
      end
      sink_stall = 0;
      seen = -1;
      offered = 0;
      for (int c = 0; c <= 6; c++) begin
        if (parity_fault && seen < 0) seen = c;
        @(posedge clk);
        for (int d = 0; d < SINKS; d++) if (sink_valid[d]) offered++;
        #2;
      end
      if (seen < 1 || seen > 2) fail($sformatf("%s: flag after %0d cycles", what, seen));
      if (offered != 0) fail($sformatf("%s: %0d beats offered after the flip", what, offered));
      if (upset_beats.size() != 0)
        fail($sformatf("%s: %0d beats taken after the flip", what, upset_beats.size()));
      $display("queue level: %s flagged after %0d cycles", what, seen);

      do_abort(4);
      #1;
      if (parity_fault) fail("parity_fault_o not cleared by abort");
      $asserton(0, dut);
      parity_expected = 1'b0;
      output_seen = 0;
      upset_beats.delete();
      add_job(1'b0, one_shot(1'b1, ABS_DMA, 100, 0), 77);
      wait_idle();
    end
  endtask

  // EMPTY STORAGE
  // Upsets of storage that holds nothing: the squeeze buffer while no block is
  // loaded, the absorb buffer and position and the command register while the
  // phase is idle, a squeeze word that was already taken, and the lengths,
  // sinks and residue bytes of an inactive part. None is flagged, and the next commands, checked
  // against the model byte for byte, are not changed by them. Then the guards
  // of that storage: the squeeze full flag, the phase, the queue level and
  // the residue count, each flipped while idle, must still be flagged.
  logic squeezing_late;
  assign squeezing_late = dut.u_squeeze.part_q.full && (dut.u_squeeze.part_q.read > 5'd3);

  task automatic check_quiet(input string what, input int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      #1;
      if (parity_fault) begin
        fail($sformatf("upset of %s flagged", what));
        return;
      end
    end
    $display("empty: %s not flagged", what);
  endtask

  task automatic run_empty();
    localparam int unsigned DST_W = $bits(dut.u_squeeze.part_q.dst1);
    shake_cmd_t cmd;

    // idle storage, each upset followed by commands that use it
    for (int trial = 0; trial < 10; trial++) begin
      add_job(1'b0, one_shot(1'b1, ABS_DMA, 100, 0), 150);
      wait_idle();
      repeat (5) @(posedge clk);
      #1;
      if (dut.phase_q != cel_shake_pkg::PH_IDLE || dut.u_squeeze.part_q.full)
        fail("not idle before the upset");
      // part_q ends with left, len1, dst, dst1, the 56-bit residue and its 3-bit count
      case (trial)
        0: `SHAKE_FLIP(dut.u_squeeze.buffer_q[7], $urandom_range(63))
        1: `SHAKE_FLIP(dut.u_squeeze.buffer_q[20], 63)
        2: `SHAKE_FLIP(dut.u_absorb.buffer_q[11], $urandom_range(63))
        3: `SHAKE_FLIP(dut.u_absorb.buffer_q[0], 0)
        4: `SHAKE_FLIP(dut.u_absorb.pos_q, $urandom_range(5))
        5: `SHAKE_FLIP(dut.u_ctrl.cmd_q, $urandom_range($bits(dut.u_ctrl.cmd_q) - 1))
        6: `SHAKE_FLIP(dut.u_squeeze.part_q, 59 + 2 * DST_W + $urandom_range(15))
        7: `SHAKE_FLIP(dut.u_squeeze.part_q, 59)
        8: `SHAKE_FLIP(dut.u_squeeze.part_q, 3 + $urandom_range(55))
        default: `SHAKE_FLIP(dut.u_squeeze.part_q, 75 + 2 * DST_W + $urandom_range(15))
      endcase
      check_quiet($sformatf("idle storage %0d", trial), 20);
      cmd = one_shot(1'b0, ABS_TREE, 400, 0);
      cmd.secret = 1'b1;
      cmd.dst0 = SQZ_FIFO_P;
      add_job(1'b0, cmd, 90);
      add_job(1'b0, one_shot(1'b1, ABS_KEY_SECRET, 64, 0), 64);
      wait_idle();
    end

    // a squeeze word already taken, while later words of the block are emitted
    for (int trial = 0; trial < 3; trial++) begin
      cmd = one_shot(1'b0, ABS_TREE, 500, 0);
      cmd.secret = 1'b1;
      cmd.dst0 = SQZ_FIFO_P;
      add_job(1'b0, cmd, 30);
      wait_for("a partly read squeeze block", squeezing_late);
      case (trial)
        0: `SHAKE_FLIP(dut.u_squeeze.buffer_q[0], $urandom_range(63))
        1: `SHAKE_FLIP(dut.u_squeeze.buffer_q[1], $urandom_range(63))
        default: `SHAKE_FLIP(dut.u_squeeze.buffer_q[2], $urandom_range(63))
      endcase
      check_quiet($sformatf("taken squeeze word %0d", trial), 3);
      wait_idle();
    end

    // the guards, flipped while idle
    for (int trial = 0; trial < 4; trial++) begin
      add_job(1'b0, one_shot(1'b1, ABS_DMA, 40, 0), 40);
      wait_idle();
      $assertkill(0, dut);
      parity_expected = 1'b1;
      case (trial)
        0: `SHAKE_FLIP(dut.u_squeeze.part_q, $bits(dut.u_squeeze.part_q) - 1)
        1: begin
          force dut.u_ctrl.phase_q = cel_shake_pkg::PH_TAIL;
          #1 release dut.u_ctrl.phase_q;
        end
        2: `SHAKE_FLIP(dut.u_squeeze.queue_level_q, 0)
        default: `SHAKE_FLIP(dut.u_squeeze.part_q, 0)
      endcase
      expect_parity($sformatf("guard %0d while idle", trial), 2);
      $asserton(0, dut);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    for (int d = 0; d < SINKS; d++) part_left[d] = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "basic": begin
        run_lengths(0, 600, 1);
        run_fast_forward();
        run_squeezes();
        run_measure();
      end
      "contexts": begin
        run_contexts(40);
      end
      "abort": begin
        run_aborts(25);
        run_reset();
      end
      "fault": begin
        run_fault();
        run_queue_upsets();
        run_level_upsets();
      end
      "upsets": begin
        run_upsets();
      end
      "empty": begin
        run_empty();
      end
      "r1": begin
        run_lengths(0, 600, 7);
        run_fast_forward();
        run_squeezes();
        run_contexts(12);
        run_aborts(5);
        run_measure();
      end
      "short": begin
        run_lengths(0, 350, 3);
        run_fast_forward();
        run_squeezes();
        run_contexts(10);
        run_aborts(5);
        run_measure();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (10) @(posedge clk);
    $display("%0d commands completed", commands_done);
    if (errors != 0) $fatal(1, "FAIL: %0d error(s)", errors);
    $display("PASS");
    $finish;
  end

endmodule
