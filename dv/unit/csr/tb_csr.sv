// Register block checks: APB responses, set loads, lifecycle and entropy.
module tb;
  import cel_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic entropy_valid = 1'b0;
  logic entropy_ready;
  logic [31:0] entropy_data;
  logic [7:0] lc_state = LC_PROD;
  logic irq;
  logic alarm;
  logic [SET_W-1:0] job_set = '0;
  logic job_active = 1'b0;
  set_cfg_t cfg;
  logic [PARAM_SETS-1:0] set_loaded;
  logic load_valid;
  logic load_ready = 1'b1;
  logic [SET_W-1:0] load_set;
  set_desc_t load_desc;
  logic load_done = 1'b0;
  logic load_ok = 1'b1;
  logic rng_req_valid = 1'b0;
  logic rng_req_ready;
  rng_req_t rng_req = '0;
  logic rng_keys_valid;
  logic rng_keys_ready = 1'b1;
  bs_beat_t rng_keys;
  logic rng_tree_valid;
  logic rng_tree_ready = 1'b1;
  bs_beat_t rng_tree;
  logic sweep_done = 1'b0;
  logic [cel_csr_pkg::SEC_SOURCES-1:0] sec = '0;
  fault_t fault = '0;
  logic fault_valid = 1'b0;
  logic slot_fault = 1'b0;
  logic lc_change;
  logic zeroize_all;
  logic test_mode;
  logic ring_enable, ring_reset, abort_valid, quiesce;
  logic [AXI_ADDR_W-1:0] ring_base, cpl_base;
  logic [6:0] ring_size;
  logic [RING_IDX_W-1:0] ring_prod, cpl_cons, abort_idx;
  logic [7:0] coal_count;
  logic [15:0] coal_timer;

  int errors = 0;

  cel_csr dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b0),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .entropy_valid_i (entropy_valid),
      .entropy_ready_o (entropy_ready),
      .entropy_data_i  (entropy_data),
      .lc_state_i      (lc_state),
      .irq_o           (irq),
      .alarm_o         (alarm),
      .job_set_i       (job_set),
      .job_active_i    (job_active),
      .cfg_o           (cfg),
      .set_loaded_o    (set_loaded),
      .load_valid_o    (load_valid),
      .load_ready_i    (load_ready),
      .load_set_o      (load_set),
      .load_desc_o     (load_desc),
      .load_done_i     (load_done),
      .load_ok_i       (load_ok),
      .rng_req_valid_i (rng_req_valid),
      .rng_req_ready_o (rng_req_ready),
      .rng_req_i       (rng_req),
      .rng_keys_valid_o(rng_keys_valid),
      .rng_keys_ready_i(rng_keys_ready),
      .rng_keys_o      (rng_keys),
      .rng_tree_valid_o(rng_tree_valid),
      .rng_tree_ready_i(rng_tree_ready),
      .rng_tree_o      (rng_tree),
      .ring_enable_o   (ring_enable),
      .ring_reset_o    (ring_reset),
      .ring_base_o     (ring_base),
      .ring_size_o     (ring_size),
      .ring_prod_o     (ring_prod),
      .cpl_base_o      (cpl_base),
      .cpl_cons_o      (cpl_cons),
      .abort_valid_o   (abort_valid),
      .abort_idx_o     (abort_idx),
      .coal_count_o    (coal_count),
      .coal_timer_o    (coal_timer),
      .ring_cons_i     (7'd5),
      .cpl_prod_i      (7'd3),
      .cpl_irq_i       (1'b0),
      .error_irq_i     (1'b0),
      .ring_stopped_i  (1'b0),
      .bus_stall_i     (1'b0),
      .abandoned_i     (1'b0),
      .bus_bound_o     (),
      .rng_starved_o   (),
      .rng_fault_o     (),
      .engine_idle_i   (1'b1),
      .sweep_done_i    (sweep_done),
      .fault_i         (fault),
      .fault_valid_i   (fault_valid),
      .slot_fault_i    (slot_fault),
      .shake_busy_i    (1'b1),
      .sec_i           (sec),
      .lc_change_o     (lc_change),
      .zeroize_all_o   (zeroize_all),
      .quiesce_o       (quiesce),
      .test_mode_o     (test_mode)
  );

  // ---------------------------------------------------------------------------
  // APB DRIVER
  // ---------------------------------------------------------------------------
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic expect_err = 0);
    logic [31:0] r;
    logic e;
    apb(1'b1, addr, data, 4'hF, r, e);
    if (e !== expect_err) begin
      $error("write %h: pslverr %b, expected %b", addr, e, expect_err);
      errors++;
    end
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input logic expect_err = 0);
    logic e;
    apb(1'b0, addr, '0, 4'h0, data, e);
    if (e !== expect_err) begin
      $error("read %h: pslverr %b, expected %b", addr, e, expect_err);
      errors++;
    end
  endtask

  // One transfer, started right after a clock edge and left with PSEL high
  // right after its completing edge, so the next one can follow at once.
  task automatic apb_op(input logic write, input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                        output int waits);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (!pready && waits < 64);
    rdata = prdata;
    err   = pslverr;
  endtask

  task automatic apb_idle();
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic check(input string what, input longint got, input longint want);
    if (got != want) begin
      $error("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, want, want);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // TABLE BUILD STAND-IN
  // ---------------------------------------------------------------------------
  int build_cycles = 7;
  always @(posedge clk) begin
    load_done <= 1'b0;
    if (load_valid && load_ready) begin
      fork
        begin
          repeat (build_cycles) @(posedge clk);
          load_done <= 1'b1;
        end
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE SIZES FROM THE SPECIFICATION FORMULAS
  // ---------------------------------------------------------------------------
  typedef struct {
    string name;
    int variant, tree, lambda, p, z, g, n, k, m, t, w;
  } set_t;

  function automatic int bitlen(int x);
    int b = 0;
    while (x > 0) begin
      b++;
      x = x / 2;
    end
    return b;
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic void ref_sizes(input set_t s, output int sig, output int pk, output int nodes);
    int lb = (s.lambda == 0) ? 16 : (s.lambda == 1) ? 24 : 32;
    int wp = bitlen(s.p - 1);
    int wz = bitlen(s.z - 1);
    int nv = s.variant ? s.m : s.n;
    int d = bitlen(s.t - 1);
    int y = ceil_div(s.n * wp, 8);
    int v = ceil_div(nv * wz, 8);
    int sb = ceil_div((s.n - s.k) * wp, 8);
    int resp = y + v + 2 * lb;
    nodes = s.tree ? s.w : (((s.t - s.w) * d < s.w) ? (s.t - s.w) * d : s.w);
    sig = 6 * lb + (s.t - s.w) * resp + 3 * lb * nodes;
    pk = 2 * lb + sb;
  endfunction

  task automatic stage(input set_t s, input int budget = 100);
    wr(12'h080, 32'(s.variant | (s.tree << 1) | (s.lambda << 2)));
    wr(12'h084, 32'(s.p));
    wr(12'h088, 32'(s.z));
    wr(12'h08C, 32'(s.g));
    wr(12'h090, 32'(s.n));
    wr(12'h094, 32'(s.k));
    wr(12'h098, 32'(s.m));
    wr(12'h09C, 32'(s.t));
    wr(12'h0A0, 32'(s.w));
    for (int i = 0; i < 7; i++) wr(12'(12'h0A4 + 4 * i), 32'(budget));
  endtask

  task automatic load(input int set, output int result);
    logic [31:0] r;
    wr(12'h0C0, 32'(set));
    do rd(12'h0C4, r); while (r[0]);
    result = int'(r[11:8]);
  endtask

  set_t sets[10] = '{
      '{"tiny-r-t128", 0, 0, 0, 127, 7, 2, 16, 8, 0, 16, 10},
      '{"tiny-g-f128", 1, 1, 0, 509, 127, 16, 16, 8, 6, 16, 10},
      '{"small-r-f192", 0, 1, 1, 127, 7, 2, 24, 12, 0, 20, 12},
      '{"small-g-t192", 1, 0, 1, 509, 127, 16, 24, 12, 10, 21, 13},
      '{"small-r-t256", 0, 0, 2, 127, 7, 2, 32, 16, 0, 24, 15},
      '{"small-g-f256", 1, 1, 2, 509, 127, 16, 32, 16, 12, 24, 15},
      '{"large-r", 0, 0, 2, 1019, 509, 4, 256, 128, 0, 1024, 900},
      '{"large-g", 1, 0, 2, 1019, 509, 4, 256, 128, 128, 1024, 900},
      '{"odd-g-t192", 1, 0, 1, 509, 127, 16, 17, 3, 5, 16, 14},
      '{"odd-r-t128", 0, 0, 0, 1021, 17, 3, 255, 254, 0, 1023, 1}
  };

  // ---------------------------------------------------------------------------
  // ENTROPY HELPERS
  // ---------------------------------------------------------------------------
  // A word is held until taken, through a reset too. With trng_random set the
  // words are scrambled, so that an old word ORed into a new one shows.
  int unsigned trng_next = 32'h03020100;
  logic trng_on = 1'b0;
  logic trng_random = 1'b0;
  int trng_gap = 0;  // idle cycles after each word
  int trng_gap_max = 0;  // when set, a random gap of up to this many cycles
  int trng_wait = 0;
  byte trng_bytes[$];  // taken since the last reset, in order
  int trng_used = 0;

  always @(posedge clk) begin : trng_model
    int gap;
    if (!rst_n) trng_bytes.delete();
    if (entropy_valid && entropy_ready) begin
      for (int b = 0; b < 4; b++) trng_bytes.push_back(entropy_data[8*b+:8]);
      trng_next <= trng_random ? trng_next * 32'd1664525 + 32'd1013904223 :
                                 trng_next + 32'h04040404;
      gap = (trng_gap_max != 0) ? int'($urandom_range(trng_gap_max, 0)) : trng_gap;
      trng_wait <= gap;
      entropy_valid <= trng_on && (gap == 0);
    end else if (trng_wait != 0) begin
      trng_wait <= trng_wait - 1;
    end else begin
      entropy_valid <= entropy_valid || trng_on;
    end
  end
  assign entropy_data = trng_next;

  // random stalls of both byte streams
  logic stream_stall = 1'b0;
  always @(posedge clk) begin
    if (stream_stall) begin
      rng_keys_ready <= ($urandom_range(99, 0) < 60);
      rng_tree_ready <= ($urandom_range(99, 0) < 60);
    end
  end

  // the next bytes taken from the TRNG, in arrival order
  task automatic check_trng(input string what, input byte got[$], input int len);
    check({what, " length"}, got.size(), len);
    foreach (got[i]) begin
      if (trng_used + i >= trng_bytes.size()) begin
        $error("%s: byte %0d was never offered by the TRNG", what, i);
        errors++;
        break;
      end
      check({what, " byte"}, got[i], trng_bytes[trng_used+i]);
    end
    trng_used += got.size();
  endtask

  task automatic check_test(input string what, input byte got[$], input int len, input int first);
    check({what, " length"}, got.size(), len);
    foreach (got[i]) check({what, " byte"}, got[i], byte'(first + i));
  endtask

  task automatic start_job();
    job_active <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic end_job();
    job_active <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic write_test_registers();
    for (int j = 0; j < 16; j++) begin
      wr(12'(12'h100 + 4 * j), {8'(4 * j + 3), 8'(4 * j + 2), 8'(4 * j + 1), 8'(4 * j)});
      wr(12'(12'h140 + 4 * j), {8'(4 * j + 131), 8'(4 * j + 130), 8'(4 * j + 129), 8'(4 * j + 128)
         });
    end
  endtask

  task automatic release_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (pready || entropy_ready) begin
      $error("ready in the first cycle after reset");
      errors++;
    end
  endtask

  task automatic request(input rng_kind_e kind, input rng_dst_e dst, input int len,
                         output byte got[$]);
    bit last_seen = 0;
    got = {};
    @(posedge clk);
    rng_req_valid <= 1'b1;
    rng_req <= '{kind: kind, dst: dst, len: 7'(len)};
    do @(posedge clk); while (!rng_req_ready);
    rng_req_valid <= 1'b0;
    while (!last_seen) begin
      @(posedge clk);
      if (dst == RNG_TO_KEYS && rng_keys_valid && rng_keys_ready) begin
        for (int b = 0; b < rng_keys.nbytes; b++) got.push_back(rng_keys.data[8*b+:8]);
        last_seen = rng_keys.last;
      end
      if (dst == RNG_TO_TREE && rng_tree_valid && rng_tree_ready) begin
        for (int b = 0; b < rng_tree.nbytes; b++) got.push_back(rng_tree.data[8*b+:8]);
        last_seen = rng_tree.last;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // REGISTERS, LOADS, LIFECYCLE AND ENTROPY
  // ---------------------------------------------------------------------------
  task automatic run_regs();
    logic [31:0] r;
    int result, sig, pk, nodes;
    byte got[$];

    repeat (3) @(posedge clk);
    if (abort_valid !== 1'b0 || ring_reset !== 1'b0) begin
      $error("abort or ring reset requested in reset");
      errors++;
    end
    release_reset();

    // identity, unmapped, strobes
    rd(12'h000, r);
    check("ID", r, 32'h43454C31);
    rd(12'h004, r);
    check("HWCFG", r, {9'b0, 2'd1, 3'd4, 4'd4, 6'd16, 3'd2, 5'd8});
    rd(12'h03C, r, 1'b1);
    rd(12'hFFC, r, 1'b1);
    wr(12'h07C, 32'h1, 1'b1);
    begin
      logic e;
      apb(1'b1, 12'h048, 32'h55, 4'h3, r, e);
      check("pstrb error", e, 1);
      rd(12'h048, r);
      check("COAL_COUNT untouched", r, 0);
    end
    wr(12'h010, 32'hFFFF_FFFF);
    wr(12'h014, 32'h0000_01AB);
    check("ring_base_o", ring_base, 40'hAB_FFFF_FFC0);
    rd(12'h038, r);
    check("RUNNING idle", r, 0);

    // loads before the sweep has finished
    stage(sets[0]);
    load(0, result);
    check("NOT_READY", result, 4);
    rd(12'h0C4, r);
    check("IRQ-less status loaded", r[19:16], 0);
    sweep_done <= 1'b1;

    // every test set into the four slots, twice around
    for (int i = 0; i < 10; i++) begin
      stage(sets[i]);
      load(i % 4, result);
      check({sets[i].name, " result"}, result, 0);
      ref_sizes(sets[i], sig, pk, nodes);
      wr(12'h0C8, 32'(i % 4));
      rd(12'h0D0, r);
      check({sets[i].name, " sig_bytes"}, r, sig);
      rd(12'h0D4, r);
      check({sets[i].name, " pk_bytes"}, r, pk);
      rd(12'h0CC, r);
      check({sets[i].name, " gen"}, r, i / 4 + 1);
      job_set <= SET_W'(i % 4);
      repeat (2) @(posedge clk);
      check({sets[i].name, " cfg nodes_max"}, cfg.nodes_max, nodes);
      check({sets[i].name, " cfg sig"}, cfg.sig_bytes, sig);
      check({sets[i].name, " cfg width_p"}, cfg.width_p, bitlen(sets[i].p - 1));
      check({sets[i].name, " cfg depth"}, cfg.depth, bitlen(sets[i].t - 1));
      check({sets[i].name, " cfg n"}, cfg.desc.n, sets[i].n);
    end
    check("all loaded", set_loaded, 4'hF);
    rd(12'h040, r);
    check("LOAD_DONE", r[3], 1);

    // range failures change nothing
    begin
      set_t bad;
      bad   = sets[1];
      bad.t = 3;  // fast tree needs four
      stage(bad);
      load(1, result);
      check("RANGE fast t", result, 2);
      bad   = sets[0];
      bad.z = 11;  // does not divide 126
      stage(bad);
      load(1, result);
      check("RANGE z", result, 2);
      bad   = sets[0];
      bad.w = bad.t;
      stage(bad);
      load(1, result);
      check("RANGE w", result, 2);
      stage(sets[0], 0);
      load(1, result);
      check("RANGE budget", result, 2);
      wr(12'h0C8, 32'h1);
      rd(12'h0CC, r);
      check("gen kept after RANGE", r, 3);
      check("still loaded", set_loaded, 4'hF);
    end

    // a running job holds its set
    job_set <= 2'd2;
    job_active <= 1'b1;
    stage(sets[0]);
    load(2, result);
    check("SET_BUSY", result, 1);
    job_active <= 1'b0;

    // ORDER leaves the set not loaded with a new generation
    load_ok <= 1'b0;
    load(3, result);
    check("ORDER", result, 3);
    check("ORDER not loaded", set_loaded, 4'h7);
    wr(12'h0C8, 32'h3);
    rd(12'h0CC, r);
    check("gen after ORDER", r, 3);
    load_ok <= 1'b1;

    // PS_LOAD while busy
    build_cycles = 60;
    wr(12'h0C0, 32'h3);
    wr(12'h0C0, 32'h3, 1'b1);
    do rd(12'h0C4, r); while (r[0]);
    build_cycles = 7;

    // test registers and lifecycle
    wr(12'h100, 32'h1, 1'b1);
    lc_state <= LC_TEST;
    @(posedge clk);
    @(posedge clk);
    rd(12'h050, r);
    check("LC_CHANGE", r, 8'h40);
    check("alarm", alarm, 1);
    wr(12'h050, 32'hFF);
    check("alarm cleared", alarm, 0);
    write_test_registers();
    rd(12'h100, r);
    check("TEST_SEED reads zero", r, 0);
    rd(12'h054, r);
    check("LC_STATE", r, 8'hA5);

    // TRNG bytes in arrival order, low byte first
    trng_on <= 1'b1;
    repeat (40) @(posedge clk);
    job_active <= 1'b1;
    repeat (2) @(posedge clk);
    request(RNG_SEED_SK, RNG_TO_KEYS, 32, got);
    check("trng length", got.size(), 32);
    foreach (got[i]) check("trng byte", got[i], byte'(i));
    request(RNG_SALT, RNG_TO_TREE, 6, got);
    foreach (got[i]) check("trng salt byte", got[i], byte'(32 + i));
    request(RNG_SEED, RNG_TO_TREE, 10, got);
    foreach (got[i]) check("trng seed byte", got[i], byte'(38 + i));
    job_active <= 1'b0;
    repeat (2) @(posedge clk);

    // test seeds latched at job start
    wr(12'h008, 32'h8);
    job_active <= 1'b1;
    repeat (2) @(posedge clk);
    check("test_mode", test_mode, 1);
    request(RNG_SEED, RNG_TO_TREE, 24, got);
    foreach (got[i]) check("test seed byte", got[i], byte'(i));
    rng_tree_ready <= 1'b0;
    fork
      begin
        repeat (5) @(posedge clk);
        rng_tree_ready <= 1'b1;
      end
    join_none
    request(RNG_SALT, RNG_TO_TREE, 48, got);
    foreach (got[i]) check("test salt byte", got[i], byte'(128 + i));
    job_active <= 1'b0;

    // a change back to PROD clears the test source and zeroizes
    fork
      begin
        @(posedge lc_change);
        @(negedge clk);
        check("zeroize with lc_change", zeroize_all, 1);
      end
    join_none
    lc_state <= 8'h00;
    repeat (3) @(posedge clk);
    rd(12'h050, r);
    check("LC_CHANGE and LC_INVALID", r, 8'hC0);
    check("test_mode off", test_mode, 0);

    // counters
    wr(12'h070, 32'h3);
    repeat (10) @(posedge clk);
    rd(12'h060, r);
    if (r < 10 || r > 20) begin
      $error("CYCLES_LO %0d", r);
      errors++;
    end

    // corrected errors: every source counts, several in one cycle too
    wr(12'h058, 32'h0);
    rd(12'h058, r);
    check("CORR_COUNT cleared", r, 0);
    @(negedge clk);
    sec = '1;
    @(negedge clk);
    sec = 5'b00101;
    @(negedge clk);
    sec = 5'b10000;
    @(negedge clk);
    sec = '0;
    rd(12'h058, r);
    check("CORR_COUNT", r, cel_csr_pkg::SEC_SOURCES + 3);

    // a key slot fault outside a job zeroizes every slot, and any fault sets
    // its cause; another fault outside a job or one inside a job does not
    // zeroize
    wr(12'h050, 32'hFF);
    fork
      begin
        @(posedge clk);
        @(negedge clk);
        check("zeroize after a key slot fault outside a job", zeroize_all, 1);
      end
    join_none
    @(negedge clk);
    fault = '0;
    fault.sram_ded = 1'b1;
    fault_valid = 1'b1;
    slot_fault = 1'b1;
    @(negedge clk);
    fault_valid = 1'b0;
    slot_fault = 1'b0;
    rd(12'h050, r);
    check("SRAM_DED outside a job", r, 8'h02);
    wr(12'h050, 32'hFF);
    @(negedge clk);
    fault_valid = 1'b1;
    @(negedge clk);
    fault_valid = 1'b0;
    @(negedge clk);
    check("no zeroize for another fault outside a job", zeroize_all, 0);
    rd(12'h050, r);
    check("SRAM_DED of another fault outside a job", r, 8'h02);
    wr(12'h050, 32'hFF);
    job_active <= 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    fault_valid = 1'b1;
    @(negedge clk);
    fault_valid = 1'b0;
    @(negedge clk);
    check("no zeroize for a fault in a job", zeroize_all, 0);
    rd(12'h050, r);
    check("SRAM_DED in a job", r, 8'h02);
    job_active <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // SEED SOURCE LATCHED AT JOB START
  // ---------------------------------------------------------------------------
  task automatic run_seed_latch();
    byte got[$];
    int buffered;

    lc_state <= LC_TEST;
    release_reset();
    write_test_registers();
    trng_random = 1'b1;
    trng_gap = 2;

    // earlier traffic leaves old words in the buffer storage
    trng_on <= 1'b1;
    start_job();
    request(RNG_SEED, RNG_TO_TREE, 40, got);
    check_trng("earlier job", got, 40);
    trng_on <= 1'b0;
    repeat (10) @(posedge clk);
    buffered = trng_bytes.size() - trng_used;
    if (buffered != 0) begin
      request(RNG_SEED, RNG_TO_TREE, buffered, got);
      check_trng("buffer drain", got, buffered);
    end
    end_job();

    // TRNG silent at job start, TEST_SEEDS set while the seed request waits
    start_job();
    check("test_mode at a TRNG job start", test_mode, 0);
    fork
      request(RNG_SEED_SK, RNG_TO_KEYS, 32, got);
      begin
        repeat (200) @(posedge clk);
        wr(12'h008, 32'h8);
        repeat (20) @(posedge clk);
        check("test_mode after the CTRL write", test_mode, 0);
        check("no seed beat without entropy", rng_keys_valid, 0);
        trng_on <= 1'b1;
      end
    join
    check_trng("seed after the CTRL write", got, 32);
    request(RNG_SALT, RNG_TO_TREE, 32, got);
    check_trng("salt requested after the CTRL write", got, 32);
    end_job();

    // test source at job start, TEST_SEEDS cleared within the job
    trng_on <= 1'b0;
    start_job();
    check("test_mode at a test job start", test_mode, 1);
    request(RNG_SEED_SK, RNG_TO_KEYS, 32, got);
    check_test("test seed", got, 32, 0);
    wr(12'h008, 32'h0);
    check("test_mode after clearing TEST_SEEDS", test_mode, 1);
    request(RNG_SEED, RNG_TO_TREE, 16, got);
    check_test("test seed after the CTRL write", got, 16, 0);
    request(RNG_SALT, RNG_TO_TREE, 32, got);
    check_test("test salt after the CTRL write", got, 32, 128);
    end_job();

    // the next job takes the new value, and the test job read no TRNG word
    trng_on <= 1'b1;
    start_job();
    check("test_mode in the next job", test_mode, 0);
    request(RNG_SALT, RNG_TO_TREE, 20, got);
    check_trng("next job", got, 20);
    end_job();

    // a write whose PREADY falls in the job's first cycle applies to the job
    fork
      wr(12'h008, 32'h8);
      begin
        @(posedge clk iff (psel && penable && !pready));
        job_active <= 1'b1;
      end
    join
    repeat (2) @(posedge clk);
    check("test_mode, write ready in the first job cycle", test_mode, 1);
    end_job();

    // one whose PREADY comes a cycle later applies from the next job
    fork
      wr(12'h008, 32'h0);
      begin
        @(posedge clk iff (psel && !penable));
        job_active <= 1'b1;
      end
    join
    repeat (2) @(posedge clk);
    check("test_mode, write ready in the second job cycle", test_mode, 1);
    request(RNG_SEED, RNG_TO_TREE, 8, got);
    check_test("test seed, write ready in the second job cycle", got, 8, 0);
    end_job();
    start_job();
    check("test_mode in the job after", test_mode, 0);
    end_job();
  endtask

  // ---------------------------------------------------------------------------
  // RESET WITH WORDS BUFFERED
  // ---------------------------------------------------------------------------
  task automatic run_entropy_reset();
    byte got[$];

    release_reset();
    trng_random = 1'b1;
    trng_on <= 1'b1;
    start_job();
    request(RNG_SEED, RNG_TO_TREE, 24, got);
    check_trng("before the reset", got, 24);

    // buffer full, a request stalled on its output beat
    repeat (40) @(posedge clk);
    check("buffer full before the reset", entropy_ready, 0);
    rng_keys_ready <= 1'b0;
    rng_req_valid <= 1'b1;
    rng_req <= '{kind: RNG_SEED_SK, dst: RNG_TO_KEYS, len: 7'd48};
    do @(posedge clk); while (!rng_req_ready);
    rng_req_valid <= 1'b0;
    repeat (10) @(posedge clk);
    check("beat stalled before the reset", rng_keys_valid, 1);

    // reset in mid-traffic, with the TRNG offering a word throughout
    @(negedge clk);
    rst_n = 1'b0;
    job_active <= 1'b0;
    rng_keys_ready <= 1'b1;
    repeat (2) @(posedge clk);
    check("entropy_ready in reset", entropy_ready, 0);
    check("keys beat in reset", rng_keys_valid, 0);
    check("tree beat in reset", rng_tree_valid, 0);
    trng_used = 0;
    trng_gap  = 3;
    release_reset();
    check("TRNG word offered in the first cycle", entropy_valid, 1);

    // only words taken after the reset, with the TRNG slower than the requests
    start_job();
    request(RNG_SEED, RNG_TO_TREE, 16, got);
    check_trng("seed after the reset", got, 16);
    request(RNG_SALT, RNG_TO_TREE, 32, got);
    check_trng("salt after the reset", got, 32);
    request(RNG_SEED_SK, RNG_TO_KEYS, 32, got);
    check_trng("secret seed after the reset", got, 32);
    end_job();
  endtask

  // ---------------------------------------------------------------------------
  // BACK-TO-BACK APB ACCESSES
  // ---------------------------------------------------------------------------
  // Read-write registers and their implemented bits, from the register table
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[] = '{
      '{12'h008, 32'h0000_000B},
      '{12'h010, 32'hFFFF_FFC0},
      '{12'h014, 32'h0000_00FF},
      '{12'h018, 32'h0000_007F},
      '{12'h01C, 32'h0000_007F},
      '{12'h024, 32'hFFFF_FFF0},
      '{12'h028, 32'h0000_00FF},
      '{12'h030, 32'h0000_007F},
      '{12'h044, 32'h0000_000F},
      '{12'h048, 32'h0000_00FF},
      '{12'h04C, 32'h0000_FFFF},
      '{12'h080, 32'h0000_000F},
      '{12'h084, 32'h0000_03FF},
      '{12'h088, 32'h0000_03FF},
      '{12'h08C, 32'h0000_03FF},
      '{12'h090, 32'h0000_01FF},
      '{12'h094, 32'h0000_01FF},
      '{12'h098, 32'h0000_01FF},
      '{12'h09C, 32'h0000_07FF},
      '{12'h0A0, 32'h0000_07FF},
      '{12'h0A4, 32'h0000_FFFF},
      '{12'h0A8, 32'h0000_FFFF},
      '{12'h0AC, 32'h0000_FFFF},
      '{12'h0B0, 32'h0000_FFFF},
      '{12'h0B4, 32'h0000_FFFF},
      '{12'h0B8, 32'h0000_FFFF},
      '{12'h0BC, 32'h0000_FFFF},
      '{12'h0C8, 32'h0000_0003},
      '{12'h184, 32'h0000_001F}
  };

  logic [11:0] unmapped_addrs[] = '{
      12'h03C,
      12'h05C,
      12'h07C,
      12'h0D8,
      12'h0FC,
      12'h18C,
      12'h200,
      12'hFFC
  };

  typedef enum int {
    OP_WRITE,
    OP_READ,
    OP_READ_ID,
    OP_UNMAPPED,
    OP_BAD_STROBE,
    OP_TEST_PAGE
  } op_kind_e;

  task automatic run_apb_b2b();
    logic [31:0] shadow[];
    logic [31:0] r;
    logic e;
    int waits;
    int transfers = 0;
    int back_to_back = 0;
    bit held = 1'b0;  // PSEL left high by the last transfer

    release_reset();
    shadow = new[rw_regs.size()];
    foreach (shadow[i]) shadow[i] = '0;

    // directed: write then read of one register with no idle cycle
    @(posedge clk);
    apb_op(1'b1, 12'h048, 32'h0000_0155, 4'hF, r, e, waits);
    check("b2b write error", e, 0);
    check("b2b write wait states", waits, 2);
    apb_op(1'b0, 12'h048, 32'h0, 4'h0, r, e, waits);
    check("b2b read after write", r, 32'h55);
    check("b2b read wait states", waits, 2);
    apb_op(1'b1, 12'h048, 32'h0000_00AA, 4'h7, r, e, waits);
    check("b2b strobe error", e, 1);
    apb_op(1'b0, 12'h03C, 32'h0, 4'h0, r, e, waits);
    check("b2b unmapped error", e, 1);
    check("b2b unmapped data", r, 0);
    apb_op(1'b0, 12'h048, 32'h0, 4'h0, r, e, waits);
    check("b2b read after rejected write", r, 32'h55);
    check("b2b error cleared", e, 0);
    apb_op(1'b1, 12'h048, 32'h0, 4'hF, r, e, waits);
    apb_idle();
    shadow[9] = '0;

    // random mix, back to back or with short gaps, against the register table
    for (int n = 0; n < 2000; n++) begin
      op_kind_e kind;
      int pick;
      int i;
      logic [31:0] data;
      logic [11:0] addr;
      logic [31:0] want;
      logic want_err;
      logic write;
      logic [3:0] strb;

      pick = $urandom_range(99, 0);
      kind = pick < 45 ? OP_WRITE : pick < 80 ? OP_READ : pick < 85 ? OP_READ_ID :
             pick < 90 ? OP_UNMAPPED : pick < 95 ? OP_BAD_STROBE : OP_TEST_PAGE;
      i = $urandom_range(rw_regs.size() - 1, 0);
      data = $urandom;
      want = '0;
      want_err = 1'b0;
      strb = 4'hF;
      write = 1'b0;
      addr = rw_regs[i].addr;
      unique case (kind)
        OP_WRITE: write = 1'b1;
        OP_READ:  want = shadow[i];
        OP_READ_ID: begin
          addr = 12'h000;
          want = 32'h43454C31;
        end
        OP_UNMAPPED: begin
          addr = unmapped_addrs[$urandom_range(unmapped_addrs.size()-1, 0)];
          write = $urandom_range(1, 0);
          want_err = 1'b1;
        end
        OP_BAD_STROBE: begin
          write = 1'b1;
          strb = 4'($urandom_range(14, 0));
          want_err = 1'b1;
        end
        OP_TEST_PAGE: begin
          // the lifecycle is PROD: writes fail, reads return zero
          addr = 12'(12'h100 + 4 * $urandom_range(31, 0));
          write = $urandom_range(1, 0);
          want_err = write;
        end
        default:  ;
      endcase

      if (held) back_to_back++;
      else @(posedge clk);
      apb_op(write, addr, data, strb, r, e, waits);
      transfers++;
      check($sformatf("transfer %0d wait states", n), waits, 2);
      check($sformatf("transfer %0d pslverr at %h", n, addr), e, want_err);
      if (!write) check($sformatf("transfer %0d read of %h", n, addr), r, want);
      if (kind == OP_WRITE) shadow[i] = data & rw_regs[i].mask;

      // the next transfer follows at once in about two cases out of three
      held = ($urandom_range(2, 0) != 0);
      if (!held) begin
        apb_idle();
        repeat ($urandom_range(2, 0)) @(posedge clk);
      end
    end
    apb_idle();

    // every register read back once more
    foreach (rw_regs[i]) begin
      rd(rw_regs[i].addr, r);
      check($sformatf("final %h", rw_regs[i].addr), r, shadow[i]);
    end
    if (back_to_back < transfers / 2) begin
      $error("only %0d of %0d transfers were back to back", back_to_back, transfers);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // ACCESS IN THE FIRST CYCLE AFTER RESET
  // ---------------------------------------------------------------------------
  task automatic run_apb_first_cycle();
    logic [31:0] r;
    logic e;
    int waits;

    // setup phase in the first cycle after reset, lifecycle TEST throughout
    lc_state <= LC_TEST;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    apb_op(1'b1, 12'h100, 32'h0302_0100, 4'hF, r, e, waits);
    check("first-cycle TEST_SEED write error", e, 0);
    check("first-cycle wait states", waits, 2);
    apb_op(1'b0, 12'h054, 32'h0, 4'h0, r, e, waits);
    check("LC_STATE right after reset", r, 8'hA5);
    apb_op(1'b0, 12'h00C, 32'h0, 4'h0, r, e, waits);
    check("STATUS.LC_TEST right after reset", r[4], 1);
    apb_idle();
    rd(12'h050, r);
    check("no alarm for a TEST start", r, 0);

    // a second reset with a read set up in its first cycle
    @(negedge clk);
    rst_n = 1'b0;
    lc_state <= LC_PROD;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    apb_op(1'b0, 12'h000, 32'h0, 4'h0, r, e, waits);
    check("first-cycle read", r, 32'h43454C31);
    check("first-cycle read error", e, 0);
    check("first-cycle read wait states", waits, 2);
    apb_idle();

    // a setup phase already in reset: its access phase is still answered
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    psel   <= 1'b1;
    pwrite <= 1'b1;
    paddr  <= 12'h048;
    pwdata <= 32'h0000_0033;
    pstrb  <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    rst_n   <= 1'b1;
    @(posedge clk);
    if (pready) begin
      $error("ready in the first cycle after reset");
      errors++;
    end
    waits = 1;
    while (!pready && waits < 8) begin
      @(posedge clk);
      waits++;
    end
    check("write set up in reset answered", pready, 1);
    check("write set up in reset error", pslverr, 0);
    apb_idle();
    rd(12'h048, r);
    check("write set up in reset applied", r, 32'h33);
  endtask

  // ---------------------------------------------------------------------------
  // ENTROPY WITH RANDOM GAPS AND STALLS
  // ---------------------------------------------------------------------------
  task automatic run_entropy_stress();
    byte got[$];
    int buffered;
    int taken_words = 0;

    release_reset();
    trng_random  = 1'b1;
    trng_gap_max = 6;
    trng_on <= 1'b1;
    stream_stall <= 1'b1;
    start_job();

    for (int n = 0; n < 120; n++) begin
      int len;
      int kind;
      len  = $urandom_range(64, 1);
      kind = $urandom_range(2, 0);
      // fast or slow TRNG, and idle spells that let the buffer fill
      if (n % 40 == 0) trng_gap_max = (n == 40) ? 0 : 6;
      if ($urandom_range(3, 0) == 0) repeat ($urandom_range(80, 1)) @(posedge clk);
      unique case (kind)
        0: begin
          request(RNG_SEED_SK, RNG_TO_KEYS, len, got);
          check_trng($sformatf("request %0d to keys", n), got, len);
        end
        1: begin
          request(RNG_SEED, RNG_TO_TREE, len, got);
          check_trng($sformatf("request %0d seed", n), got, len);
        end
        default: begin
          request(RNG_SALT, RNG_TO_TREE, len, got);
          check_trng($sformatf("request %0d salt", n), got, len);
        end
      endcase
    end

    // what is left is exactly what the buffer holds, and all of it comes out
    trng_on <= 1'b0;
    repeat (20) @(posedge clk);
    buffered = trng_bytes.size() - trng_used;
    if (buffered > 4 * 17) begin
      $error("%0d TRNG bytes taken beyond the buffer and its input stage", buffered);
      errors++;
    end
    while (buffered > 0) begin
      int len;
      len = (buffered > 64) ? 64 : buffered;
      request(RNG_SEED, RNG_TO_TREE, len, got);
      check_trng("buffer drain", got, len);
      buffered -= len;
    end
    taken_words = trng_bytes.size() / 4;
    check("every TRNG byte passed on", trng_used, trng_bytes.size());
    repeat (4) @(posedge clk);
    check("ready with the buffer empty", entropy_ready, 1);
    if (taken_words < 600) begin
      $error("only %0d TRNG words taken", taken_words);
      errors++;
    end
    stream_stall <= 1'b0;
    end_job();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "regs";
    case (name)
      "regs": run_regs();
      "seed_latch": run_seed_latch();
      "entropy_reset": run_entropy_reset();
      "apb_b2b": run_apb_b2b();
      "apb_first_cycle": run_apb_first_cycle();
      "entropy_stress": run_entropy_stress();
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase

    if (errors == 0) $display("PASS tb_csr %s", name);
    else $fatal(1, "FAIL tb_csr %s: %0d errors", name, errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL tb_csr: time-out");
  end
  // ---------------------------------------------------------------------------
  // PROGRESS WATCHDOG
  // ---------------------------------------------------------------------------
  // A hang fails the run: no APB transfer completes for this many cycles.
  localparam int unsigned IDLE_LIMIT = 200_000;
  int unsigned idle_cycles = 0;
  always @(posedge clk) begin
    if (psel && penable && pready) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles > IDLE_LIMIT)
        $fatal(1, "watchdog: no APB transfer for %0d cycles", IDLE_LIMIT);
    end
  end

endmodule
