// ---------------------------------------------------------------------------
// TEST SETS (the interface specification's test parameter sets, and edges)
// ---------------------------------------------------------------------------
localparam tset_t TINY_R = '{"tiny-r", 1'b0, 127, 7, 2, 16, 8, 0, 16};
localparam tset_t TINY_G = '{"tiny-g", 1'b1, 509, 127, 16, 16, 8, 6, 16};
localparam tset_t SMALL_G = '{"small-g-t192", 1'b1, 509, 127, 16, 24, 12, 10, 21};
localparam tset_t SMALL_R = '{"small-r-t256", 1'b0, 127, 7, 2, 32, 16, 0, 24};
localparam tset_t LARGE_R = '{"large-r", 1'b0, 1019, 509, 4, 256, 128, 0, 1024};
localparam tset_t LARGE_G = '{"large-g", 1'b1, 1019, 509, 4, 256, 128, 128, 1024};
localparam tset_t EDGE_R = '{"edge-r-k1", 1'b0, 1019, 509, 4, 256, 1, 0, 8};
localparam tset_t EDGE_G = '{"edge-g-k127", 1'b1, 1019, 509, 4, 256, 127, 127, 8};
localparam tset_t EDGE_G2 = '{"edge-g-m1", 1'b1, 1019, 509, 4, 255, 200, 1, 8};
// odd W row counts whose rows fit in eight lanes, so the last pair holds one row at LANES = 16
localparam tset_t ODD_G = '{"small-g-m7", 1'b1, 509, 127, 16, 24, 12, 7, 8};
localparam tset_t EDGE_G3 = '{"edge-g-m127", 1'b1, 1019, 509, 4, 255, 128, 127, 8};
localparam tset_t BAD_G = '{"bad-g", 1'b0, 127, 7, 3, 16, 8, 0, 16};
localparam tset_t UNIT_G = '{"unit-g", 1'b0, 127, 7, 1, 16, 8, 0, 16};

int cycle = 0;
bit short_run = 1'b0;  // the Verilator run: small sets only
int cmd_cycle, v_cycle, done_cycle;
int set_gen[PARAM_SETS];

always @(posedge clk) begin
  cycle++;
  if (ar_cmd_valid && ar_cmd_ready) cmd_cycle = cycle;
  if (v_loaded) v_cycle = cycle;
  if (ar_done) done_cycle = cycle;
end

task automatic load_and_check(int set, tset_t s);
  bit ok;
  bit expected;
  load_set_desc(set, s, ok);
  expected = order_ok(s.p, s.z, s.g);
  set_gen[set]++;
  if (ok !== expected) begin
    $error("load of %s into set %0d: ok %0b, expected %0b", s.name, set, ok, expected);
    errors++;
  end else begin
    $display("load %s into set %0d: ok %0b as expected", s.name, set, ok);
  end
endtask

// fill the bank with random V^T, W and s through the cel_mat ports
task automatic expand_bank(tset_t s, int set);
  vec_t flat_v, flat_w, svec;
  cfg = make_cfg(s, set_gen[set]);
  job_set = SET_W'(set);
  // units register the set, so it must be on cfg a cycle before the first command
  @(negedge clk);
  for (int r = 0; r < s.k; r++) begin
    for (int c = 0; c < s.n - s.k; c++) begin
      ref_vt[r][c] = $urandom % s.p;
      flat_v.push_back(ref_vt[r][c]);
    end
  end
  if (s.rsdpg) begin
    for (int r = 0; r < s.m; r++) begin
      for (int c = 0; c < s.n - s.m; c++) begin
        ref_w[r][c] = $urandom % s.z;
        flat_w.push_back(ref_w[r][c]);
      end
    end
  end
  for (int c = 0; c < s.n - s.k; c++) begin
    ref_s[c] = $urandom % s.p;
    svec.push_back(ref_s[c]);
  end
  if (s.rsdpg) begin
    fork
      mat_command(MAT_EXPAND_W);
      drive_mt_fz(flat_w);
    join
  end
  fork
    mat_command(MAT_EXPAND_V);
    drive_mt_fp(flat_v);
  join
  fork
    mat_command(MAT_LOAD_S);
    drive_mt_s(svec);
  join
endtask

// tag commands: miss after an expansion, hit once set, miss on another seed or generation
task automatic check_tag(int set);
  logic [DIGEST_W-1:0] seed;
  seed = {16{$urandom}};
  mat_command(MAT_TAG_CHECK, 1'b0, seed);
  if (mat_tag_hit) begin
    $error("tag hit after an expansion");
    errors++;
  end
  mat_command(MAT_TAG_SET, 1'b0, seed);
  mat_command(MAT_TAG_CHECK, 1'b0, seed);
  if (!mat_tag_hit) begin
    $error("tag miss after MAT_TAG_SET");
    errors++;
  end
  mat_command(MAT_TAG_CHECK, 1'b0, seed ^ 1);
  if (mat_tag_hit) begin
    $error("tag hit on another seed_pk");
    errors++;
  end
  cfg.gen = cfg.gen + 1'b1;
  mat_command(MAT_TAG_CHECK, 1'b0, seed);
  if (mat_tag_hit) begin
    $error("tag hit on another generation");
    errors++;
  end
  cfg.gen = cfg.gen - 1'b1;
endtask

typedef struct {
  bit zero;
  int round;
  vec_t a;  // y or e'
  vec_t b;  // v or u'
} round_t;

int v_buffer = 0;

// chall1 load (optional), then rounds of AR_VERIFY_ZERO and AR_RESPONSE in random order
task automatic run_rounds(tset_t s, int set, int count, bit load_chall1, int zero_pct = 50);
  round_t rounds[$];
  vec_t chall1;
  int commands;
  int target;
  commands = count + (load_chall1 ? 1 : 0);
  if (load_chall1) begin
    chall1 = random_vec(s.t, s.p, 1);
    foreach (chall1[i]) ref_chall1[i] = chall1[i];
  end
  for (int i = 0; i < count; i++) begin
    round_t r;
    r.zero  = ($urandom % 100) < zero_pct;
    r.round = $urandom % s.t;
    if (r.zero) begin
      r.a = random_vec(s.n, s.p);
      r.b = random_vec(nv_of(s), s.z);
      push_s(ref_verify_zero(s, ref_chall1[r.round], r.a, r.b), $sformatf(
             "%s round %0d (zero)", s.name, i));
      push_y(r.a, $sformatf("%s round %0d (zero)", s.name, i));
    end else begin
      r.a = random_vec(nv_of(s), s.z);
      r.b = random_vec(s.n, s.p);
      push_y(ref_response(s, ref_chall1[r.round], r.a, r.b), $sformatf(
             "%s round %0d (response)", s.name, i));
    end
    rounds.push_back(r);
  end
  target = ar_done_count + commands;
  fork
    begin
      if (load_chall1) ar_command(AR_CHALL1_LOAD, set, 0);
      foreach (rounds[i])
      ar_command(rounds[i].zero ? AR_VERIFY_ZERO : AR_RESPONSE, set, rounds[i].round);
    end
    begin
      if (load_chall1) drive_ar_fp(chall1);
      foreach (rounds[i]) if (!rounds[i].zero) drive_ar_fp(rounds[i].b);
    end
    begin
      foreach (rounds[i]) if (!rounds[i].zero) drive_ar_fz(rounds[i].a);
    end
    begin
      foreach (rounds[i]) begin
        if (rounds[i].zero) begin
          drive_ar_y(rounds[i].a);
          fork
            mat_command(MAT_LOAD_V, v_buffer[0]);
            drive_mt_v(rounds[i].b);
          join
          v_buffer++;
        end
      end
    end
  join
  fork
    begin
      while ((ar_done_count < target) || (exp_s_q.size() != 0) || (exp_y_q.size() != 0)) begin
        @(posedge clk);
      end
    end
    begin
      repeat (200000) @(posedge clk);
      $error("%s: time-out, %0d of %0d commands done, %0d s' and %0d y outstanding", s.name,
             ar_done_count - target + commands, commands, exp_s_q.size(), exp_y_q.size());
      errors++;
    end
  join_any
  disable fork;
  if (ar_done_count != target) begin
    $error("%s: %0d done pulses, expected %0d", s.name, ar_done_count - target + commands,
           commands);
    errors++;
  end
  $display("%s: %0d rounds checked", s.name, count);
endtask

// one AR_VERIFY_ZERO with full-rate streams and no backpressure
task automatic measure(tset_t s, int set);
  int saved_gap = gap_pct;
  int saved_ready = ready_pct;
  gap_pct = 0;
  ready_pct = 100;
  full_beats = 1'b1;
  repeat (10) @(posedge clk);
  run_rounds(s, set, 1, 1'b0, 100);
  $display(
      "CYCLES %s LANES=%0d: AR_VERIFY_ZERO %0d cycles from command to done, %0d from v loaded to done",
      s.name, LANES, done_cycle - cmd_cycle, done_cycle - v_cycle);
  gap_pct = saved_gap;
  ready_pct = saved_ready;
  full_beats = 1'b0;
endtask

// ---------------------------------------------------------------------------
// SECDED INJECTION: bit flips in the model memory of half A, lane 0, tile 0
// ---------------------------------------------------------------------------
if (LANES == 4) begin : g_inject
  task automatic flip(int address, int bit_index);
    u_mat.g_half[0].g_lane[0].u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_512.u_macro.mem[address][bit_index] ^= 1'b1;
  endtask
end else begin : g_inject
  task automatic flip(int address, int bit_index);
    u_mat.g_half[0].g_lane[0].u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_256.u_macro.mem[address][bit_index] ^= 1'b1;
  endtask
end

task automatic test_secded(tset_t s, int set);
  int sec_before;
  int fault_before;
  sec_before   = sec_count;
  fault_before = fault_count;
  g_inject.flip(0, 5);
  run_rounds(s, set, 2, 1'b0, 100);
  if (sec_count <= sec_before) begin
    $error("no corrected-error pulse for a single-bit flip");
    errors++;
  end
  if (fault_count != fault_before) begin
    $error("fault raised for a single-bit flip");
    errors++;
  end
  $display("single-bit flip corrected, %0d pulses", sec_count - sec_before);

  // two flips: the fault is raised, the job is aborted and the bank restored
  g_inject.flip(0, 9);
  check_results = 1'b0;
  fork
    begin
      run_rounds(s, set, 1, 1'b0, 100);
    end
    begin
      while (fault_count <= fault_before) @(posedge clk);
    end
  join_any
  disable fork;
  @(negedge clk);
  abort = 1'b1;
  ar_cmd_valid = 1'b0;
  mat_cmd_valid = 1'b0;
  ar_y_valid = 1'b0;
  mt_v_valid = 1'b0;
  ar_fp_valid = 1'b0;
  ar_fz_valid = 1'b0;
  repeat (4) @(negedge clk);
  abort = 1'b0;
  drop_expected();
  check_results = 1'b1;
  if (fault_count == fault_before) begin
    $error("no fault for a double-bit flip");
    errors++;
  end else begin
    $display("double-bit flip raised the fault");
  end
  g_inject.flip(0, 5);
  g_inject.flip(0, 9);
  repeat (20) @(posedge clk);
  run_rounds(s, set, 3, 1'b0);
endtask

// abort as the sequencer does after a fault, and drop what was in flight
task automatic pulse_abort();
  @(negedge clk);
  abort = 1'b1;
  ar_cmd_valid = 1'b0;
  mat_cmd_valid = 1'b0;
  ar_y_valid = 1'b0;
  mt_v_valid = 1'b0;
  ar_fp_valid = 1'b0;
  ar_fz_valid = 1'b0;
  ar_fp1_valid = 1'b0;
  ar_fz1_valid = 1'b0;
  repeat (4) @(negedge clk);
  abort = 1'b0;
  drop_expected();
  repeat (20) @(posedge clk);
endtask

// ---------------------------------------------------------------------------
// UNBUILT COMMANDS: fault, no done, and the unit still works after the abort
// ---------------------------------------------------------------------------
int unbuilt_arith_ops[$] = '{7};

task automatic expect_fault(string what, ref int done_count);
  int fault_before = fault_count;
  int done_before = done_count;
  repeat (30) @(posedge clk);
  if (fault_count == fault_before) begin
    $error("%s: no fault", what);
    errors++;
  end
  if (done_count != done_before) begin
    $error("%s: done pulse for a command that is not built", what);
    errors++;
  end
  $display("%s: fault raised, no done", what);
endtask

task automatic test_unbuilt();
  load_and_check(0, TINY_R);
  expand_bank(TINY_R, 0);
  run_rounds(TINY_R, 0, 2, 1'b1);
  $assertoff(0, u_arith.ArithBuiltOp);
  $assertoff(0, u_mat.MatBuiltOp);
  foreach (unbuilt_arith_ops[i]) begin
    @(negedge clk);
    ar_cmd = '0;
    ar_cmd.op = arith_op_e'(unbuilt_arith_ops[i]);
    ar_cmd_valid = 1'b1;
    do @(posedge clk); while (!ar_cmd_ready);
    @(negedge clk);
    ar_cmd_valid = 1'b0;
    expect_fault($sformatf("arith op %0d", unbuilt_arith_ops[i]), ar_done_count);
    pulse_abort();
  end
  for (int op = 8; op < 16; op++) begin
    @(negedge clk);
    mat_cmd = '0;
    mat_cmd.op = mat_op_e'(op);
    mat_cmd_valid = 1'b1;
    do @(posedge clk); while (!mat_cmd_ready);
    @(negedge clk);
    mat_cmd_valid = 1'b0;
    expect_fault($sformatf("mat op %0d", op), mat_done_count);
    pulse_abort();
  end
  $asserton(0, u_arith.ArithBuiltOp);
  $asserton(0, u_mat.MatBuiltOp);
  run_rounds(TINY_R, 0, 4, 1'b1);
endtask

// ---------------------------------------------------------------------------
// TEST LIST
// ---------------------------------------------------------------------------
// rounds without an injected error or abort raise no fault
task automatic check_no_fault(string what, int fault_before);
  if (fault_count != fault_before) begin
    $error("%s: %0d fault cycles without an injected error", what, fault_count - fault_before);
    errors++;
  end
endtask

task automatic test_basic();
  tset_t sets[4] = '{TINY_R, TINY_G, SMALL_G, SMALL_R};
  int slots[4] = '{0, 1, 1, 0};
  int counts[4] = '{12, 12, 8, 8};
  int fault_before = fault_count;
  load_and_check(1, BAD_G);
  load_and_check(1, UNIT_G);
  load_and_check(0, TINY_R);
  load_and_check(1, TINY_G);
  foreach (sets[i]) begin
    expand_bank(sets[i], slots[i]);
    if (i == 0) check_tag(0);
    run_rounds(sets[i], slots[i], counts[i], 1'b1);
  end
  check_no_fault("basic", fault_before);
endtask

task automatic test_large();
  tset_t sets[2] = '{LARGE_R, LARGE_G};
  int fault_before = fault_count;
  load_and_check(2, LARGE_R);
  foreach (sets[i]) begin
    expand_bank(sets[i], 2);
    run_rounds(sets[i], 2, 4, 1'b1);
    measure(sets[i], 2);
  end
  check_no_fault("large", fault_before);
endtask

task automatic test_edge();
  tset_t sets[3] = '{EDGE_R, EDGE_G, EDGE_G2};
  int fault_before = fault_count;
  load_and_check(3, EDGE_R);
  foreach (sets[i]) begin
    expand_bank(sets[i], 3);
    run_rounds(sets[i], 3, 4, 1'b1);
  end
  check_no_fault("edge", fault_before);
endtask

// ROW PAIRS
// Pass A issues two W rows a cycle at LANES = 16 and one elsewhere. Odd row counts, an abort
// while pass A issues rows and one while it drains must each leave the next rounds exact.
int pair_issues = 0;
always @(posedge clk) begin
  if (u_arith.u_mac.u_pass_a.issue.valid && u_arith.u_mac.u_pass_a.issue.pair) pair_issues++;
end

task automatic abort_pass_a(tset_t s, int set, bit in_drain);
  int fault_before;
  expand_bank(s, set);
  run_rounds(s, set, 1, 1'b1);
  fault_before  = fault_count;
  check_results = 1'b0;
  fork
    run_rounds(s, set, 2, 1'b0);
    begin
      if (in_drain) while (!u_arith.u_mac.u_pass_a.drain_valid_o) @(posedge clk);
      else while (!(u_arith.u_mac.u_pass_a.issue.valid && (u_arith.u_mac.u_pass_a.row_q >= 2))) @(posedge clk);
    end
  join_any
  disable fork;
  pulse_abort();
  check_results = 1'b1;
  if (fault_count != fault_before) begin
    $error("%s: fault raised by an abort of pass A", s.name);
    errors++;
  end
  run_rounds(s, set, 4, 1'b1);
  $display("%s: rounds exact after an abort of pass A %s", s.name, in_drain ? "in its drain" :
           "in its rows");
endtask

task automatic test_row_pairs();
  tset_t sets[3] = '{ODD_G, EDGE_G3, SMALL_G};
  int issues_before;
  int fault_before;
  load_and_check(1, ODD_G);
  load_and_check(3, EDGE_G3);
  load_and_check(2, SMALL_G);
  foreach (sets[i]) begin
    int set;
    set = (i == 0) ? 1 : (i == 1) ? 3 : 2;
    issues_before = pair_issues;
    fault_before = fault_count;
    expand_bank(sets[i], set);
    run_rounds(sets[i], set, 4, 1'b1);
    check_no_fault(sets[i].name, fault_before);
    if ((LANES == 16) != (pair_issues > issues_before)) begin
      $error("%s: %0d row-pair issues at LANES=%0d", sets[i].name, pair_issues - issues_before, LANES);
      errors++;
    end
  end
  abort_pass_a(ODD_G, 1, 1'b0);
  abort_pass_a(ODD_G, 1, 1'b1);
  abort_pass_a(EDGE_G3, 3, 1'b0);
  $display("row pairs: %0d pair issues at LANES=%0d", pair_issues, LANES);
endtask

// Loading one set while another set's rounds run leaves the running set's table intact.
task automatic test_r1();
  int fault_before = fault_count;
  load_and_check(0, TINY_R);
  load_and_check(2, LARGE_R);
  expand_bank(LARGE_R, 2);
  run_rounds(LARGE_R, 2, 1, 1'b1);
  fork
    run_rounds(LARGE_R, 2, 6, 1'b0);
    begin
      repeat (50) @(posedge clk);
      load_and_check(1, TINY_G);
      load_and_check(3, SMALL_G);
    end
  join
  expand_bank(TINY_R, 0);
  run_rounds(TINY_R, 0, 6, 1'b1);
  expand_bank(TINY_G, 1);
  run_rounds(TINY_G, 1, 6, 1'b1);
  check_no_fault("r1", fault_before);
endtask

task automatic test_secded_all();
  tset_t sets[2] = '{TINY_R, TINY_G};
  foreach (sets[i]) begin
    load_and_check(i, sets[i]);
    expand_bank(sets[i], i);
    run_rounds(sets[i], i, 2, 1'b1);
    test_secded(sets[i], i);
  end
endtask

// ---------------------------------------------------------------------------
// RESET STATE
// ---------------------------------------------------------------------------
// Nothing has been corrected or finished yet, so every pulse and result must be low.
task automatic check_quiet(string when);
  if (ar_sec !== 1'b0 || mat_sec !== 1'b0 || ar_fault !== 1'b0 || mat_fault !== 1'b0) begin
    $error("sec or fault output not low %s", when);
    errors++;
  end
  if (ar_done !== 1'b0 || mat_done !== 1'b0 || load_done !== 1'b0 || mat_tag_hit !== 1'b0) begin
    $error("done or tag hit output not low %s", when);
    errors++;
  end
endtask

initial begin
  string test;
  string paths_note;
  string parts[$];
  int seed;
  if (!$value$plusargs("test=%s", test)) test = "basic";
  paths_note = (PATHS > 1) ? $sformatf(" PATHS=%0d", PATHS) : "";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  abort = 1'b0;
  ar_cmd_valid = 1'b0;
  load_valid = 1'b0;
  ar_fp_valid = 1'b0;
  ar_fz_valid = 1'b0;
  ar_fp1_valid = 1'b0;
  ar_fz1_valid = 1'b0;
  ar_y_valid = 1'b0;
  mat_cmd_valid = 1'b0;
  mt_fp_valid = 1'b0;
  mt_fz_valid = 1'b0;
  mt_s_valid = 1'b0;
  mt_v_valid = 1'b0;
  ar_cmd = '0;
  mat_cmd = '0;
  load_set = '0;
  load_desc = '0;
  job_set = '0;
  cfg = make_cfg(TINY_R, 0);
  foreach (set_gen[i]) set_gen[i] = 0;
  repeat (3) @(negedge clk);
  check_quiet("in reset");
  rst_n = 1'b1;
  @(negedge clk);
  check_quiet("after reset");

  // a load and a command wait for the sweep
  @(negedge clk);
  if (load_ready || ar_cmd_ready || mat_cmd_ready) begin
    $error("load or command accepted during the sweep");
    errors++;
  end
  while (!(ar_sweep_done && mat_sweep_done)) @(posedge clk);

  // each test task has one call site, which keeps the Verilator build small
  case (test)
    "all":
    parts = '{
        "basic",
        "large",
        "edge",
        "r1",
        "secded",
        "unbuilt",
        "sign",
        "large_sign",
        "ep_first",
        "row_pairs"
    };
    // the Verilator build runs the small sets only
    "short": begin
      parts = '{"basic", "secded", "unbuilt", "sign", "ep_first"};
      short_run = 1'b1;
    end
    default: parts = '{test};
  endcase
  foreach (parts[i]) begin
    case (parts[i])
      "basic": test_basic();
      "large": test_large();
      "edge": test_edge();
      "r1": test_r1();
      "secded": test_secded_all();
      "unbuilt": test_unbuilt();
      "sign": test_sign();
      "large_sign": test_sign_large();
      "ep_first": test_ep_first();
      "row_pairs": test_row_pairs();
      "pairs": g_two.test_pairs();
      "large_pairs": g_two.test_large_pairs();
      default: begin
        $error("unknown test %s", parts[i]);
        errors++;
      end
    endcase
  end
  repeat (20) @(posedge clk);
  if (errors == 0) $display("PASS tb_arith %s LANES=%0d%s", test, LANES, paths_note);
  else $error("FAIL tb_arith %s LANES=%0d%s: %0d errors", test, LANES, paths_note, errors);
  $finish;
end
