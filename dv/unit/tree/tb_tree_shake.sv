// Sign-side tree builds against the SHAKE core: results and cycle counts.
module tb_shake #(
    parameter int unsigned PATHS = 1
);
  import cel_pkg::*;

  import "DPI-C" function int tb_ref_build(
    input int fast,
    input int lb,
    input int t,
    input int w,
    input int mode,
    input int seed
  );
  import "DPI-C" function int tb_ref_depth();
  import "DPI-C" function int tb_ref_salt(input int k);
  import "DPI-C" function int tb_ref_root_seed(input int k);
  import "DPI-C" function int tb_ref_root(input int k);
  import "DPI-C" function int tb_ref_cmt0(
    input int i,
    input int k
  );
  import "DPI-C" function int tb_ref_seed(
    input int i,
    input int k
  );

  localparam int unsigned TIMEOUT = 200000;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // TREE
  set_cfg_t cfg;
  logic cmd_valid;
  logic cmd_ready;
  tree_cmd_t cmd;
  logic done;
  logic equal;
  logic [PATHS-1:0] tree_shake_valid;
  logic [PATHS-1:0] tree_shake_ready;
  shake_cmd_t tree_shake_cmd;
  logic [PATHS-1:0] tree_shake_done;
  logic rng_valid;
  logic rng_ready;
  bs_beat_t rng_beat;
  logic [PATHS-1:0] sqz_valid;
  logic [PATHS-1:0] sqz_ready;
  bs_beat_t [PATHS-1:0] sqz_beat;
  logic abs_valid;
  logic abs_ready;
  bs_beat_t abs_beat;
  logic [PATHS-1:0] ff_valid;
  logic [PATHS-1:0] ff_ready;
  ff_beat_t [PATHS-1:0] ff_beat;
  logic [DIGEST_W-1:0] salt_sign;
  logic sweep_done;
  logic fault;
  logic tree_fault;
  logic tree_ded;

  // any fault of the unit, whichever alarm cause it maps to
  assign fault = tree_fault || tree_ded;
  logic sec;

  // The tree's sponge-side streams go to the SHAKE cores while a build runs
  // and to the testbench otherwise. The testbench's squeezed bytes and the
  // absorb stream belong to core 0.
  bit to_core;
  logic [PATHS-1:0] core_sqz_valid;
  bs_beat_t [PATHS-1:0] core_sqz;
  logic [PATHS-1:0] core_abs_ready;
  logic [PATHS-1:0] core_ff_ready;
  logic tb_sqz_valid;
  bs_beat_t tb_sqz;
  logic [PATHS-1:0] shake_fault;
  logic [PATHS-1:0] shake_busy;

  for (genvar c = 0; c < PATHS; c++) begin : g_stream
    assign sqz_valid[c] = to_core ? core_sqz_valid[c] : (c == 0) && tb_sqz_valid;
    assign sqz_beat[c]  = to_core ? core_sqz[c] : tb_sqz;
    assign ff_ready[c]  = to_core ? core_ff_ready[c] : 1'b1;
  end
  assign abs_ready = to_core ? core_abs_ready[0] : 1'b1;

  cel_tree #(
      .PATHS(PATHS)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (1'b0),
      .cfg_i            (cfg),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .done_o           (done),
      .equal_o          (equal),
      .shake_cmd_valid_o(tree_shake_valid),
      .shake_cmd_ready_i(tree_shake_ready),
      .shake_cmd_o      (tree_shake_cmd),
      .shake_done_i     (tree_shake_done),
      .pack_valid_i     (1'b0),
      .pack_ready_o     (),
      .pack_i           ('0),
      .rng_valid_i      (rng_valid),
      .rng_ready_o      (rng_ready),
      .rng_i            (rng_beat),
      .sqz_valid_i      (sqz_valid),
      .sqz_ready_o      (sqz_ready),
      .sqz_i            (sqz_beat),
      .abs_valid_o      (abs_valid),
      .abs_ready_i      (abs_ready),
      .abs_o            (abs_beat),
      .ff_valid_o       (ff_valid),
      .ff_ready_i       (ff_ready),
      .ff_o             (ff_beat),
      .out_valid_o      (),
      .out_ready_i      (1'b1),
      .out_o            (),
      .chall2_i         ('0),
      .salt_verify_o    (),
      .salt_sign_o      (salt_sign),
      .sweep_done_o     (sweep_done),
      .fault_o          (tree_fault),
      .ded_o            (tree_ded),
      .sec_o            (sec)
  );

  for (genvar c = 0; c < PATHS; c++) begin : g_core
    cel_shake u_shake (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .abort_i           (1'b0),
        .seq_cmd_valid_i   (1'b0),
        .seq_cmd_ready_o   (),
        .seq_cmd_i         ('0),
        .seq_done_o        (),
        .tree_cmd_valid_i  (tree_shake_valid[c]),
        .tree_cmd_ready_o  (tree_shake_ready[c]),
        .tree_cmd_i        (tree_shake_cmd),
        .tree_done_o       (tree_shake_done[c]),
        .dma_valid_i       (1'b0),
        .dma_ready_o       (),
        .dma_i             ('0),
        .pack_valid_i      (1'b0),
        .pack_ready_o      (),
        .pack_i            ('0),
        .tree_valid_i      (to_core && abs_valid && (c == 0)),
        .tree_ready_o      (core_abs_ready[c]),
        .tree_i            (abs_beat),
        .tree_ff_valid_i   (to_core && ff_valid[c]),
        .tree_ff_ready_o   (core_ff_ready[c]),
        .tree_ff_i         (ff_beat[c]),
        .key_secret_valid_i(1'b0),
        .key_secret_ready_o(),
        .key_secret_i      ('0),
        .key_public_valid_i(1'b0),
        .key_public_ready_o(),
        .key_public_i      ('0),
        .fifo_p_valid_o    (),
        .fifo_p_ready_i    (1'b1),
        .fifo_p_o          (),
        .fifo_z_valid_o    (),
        .fifo_z_ready_i    (1'b1),
        .fifo_z_o          (),
        .fifo_c_valid_o    (),
        .fifo_c_ready_i    (1'b1),
        .fifo_c_o          (),
        .tree_sqz_valid_o  (core_sqz_valid[c]),
        .tree_sqz_ready_i  (to_core && sqz_ready[c]),
        .tree_sqz_o        (core_sqz[c]),
        .keys_sqz_valid_o  (),
        .keys_sqz_ready_i  (1'b1),
        .keys_sqz_o        (),
        .busy_o            (shake_busy[c]),
        .fault_o           (shake_fault[c])
    );
  end

  // TESTBENCH STREAMS
  byte unsigned rng_q[$];
  byte unsigned sqz_q[$];
  byte unsigned abs_q[$];
  ff_beat_t ff_q[$];
  int errors = 0;
  int checks = 0;
  int done_count = 0;
  int busy_cycles[PATHS];
  bit count_busy = 1'b0;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic bs_beat_t take_beat(ref byte unsigned q[$]);
    bs_beat_t b;
    b = '0;
    while (q.size() > 0 && b.nbytes < 8) begin
      b.data[b.nbytes*8+:8] = q.pop_front();
      b.nbytes++;
    end
    b.last = (q.size() == 0);
    return b;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rng_valid <= 1'b0;
      tb_sqz_valid <= 1'b0;
    end else begin
      if (!rng_valid || rng_ready) begin
        rng_valid <= (rng_q.size() > 0);
        if (rng_q.size() > 0) rng_beat <= take_beat(rng_q);
      end
      if (!tb_sqz_valid || (sqz_ready[0] && !to_core)) begin
        tb_sqz_valid <= (sqz_q.size() > 0);
        if (sqz_q.size() > 0) tb_sqz <= take_beat(sqz_q);
      end
      if (!to_core && abs_valid) begin
        for (int k = 0; k < abs_beat.nbytes; k++) abs_q.push_back(abs_beat.data[k*8+:8]);
      end
      for (int c = 0; c < PATHS; c++) begin
        if (!to_core && ff_valid[c]) ff_q.push_back(ff_beat[c]);
        if (count_busy && shake_busy[c]) busy_cycles[c]++;
      end
      if (done) done_count++;
    end
  end

  // COMMANDS
  task automatic run(input tree_op_e op, input tree_reg_e sel = TREG_SALT, input int round = 0,
                     output int cycles);
    int target;
    cycles = 0;
    target = done_count + 1;
    cmd <= '0;
    cmd.op <= op;
    cmd.side <= TSIDE_SIGN;
    cmd.reg_sel <= sel;
    cmd.round <= ROUND_W'(round);
    cmd_valid <= 1'b1;
    @(posedge clk_i);
    while (!cmd_ready) @(posedge clk_i);
    cmd_valid <= 1'b0;
    while (done_count < target) begin
      @(posedge clk_i);
      if (++cycles > TIMEOUT) begin
        fail($sformatf("command %s hangs", op.name()));
        $finish;
      end
    end
  endtask

  // ONE CASE
  task automatic run_case(input int fast, input int lb, input int t, input int seed);
    int cycles;
    int seed_cycles;
    int root_cycles;
    int bad = 0;
    int errors_before = errors;
    void'(tb_ref_build(fast, lb, t, t / 2, 0, seed));
    cfg = '0;
    cfg.desc.tree = fast ? TREE_FAST : TREE_TRUNCATED;
    cfg.desc.lambda = (lb == 16) ? LAMBDA_128 : (lb == 24) ? LAMBDA_192 : LAMBDA_256;
    cfg.desc.t = T_W'(t);
    cfg.desc.w = T_W'(t / 2);
    cfg.lambda_bytes = 6'(lb);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());

    to_core = 1'b0;
    run(TR_CLEAR, TREG_SALT, 0, cycles);
    for (int k = 0; k < lb; k++) rng_q.push_back(byte'(tb_ref_root_seed(k)));
    run(TR_LOAD, TREG_SEED, 0, cycles);
    for (int k = 0; k < 2 * lb; k++) rng_q.push_back(byte'(tb_ref_salt(k)));
    run(TR_LOAD, TREG_SALT, 0, cycles);

    // SeedLeaves on the core
    to_core = 1'b1;
    foreach (busy_cycles[c]) busy_cycles[c] = 0;
    count_busy = 1'b1;
    run(TR_SEED_LEAVES, TREG_SALT, 0, seed_cycles);
    count_busy = 1'b0;
    $display("SeedLeaves %s lb=%0d t=%0d: %0d cycles, SHAKE busy in %0d%s",
             fast ? "fast" : "truncated", lb, t, seed_cycles, busy_cycles[0],
             (PATHS > 1) ? $sformatf(" on core 0 and %0d on core 1", busy_cycles[PATHS-1]) : "");
    to_core = 1'b0;
    for (int i = 0; i < t; i++) begin
      ff_beat_t b;
      run(TR_ROUND_SEED, TREG_SALT, i, cycles);
      run(TR_EMIT_SEED_SALT, TREG_SALT, i, cycles);
      if (ff_q.size() != 1) begin
        fail("no seed || salt beat");
        ff_q.delete();
        continue;
      end
      b = ff_q.pop_front();
      for (int k = 0; k < lb; k++) if (b.data[k*8+:8] != byte'(tb_ref_seed(i, k))) bad++;
    end
    checks++;
    if (bad != 0) fail($sformatf("%0d seed bytes differ from the reference", bad));

    // leaves from the testbench, TreeRoot on the core
    for (int i = 0; i < t; i++) begin
      for (int k = 0; k < 2 * lb; k++) sqz_q.push_back(byte'(tb_ref_cmt0(i, k)));
      run(TR_LEAF, TREG_SALT, i, cycles);
    end
    to_core = 1'b1;
    foreach (busy_cycles[c]) busy_cycles[c] = 0;
    count_busy = 1'b1;
    run(TR_TREE_ROOT, TREG_SALT, 0, root_cycles);
    count_busy = 1'b0;
    $display("TreeRoot %s lb=%0d t=%0d: %0d cycles, SHAKE busy in %0d",
             fast ? "fast" : "truncated", lb, t, root_cycles, busy_cycles[0]);
    to_core = 1'b0;
    run(TR_EMIT, TREG_DIG_CMT0, 0, cycles);
    checks++;
    if (abs_q.size() != 2 * lb) begin
      fail($sformatf("%0d root bytes", abs_q.size()));
    end else begin
      for (int k = 0; k < 2 * lb; k++) begin
        if (abs_q[k] != byte'(tb_ref_root(k))) begin
          fail("root differs from the reference");
          break;
        end
      end
    end
    abs_q.delete();
    checks++;
    if (fault || (shake_fault != '0)) fail("fault raised in a clean build");
    $display("case %s lb=%0d t=%0d: %s", fast ? "fast" : "truncated", lb, t,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // MAIN
  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    cfg = '0;
    to_core = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    run_case(0, 24, 21, 1);
    run_case(1, 16, 5, 2);
    run_case(0, 32, 1024, 3);
    run_case(1, 32, 1024, 4);
    if (errors == 0 && checks > 0) begin
      $display("PASS tree with the SHAKE core: %0d checks", checks);
    end else begin
      $fatal(1, "FAIL tree with the SHAKE core: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end
endmodule
