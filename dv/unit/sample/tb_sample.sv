// Unit testbench of cel_sample against the reference sampling rules.
module tb_sample;
  import cel_pkg::*;
  import sample_ref_pkg::byte_q_t;
  import sample_ref_pkg::int_q_t;

  localparam int FIFOS = 3;  // P, Z, C
  localparam int PORTS = 4;  // fp_arith, fp_mat, fz_arith, fz_mat
  localparam int FIFO_P = 0;
  localparam int FIFO_Z = 1;
  localparam int FIFO_C = 2;
  localparam int PHASE_LIMIT = 400000;  // cycles

  // ---------------------------------------------------------------------------
  // SAMPLED OBJECTS
  // ---------------------------------------------------------------------------
  class sample_obj;
    int id;
    sample_op_e op;
    sample_dst_e dst;
    int count;
    int budget;
    byte_q_t data;
    bit fault;
    int_q_t elems;
    bit [MAX_T-1:0] chall2;
    int t;
    int w;
    int received;
    bit measure;
    bit early_last;  // stream marks last on its first beat
    sample_obj after;  // its bytes follow this object's in one squeeze output
    bit sent;
    longint first_cycle;
    longint last_cycle;
    int window_elems;
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic abort = 1'b0;
  set_cfg_t cfg;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  sample_cmd_t cmd;
  logic done;
  logic fifo_valid[FIFOS];
  logic fifo_ready[FIFOS];
  bs_beat_t fifo_beat[FIFOS];
  logic out_valid[PORTS];
  logic out_ready[PORTS];
  es_beat_t out_beat[PORTS];
  logic [MAX_T-1:0] chall2;
  logic fault;
  logic parity_fault;

  always #5 clk = ~clk;

  cel_sample u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .abort_i         (abort),
      .cfg_i           (cfg),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .done_o          (done),
      .fifo_p_valid_i  (fifo_valid[FIFO_P]),
      .fifo_p_ready_o  (fifo_ready[FIFO_P]),
      .fifo_p_i        (fifo_beat[FIFO_P]),
      .fifo_z_valid_i  (fifo_valid[FIFO_Z]),
      .fifo_z_ready_o  (fifo_ready[FIFO_Z]),
      .fifo_z_i        (fifo_beat[FIFO_Z]),
      .fifo_c_valid_i  (fifo_valid[FIFO_C]),
      .fifo_c_ready_o  (fifo_ready[FIFO_C]),
      .fifo_c_i        (fifo_beat[FIFO_C]),
      .fp_arith_valid_o(out_valid[0]),
      .fp_arith_ready_i(out_ready[0]),
      .fp_arith_o      (out_beat[0]),
      .fp_mat_valid_o  (out_valid[1]),
      .fp_mat_ready_i  (out_ready[1]),
      .fp_mat_o        (out_beat[1]),
      .fz_arith_valid_o(out_valid[2]),
      .fz_arith_ready_i(out_ready[2]),
      .fz_arith_o      (out_beat[2]),
      .fz_mat_valid_o  (out_valid[3]),
      .fz_mat_ready_i  (out_ready[3]),
      .fz_mat_o        (out_beat[3]),
      .chall2_o        (chall2),
      .fault_o         (fault),
      .parity_fault_o  (parity_fault)
  );

  // ---------------------------------------------------------------------------
  // TESTBENCH STATE
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int errors = 0;
  int next_id = 0;

  sample_obj cmd_q[$];  // commands not yet issued
  sample_obj feed_q[FIFOS][$];  // byte streams not yet sent
  sample_obj feed_cur[FIFOS];
  int feed_offset[FIFOS];
  sample_obj expect_q[PORTS][$];  // element vectors still due per port

  int accepted_cmds = 0;  // taken by the DUT and expected to complete
  int done_count = 0;
  int elem_cmds_done = 0;  // element commands whose last beat arrived
  int other_cmds_taken = 0;  // chall2 and zero-count commands taken
  bit fault_expected = 0;

  // arithmetic-side pairing of F_p and F_z elements
  bit paired = 0;
  int pair_n = 0;  // elements of e' and of u' in one round
  int port_elems[PORTS] = '{0, 0, 0, 0};

  // knobs of the running phase, in percent
  int feed_gap = 0;
  int cmd_gap = 0;
  int stall = 0;

  bit [MAX_T-1:0] chall2_expected;
  bit chall2_check = 0;


  initial begin
    for (int f = 0; f < FIFOS; f++) begin
      fifo_valid[f] = 1'b0;
      fifo_beat[f]  = '0;
      feed_cur[f]   = null;
    end
    for (int p = 0; p < PORTS; p++) out_ready[p] = 1'b0;
    cmd = '0;
    cfg = '0;
  end

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int fifo_of(sample_op_e op);
    if (op == SMP_FZ) return FIFO_Z;
    if (op == SMP_CHALL2) return FIFO_C;
    return FIFO_P;
  endfunction

  function automatic int port_of(sample_op_e op, sample_dst_e dst);
    return ((op == SMP_FZ) ? 2 : 0) + ((dst == SDST_MAT) ? 1 : 0);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS AND MONITORS
  // ---------------------------------------------------------------------------
  sample_obj taken;
  bs_beat_t beat;
  int left;

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_ni || abort) begin
      cmd_valid <= 1'b0;
      for (int f = 0; f < FIFOS; f++) fifo_valid[f] <= 1'b0;
    end else begin
      // command port
      if (cmd_valid && cmd_ready) begin
        taken = cmd_q.pop_front();
        if (!taken.fault) accepted_cmds++;
        if (taken.op == SMP_CHALL2 || taken.count == 0) other_cmds_taken++;
      end
      if (!cmd_valid || cmd_ready) begin
        if (cmd_q.size() != 0 && !chance(cmd_gap)) begin
          cmd_valid <= 1'b1;
          cmd.op <= cmd_q[0].op;
          cmd.dst <= cmd_q[0].dst;
          cmd.count <= 15'(cmd_q[0].count);
          cmd.budget <= 16'(cmd_q[0].budget);
        end else begin
          cmd_valid <= 1'b0;
        end
      end

      // byte streams
      for (int f = 0; f < FIFOS; f++) begin
        if (fifo_valid[f] && fifo_ready[f]) begin
          feed_offset[f] += fifo_beat[f].nbytes;
          if (feed_offset[f] == feed_cur[f].budget) begin
            feed_cur[f].sent = 1'b1;
            feed_cur[f] = null;
          end
        end
        if (!fifo_valid[f] || fifo_ready[f]) begin
          if (feed_cur[f] == null && feed_q[f].size() != 0 &&
              (feed_q[f][0].after == null || feed_q[f][0].after.sent)) begin
            feed_cur[f] = feed_q[f].pop_front();
            feed_offset[f] = 0;
          end
          if (feed_cur[f] != null && !chance(feed_gap)) begin
            left = feed_cur[f].budget - feed_offset[f];
            beat.nbytes = (left >= 8) ? 4'd8 : 4'(left);
            beat.data = {$urandom, $urandom};  // unused bytes carry noise
            for (int b = 0; b < int'(beat.nbytes); b++) begin
              beat.data[8*b+:8] = feed_cur[f].data[feed_offset[f]+b];
            end
            beat.last = (left <= 8) || (feed_cur[f].early_last && feed_offset[f] == 0);
            fifo_valid[f] <= 1'b1;
            fifo_beat[f]  <= beat;
          end else begin
            fifo_valid[f] <= 1'b0;
          end
        end
      end
    end

    // element ports
    for (int p = 0; p < PORTS; p++) begin
      if (rst_ni && out_valid[p] && out_ready[p] && !abort) begin
        check_beat(p, out_beat[p]);
        port_elems[p] += int'(out_beat[p].count);
      end
      out_ready[p] <= !chance(stall);
    end
    // The arithmetic unit takes e' of a round whole once u' of the previous round is complete,
    // and takes u'[j] only after e'[j].
    if (paired) begin
      out_ready[0] <= (port_elems[0] < port_elems[2]);
      out_ready[2] <= (port_elems[2] < pair_n * (port_elems[0] / pair_n + 1));
    end

    // done and fault
    if (rst_ni && !abort && done) begin
      done_count++;
      if (done_count > elem_cmds_done + other_cmds_taken) begin
        fail($sformatf("done %0d before the work of as many commands was delivered", done_count));
      end
    end
    if (rst_ni && !abort && fault && !fault_expected) fail("fault_o without a budget overrun");
    if (rst_ni && parity_fault) fail("parity_fault_o without an upset");

    // abort and reset rules
    if (abort || !rst_ni) begin
      for (int p = 0; p < PORTS; p++) begin
        if (out_valid[p]) fail($sformatf("output %0d valid during abort or reset", p));
      end
    end
    if (abort && rst_ni) begin
      for (int f = 0; f < FIFOS; f++) begin
        if (!fifo_ready[f]) fail($sformatf("FIFO %0d not ready during abort", f));
      end
    end
    if (!rst_ni) begin
      if (cmd_ready) fail("cmd_ready_o high in reset");
      for (int f = 0; f < FIFOS; f++) if (fifo_ready[f]) fail("FIFO ready high in reset");
    end
  end

  task automatic check_beat(int p, es_beat_t beat);
    sample_obj obj;
    if (expect_q[p].size() == 0) begin
      fail($sformatf("port %0d: beat with no vector due", p));
      return;
    end
    obj = expect_q[p][0];
    if (beat.count == 0 || beat.count > ELEMS_PER_BEAT) begin
      fail($sformatf("port %0d: beat count %0d", p, beat.count));
      return;
    end
    for (int j = 0; j < int'(beat.count); j++) begin
      if (obj.received >= obj.elems.size()) begin
        fail($sformatf(
             "port %0d object %0d: element beyond the %0d expected", p, obj.id, obj.elems.size()));
        return;
      end
      if (int'(beat.elem[j]) != obj.elems[obj.received]) begin
        fail($sformatf(
             "port %0d object %0d element %0d: got %0d, expected %0d",
             p,
             obj.id,
             obj.received,
             beat.elem[j],
             obj.elems[obj.received]
             ));
      end
      obj.received++;
      if (obj.measure) begin
        if (obj.received >= obj.count / 10 && obj.first_cycle < 0) begin
          obj.first_cycle  = cycle;
          obj.window_elems = -obj.received;
        end
        if (obj.received >= (obj.count * 9) / 10 && obj.last_cycle < 0) begin
          obj.last_cycle = cycle;
          obj.window_elems += obj.received;
        end
      end
    end
    if (obj.received == obj.count && !obj.fault) begin
      if (!beat.last) fail($sformatf("port %0d object %0d: last missing", p, obj.id));
      void'(expect_q[p].pop_front());
      elem_cmds_done++;
    end else if (beat.last) begin
      fail($sformatf(
           "port %0d object %0d: last after %0d of %0d elements", p, obj.id, obj.received, obj.count
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic int width_of(int modulus);
    return sample_ref_pkg::bit_length(modulus - 1);
  endfunction

  function automatic int default_budget(int count, int width);
    return (2 * count * width + 7) / 8 + 16;
  endfunction

  function automatic void set_moduli(int p, int z);
    cfg.desc.p  = ELEM_W'(p);
    cfg.desc.z  = ELEM_W'(z);
    cfg.width_p = 4'(width_of(p));
    cfg.width_z = 4'(width_of(z));
  endfunction

  function automatic void set_tw(int t, int w);
    cfg.desc.t = T_W'(t);
    cfg.desc.w = T_W'(w);
  endfunction

  // Queues an element command with the given bytes and its expected result.
  function automatic sample_obj add_elem(sample_op_e op, sample_dst_e dst, int count,
                                         const ref byte_q_t data);
    sample_obj obj = new();
    int modulus = (op == SMP_FZ) ? int'(cfg.desc.z) : int'(cfg.desc.p);
    int width = (op == SMP_FZ) ? int'(cfg.width_z) : int'(cfg.width_p);
    obj.id = next_id++;
    obj.op = op;
    obj.dst = dst;
    obj.count = count;
    obj.budget = data.size();
    obj.data = data;
    obj.first_cycle = -1;
    obj.last_cycle = -1;
    obj.fault = sample_ref_pkg::reject(obj.data, obj.budget, width, modulus, op == SMP_FP_STAR,
                                       count, obj.elems);
    cmd_q.push_back(obj);
    feed_q[fifo_of(op)].push_back(obj);
    if (count != 0) expect_q[port_of(op, dst)].push_back(obj);
    if (obj.fault) fault_expected = 1'b1;
    return obj;
  endfunction

  function automatic sample_obj add_random_elem(sample_op_e op, sample_dst_e dst, int count);
    byte_q_t data;
    int width = (op == SMP_FZ) ? int'(cfg.width_z) : int'(cfg.width_p);
    int budget = default_budget(count, width);
    for (int b = 0; b < budget; b++) data.push_back(8'($urandom));
    return add_elem(op, dst, count, data);
  endfunction

  function automatic sample_obj add_chall2(const ref byte_q_t data);
    sample_obj obj = new();
    obj.id = next_id++;
    obj.op = SMP_CHALL2;
    obj.dst = SDST_ARITH;
    obj.count = int'(cfg.desc.t);
    obj.budget = data.size();
    obj.data = data;
    obj.t = int'(cfg.desc.t);
    obj.w = int'(cfg.desc.w);
    obj.fault = sample_ref_pkg::chall2(obj.data, obj.budget, obj.t, obj.w, obj.chall2);
    cmd_q.push_back(obj);
    feed_q[FIFO_C].push_back(obj);
    if (obj.fault) begin
      fault_expected = 1'b1;
      chall2_check   = 1'b0;
    end else begin
      chall2_expected = obj.chall2;
      chall2_check = 1'b1;
    end
    return obj;
  endfunction

  function automatic int chall2_bits(int t);
    int bits = 0;
    for (int i = 1; i < t; i++) bits += sample_ref_pkg::bit_length(i);
    return bits;
  endfunction

  function automatic sample_obj add_random_chall2();
    byte_q_t data;
    int budget = (2 * chall2_bits(int'(cfg.desc.t)) + 7) / 8 + 16;
    for (int b = 0; b < budget; b++) data.push_back(8'($urandom));
    return add_chall2(data);
  endfunction

  // Bytes for chall2 that keep the ones at the low end (every swap is with
  // itself) or move them to the high end, with some rejected candidates mixed in.
  function automatic void chall2_cluster_bytes(int t, int w, bit high, int extra,
                                               ref byte_q_t data);
    int_q_t values;
    int_q_t widths;
    for (int i = t - 1; i >= 1; i--) begin
      int width = sample_ref_pkg::bit_length(i);
      int r = i;
      if (high && i >= t - w) r = i - (t - w);
      if (i < (1 << width) - 1 && chance(30)) begin
        values.push_back($urandom_range((1 << width) - 1, i + 1));
        widths.push_back(width);
      end
      values.push_back(r);
      widths.push_back(width);
    end
    sample_ref_pkg::pack_bits(values, widths, data);
    for (int b = 0; b < extra; b++) data.push_back(8'($urandom));
  endfunction

  // Bytes for chall2 with every draw accepted, padded with rejected draws at
  // steps 4 and 2 so that the bit count is congruent to residue modulo 8.
  function automatic void chall2_total_bytes(int t, int residue, ref byte_q_t data);
    int_q_t values;
    int_q_t widths;
    int need = (((residue - chall2_bits(t)) % 8) + 8) % 8;
    int threes;
    if (need == 1) need = 9;
    threes = (need == 9) ? 3 : (need % 2);
    for (int i = t - 1; i >= 1; i--) begin
      if (i == 4) begin
        for (int k = 0; k < threes; k++) begin
          values.push_back($urandom_range(7, 5));
          widths.push_back(3);
        end
      end
      if (i == 2) begin
        for (int k = 0; k < (need - 3 * threes) / 2; k++) begin
          values.push_back(3);
          widths.push_back(2);
        end
      end
      values.push_back($urandom_range(i));
      widths.push_back(sample_ref_pkg::bit_length(i));
    end
    sample_ref_pkg::pack_bits(values, widths, data);
  endfunction

  // Bytes for chall2 whose budget ends one bit into the draw after a rejected
  // candidate at step 2, padded with rejected draws at step 4.
  function automatic void chall2_rejected_tail(int t, ref byte_q_t data);
    int_q_t values;
    int_q_t widths;
    int bits = 3;
    int pad = 0;
    for (int i = t - 1; i >= 3; i--) bits += sample_ref_pkg::bit_length(i);
    while ((bits + 3 * pad) % 8 != 0) pad++;
    for (int i = t - 1; i >= 3; i--) begin
      if (i == 4) begin
        for (int k = 0; k < pad; k++) begin
          values.push_back($urandom_range(7, 5));
          widths.push_back(3);
        end
      end
      values.push_back($urandom_range(i));
      widths.push_back(sample_ref_pkg::bit_length(i));
    end
    values.push_back(3);
    widths.push_back(2);
    values.push_back($urandom_range(1));
    widths.push_back(1);
    sample_ref_pkg::pack_bits(values, widths, data);
  endfunction

  // Bytes of the given number of candidates, accepted or rejected at random
  // and ending with an accepted one. Returns the number accepted.
  function automatic int exact_bytes(int width, int modulus, bit nonzero, int candidates,
                                     ref byte_q_t data);
    int_q_t values;
    int_q_t widths;
    int accepted = 0;
    for (int k = 0; k < candidates; k++) begin
      int value;
      if (k == candidates - 1 || !chance(20)) begin
        value = $urandom_range(modulus - 1, nonzero ? 1 : 0);
        accepted++;
      end else begin
        value = (modulus < (1 << width) && chance(70)) ?
            $urandom_range((1 << width) - 1, modulus) : (nonzero ? 0 : modulus);
        if (value < modulus && !(nonzero && value == 0)) accepted++;
      end
      values.push_back(value);
      widths.push_back(width);
    end
    sample_ref_pkg::pack_bits(values, widths, data);
    return accepted;
  endfunction

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  function automatic bit phase_idle();
    if (cmd_q.size() != 0 || cmd_valid) return 0;
    for (int f = 0; f < FIFOS; f++) begin
      if (feed_q[f].size() != 0 || feed_cur[f] != null) return 0;
    end
    for (int p = 0; p < PORTS; p++) if (expect_q[p].size() != 0) return 0;
    return done_count == accepted_cmds;
  endfunction

  // Phases run in one process of their own, so that every call site of
  // run_phase stays small in a compiled testbench.
  event phase_start;
  event phase_end;
  string phase_label;
  bit phase_fault;
  int phase_sampler;

  task automatic run_phase(string name);
    phase_label = name;
    phase_fault = 1'b0;
    ->phase_start;
    @(phase_end);
  endtask

  task automatic run_fault_phase(string name, int sampler);
    phase_label   = name;
    phase_fault   = 1'b1;
    phase_sampler = sampler;
    ->phase_start;
    @(phase_end);
  endtask

  initial begin
    forever begin
      @(phase_start);
      if (phase_fault) finish_fault_phase(phase_label, phase_sampler);
      else finish_phase(phase_label);
      ->phase_end;
    end
  end

  // Runs the queued commands to completion and checks chall2.
  task automatic finish_phase(string name);
    longint start = cycle;
    while (!phase_idle()) begin
      @(posedge clk);
      if (cycle - start > PHASE_LIMIT) begin
        fail($sformatf(
             "%s: no completion after %0d cycles (%0d of %0d done)",
             name,
             PHASE_LIMIT,
             done_count,
             accepted_cmds
             ));
        break;
      end
    end
    repeat (8) @(posedge clk);
    if (done_count != accepted_cmds) begin
      fail($sformatf("%s: %0d done pulses for %0d commands", name, done_count, accepted_cmds));
    end
    if (chall2_check && chall2 !== chall2_expected) begin
      fail($sformatf("%s: chall2 differs from the reference", name));
    end
    if (fault) fail($sformatf("%s: fault_o set", name));
    $display("phase %s: %0d commands in %0d cycles", name, accepted_cmds, cycle - start);
    accepted_cmds = 0;
    done_count = 0;
    elem_cmds_done = 0;
    other_cmds_taken = 0;
  endtask

  task automatic drop_all();
    cmd_q.delete();
    for (int f = 0; f < FIFOS; f++) begin
      feed_q[f].delete();
      feed_cur[f] = null;
    end
    for (int p = 0; p < PORTS; p++) expect_q[p].delete();
    accepted_cmds = 0;
    done_count = 0;
    elem_cmds_done = 0;
    other_cmds_taken = 0;
  endtask

  task automatic pulse_abort();
    @(posedge clk);
    abort <= 1'b1;
    repeat (4) @(posedge clk);
    drop_all();
    abort <= 1'b0;
    @(posedge clk);
    fault_expected = 1'b0;
    if (fault) fail("fault_o still set after abort");
  endtask

  // Runs queued commands until fault_o, then aborts.
  task automatic finish_fault_phase(string name, int sampler);
    longint start = cycle;
    while (!fault) begin
      @(posedge clk);
      if (cycle - start > PHASE_LIMIT) begin
        fail($sformatf("%s: no fault after %0d cycles", name, PHASE_LIMIT));
        break;
      end
    end
    // every command queued before the faulting one has delivered its vector
    repeat (4) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if ((p / 2) != sampler) continue;
      for (int k = 0; k < expect_q[p].size(); k++) begin
        if (!expect_q[p][k].fault)
          fail($sformatf("%s: object %0d unfinished at the fault", name, expect_q[p][k].id));
      end
    end
    $display("phase %s: fault after %0d cycles", name, cycle - start);
    pulse_abort();
  endtask

  task automatic set_knobs(int gap, int cgap, int back);
    feed_gap = gap;
    cmd_gap = cgap;
    stall = back;
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  localparam int PRIMES_P[4] = '{127, 509, 1019, 1021};
  localparam int PRIMES_Z[3] = '{7, 127, 509};

  task automatic test_ops();
    foreach (PRIMES_P[i]) begin
      foreach (PRIMES_Z[j]) begin
        set_moduli(PRIMES_P[i], PRIMES_Z[j]);
        set_knobs(20, 30, 30);
        for (int k = 0; k < 12; k++) begin
          sample_op_e op = (k % 3 == 0) ? SMP_FP : (k % 3 == 1) ? SMP_FZ : SMP_FP_STAR;
          sample_dst_e dst = (k % 2 == 0) ? SDST_ARITH : SDST_MAT;
          int count = (k < 3) ? k + 1 : $urandom_range(300, 1);
          void'(add_random_elem(op, dst, count));
        end
        run_phase($sformatf("ops p=%0d z=%0d", PRIMES_P[i], PRIMES_Z[j]));
      end
    end
  endtask

  task automatic test_matrix();
    sample_obj v;
    sample_obj w;
    set_moduli(1019, 509);
    set_knobs(0, 0, 0);
    v = add_random_elem(SMP_FP, SDST_MAT, 128 * 128);
    w = add_random_elem(SMP_FZ, SDST_MAT, 128 * 128);
    v.measure = 1'b1;
    w.measure = 1'b1;
    run_phase("matrix 128x128 V and W");
    report_rate("matrix V^T (p=1019)", v);
    report_rate("matrix W (z=509)", w);
    set_moduli(127, 7);
    set_knobs(10, 0, 20);
    void'(add_random_elem(SMP_FP, SDST_MAT, 128 * 128));
    void'(add_random_elem(SMP_FZ, SDST_ARITH, 5000));
    run_phase("matrix with backpressure p=127 z=7");
  endtask

  task automatic report_rate(string what, sample_obj obj);
    real rate;
    if (obj.last_cycle <= obj.first_cycle) begin
      fail($sformatf("%s: no steady-state window", what));
      return;
    end
    rate = real'(obj.window_elems) / real'(obj.last_cycle - obj.first_cycle);
    $display("THROUGHPUT %s: %0.2f accepted elements per cycle", what, rate);
    if (rate < 2.0) fail($sformatf("%s: %0.2f elements per cycle is below 2", what, rate));
  endtask

  task automatic test_concurrent();
    sample_obj e;
    sample_obj u;
    int pairs[3][2] = '{'{1019, 509}, '{509, 127}, '{127, 7}};
    foreach (pairs[i]) begin
      set_moduli(pairs[i][0], pairs[i][1]);
      set_knobs(0, 0, 0);
      e = add_random_elem(SMP_FZ, SDST_ARITH, 2048);
      u = add_random_elem(SMP_FP, SDST_ARITH, 2048);
      e.measure = 1'b1;
      u.measure = 1'b1;
      run_phase($sformatf("concurrent e' and u' p=%0d z=%0d", pairs[i][0], pairs[i][1]));
      report_rate($sformatf("u' (p=%0d)", pairs[i][0]), u);
      report_rate($sformatf("e' (z=%0d)", pairs[i][1]), e);
      // rounds of e' and u' as the sign loop issues them
      set_knobs(15, 10, 25);
      for (int r = 0; r < 8; r++) begin
        void'(add_random_elem(SMP_FZ, SDST_ARITH, 256));
        void'(add_random_elem(SMP_FP, SDST_ARITH, 256));
      end
      run_phase($sformatf("rounds p=%0d z=%0d", pairs[i][0], pairs[i][1]));
    end
  endtask

  task automatic test_budget();
    int widths_p[3] = '{127, 509, 1019};
    int shapes[3][2] = '{'{21, 13}, '{1000, 900}, '{7, 3}};
    // exact end accepted for each sampler and width
    foreach (widths_p[i]) begin
      set_moduli(widths_p[i], (widths_p[i] == 1019) ? 509 : 7);
      set_knobs(20, 0, 20);
      for (int k = 0; k < 10; k++) begin
        byte_q_t data;
        sample_op_e op = (k % 3 == 0) ? SMP_FP : (k % 3 == 1) ? SMP_FZ : SMP_FP_STAR;
        int modulus = (op == SMP_FZ) ? int'(cfg.desc.z) : int'(cfg.desc.p);
        int width = width_of(modulus);
        // candidates whose bits fill whole bytes
        int candidates = 8 * $urandom_range(12, 1);
        int count = exact_bytes(width, modulus, op == SMP_FP_STAR, candidates, data);
        sample_obj obj = add_elem(op, (k % 2) ? SDST_MAT : SDST_ARITH, count, data);
        if (obj.fault) fail("exact-end case built wrongly");
      end
      run_phase($sformatf("budget exact end p=%0d", widths_p[i]));
    end

    // one bit short: candidates of odd width ending one bit past the budget
    begin
      int cases[4][2] = '{'{509, 57}, '{127, 7}, '{7, 3}, '{127, 15}};
      foreach (cases[i]) begin
        byte_q_t data;
        int modulus = cases[i][0];
        int width = width_of(modulus);
        int count;
        sample_obj obj;
        set_moduli((modulus == 7) ? 127 : modulus, (modulus == 7) ? 7 : 127);
        set_knobs(20, 0, 20);
        count = exact_bytes(width, modulus, 1'b0, cases[i][1], data);
        // drop the byte holding the last bit, so the final candidate needs one bit more
        void'(data.pop_back());
        if ((data.size() * 8 + 1) != cases[i][1] * width) fail("overrun case built wrongly");
        obj = add_elem((modulus == 7) ? SMP_FZ : SMP_FP, SDST_ARITH, count, data);
        if (!obj.fault) fail("overrun case expected a fault from the reference");
        run_fault_phase($sformatf("budget one-bit overrun width=%0d", width),
                        (modulus == 7) ? FIFO_Z : FIFO_P);
      end
    end

    // two bits short for even width, with a good command ahead of it
    begin
      byte_q_t data;
      int count;
      sample_obj obj;
      set_moduli(1019, 509);
      void'(add_random_elem(SMP_FP, SDST_ARITH, 100));
      count = exact_bytes(10, 1019, 1'b0, 20, data);
      void'(data.pop_back());
      obj = add_elem(SMP_FP, SDST_MAT, count, data);
      if (!obj.fault) fail("even-width overrun expected a fault");
      run_fault_phase("budget overrun width=10", FIFO_P);
    end

    // too many rejections for the default budget while the other sampler runs
    begin
      byte_q_t data;
      set_moduli(509, 127);
      for (int b = 0; b < 40; b++) data.push_back(8'hff);
      void'(add_random_elem(SMP_FP, SDST_ARITH, 500));
      void'(add_elem(SMP_FZ, SDST_ARITH, 3, data));
      run_fault_phase("budget all rejected", FIFO_Z);
    end

    // random budgets around the needed length, decided by the reference
    for (int k = 0; k < 24; k++) begin
      byte_q_t data;
      sample_obj obj;
      int kind = k % 3;
      set_moduli(PRIMES_P[k%4], PRIMES_Z[k%3]);
      set_knobs(20, 0, 20);
      if (kind == 2) begin
        int t = $urandom_range(40, 2);
        int nominal = (chall2_bits(t) + 7) / 8;
        int budget = $urandom_range(nominal + 3, (nominal > 4) ? nominal - 3 : 1);
        set_tw(t, $urandom_range(t - 1, 1));
        for (int b = 0; b < budget; b++) begin
          data.push_back(8'($urandom));
        end
        obj = add_chall2(data);
      end else begin
        sample_op_e op = kind ? SMP_FZ : SMP_FP_STAR;
        int width = (op == SMP_FZ) ? int'(cfg.width_z) : int'(cfg.width_p);
        int count = $urandom_range(40, 1);
        int nominal = (count * width + 7) / 8;
        int budget = $urandom_range(nominal + 4, (nominal > 3) ? nominal - 2 : 1);
        for (int b = 0; b < budget; b++) begin
          data.push_back(8'($urandom));
        end
        obj = add_elem(op, SDST_MAT, count, data);
      end
      if (obj.fault) run_fault_phase($sformatf("budget random %0d (fault)", k), fifo_of(obj.op));
      else run_phase($sformatf("budget random %0d", k));
    end

    // a stream whose last flag does not match the budget
    begin
      sample_obj obj;
      set_moduli(1019, 509);
      obj = add_random_elem(SMP_FP, SDST_ARITH, 30);
      obj.early_last = 1'b1;
      obj.fault = 1'b1;
      fault_expected = 1'b1;
      run_fault_phase("budget framing", FIFO_P);
    end

    // chall2 short of budget right after a rejected candidate
    foreach (shapes[i]) begin
      byte_q_t   data;
      sample_obj obj;
      set_tw(shapes[i][0], shapes[i][1]);
      chall2_rejected_tail(shapes[i][0], data);
      obj = add_chall2(data);
      if (!obj.fault) fail("chall2 rejected-tail case built wrongly");
      run_fault_phase($sformatf("chall2 overrun after a rejection t=%0d", shapes[i][0]), FIFO_C);
    end

    // commands with an undefined operation or destination
    begin
      sample_obj obj = new();
      obj.id = next_id++;
      obj.op = sample_op_e'(3'd5);
      obj.dst = SDST_ARITH;
      obj.fault = 1'b1;
      cmd_q.push_back(obj);
      fault_expected = 1'b1;
      run_fault_phase("illegal operation", FIFO_C);
      obj = new();
      obj.id = next_id++;
      obj.op = SMP_FZ;
      obj.dst = sample_dst_e'(2'd3);
      obj.fault = 1'b1;
      cmd_q.push_back(obj);
      fault_expected = 1'b1;
      run_fault_phase("illegal destination", FIFO_C);
    end

    // chall2 ending exactly on the budget, then one bit short
    for (int residue = 0; residue < 2; residue++) begin
      foreach (shapes[i]) begin
        byte_q_t   data;
        sample_obj obj;
        set_tw(shapes[i][0], shapes[i][1]);
        chall2_total_bytes(shapes[i][0], residue, data);
        if (residue == 1) void'(data.pop_back());
        obj = add_chall2(data);
        if (obj.fault != residue[0]) fail("chall2 budget case built wrongly");
        if (residue == 0) run_phase($sformatf("chall2 exact end t=%0d", shapes[i][0]));
        else run_fault_phase($sformatf("chall2 one-bit overrun t=%0d", shapes[i][0]), FIFO_C);
      end
    end
  endtask

  task automatic test_chall2();
    int shapes[8][2] = '{
        '{21, 13},
        '{1000, 900},
        '{600, 7},
        '{3, 1},
        '{1023, 512},
        '{97, 96},
        '{2, 1},
        '{24, 15}
    };
    set_knobs(25, 0, 0);
    foreach (shapes[i]) begin
      for (int high = 0; high < 2; high++) begin
        byte_q_t data;
        int t = shapes[i][0];
        int w = shapes[i][1];
        bit [MAX_T-1:0] cluster = '0;
        sample_obj obj;
        set_tw(t, w);
        chall2_cluster_bytes(t, w, high[0], $urandom_range(9), data);
        obj = add_chall2(data);
        for (int j = 0; j < w; j++) cluster[high?t-1-j : j] = 1'b1;
        if (obj.fault || obj.chall2 != cluster) fail("cluster case built wrongly");
        run_phase($sformatf("chall2 t=%0d w=%0d ones at the %s end", t, w, high ? "high" : "low"));
      end
    end
    // full size with random bytes, then a round of elements that must leave chall2 alone
    set_tw(1024, 900);
    set_moduli(1019, 509);
    void'(add_random_chall2());
    run_phase("chall2 t=1024 w=900");
    void'(add_random_elem(SMP_FP, SDST_ARITH, 200));
    void'(add_random_elem(SMP_FZ, SDST_MAT, 200));
    run_phase("chall2 held");
    // back-to-back commands fill the chall2 queue; the last result stays
    set_tw(300, 200);
    for (int k = 0; k < 5; k++) void'(add_random_chall2());
    run_phase("chall2 back to back");
    for (int k = 0; k < 6; k++) begin
      int t = $urandom_range(1024, 2);
      set_tw(t, $urandom_range(t - 1, 1));
      set_knobs((k % 2) ? 90 : $urandom_range(50), 20, 20);
      void'(add_random_chall2());
      void'(add_random_elem(SMP_FP_STAR, SDST_ARITH, t));
      run_phase($sformatf("chall2 t=%0d w=%0d with chall1", t, int'(cfg.desc.w)));
    end
  endtask

  // Rounds of e' and u' squeezed back to back from one output, as the shake
  // does, into a consumer that takes them as AR_RESPONSE does for RSDP.
  task automatic paired_rounds(int n, int p, int z, int rounds);
    sample_obj previous = null;
    set_moduli(p, z);
    set_knobs(0, 0, 0);
    paired = 1'b1;
    pair_n = n;
    for (int k = 0; k < PORTS; k++) port_elems[k] = 0;
    for (int r = 0; r < rounds; r++) begin
      sample_obj e = add_random_elem(SMP_FZ, SDST_ARITH, n);
      sample_obj u = add_random_elem(SMP_FP, SDST_ARITH, n);
      e.after  = previous;
      u.after  = e;
      previous = u;
    end
    run_phase($sformatf(
              "paired e' and u' n=%0d p=%0d z=%0d, e' budget %0d words",
              n,
              p,
              z,
              (default_budget(
                  n, width_of(z)
              ) + 7) / 8
              ));
    paired = 1'b0;
  endtask

  task automatic test_paired();
    paired_rounds(16, 127, 7, 4);  // tiny-r
    paired_rounds(32, 127, 7, 4);  // small-r-t256
    paired_rounds(128, 1019, 509, 3);
    paired_rounds(224, 1019, 509, 2);
  endtask

  task automatic test_paired_large();
    paired_rounds(256, 1019, 509, 2);  // large-r
  endtask

  task automatic test_abort();
    for (int k = 0; k < 6; k++) begin
      set_moduli(PRIMES_P[k%4], PRIMES_Z[k%3]);
      set_tw(1024, 900);
      set_knobs(k * 10, 10, 30);
      void'(add_random_elem(SMP_FP, SDST_MAT, 4000));
      void'(add_random_elem(SMP_FZ, SDST_ARITH, 3000));
      void'(add_random_elem(SMP_FP_STAR, SDST_ARITH, 100));
      void'(add_random_chall2());
      chall2_check = 1'b0;
      repeat ($urandom_range(900, 5)) @(posedge clk);
      pulse_abort();
      repeat ($urandom_range(5)) @(posedge clk);
      // fresh commands after the abort see empty FIFOs and idle samplers
      set_knobs(10, 10, 10);
      void'(add_random_elem(SMP_FP, SDST_ARITH, 300));
      void'(add_random_elem(SMP_FZ, SDST_MAT, 300));
      set_tw(50, 20);
      void'(add_random_chall2());
      run_phase($sformatf("after abort %0d", k));
    end
  endtask

  task automatic test_reset();
    set_moduli(509, 127);
    set_knobs(10, 10, 10);
    void'(add_random_elem(SMP_FP, SDST_ARITH, 2000));
    void'(add_random_elem(SMP_FZ, SDST_MAT, 2000));
    repeat (300) @(posedge clk);
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk);
    drop_all();
    chall2_check = 1'b0;
    // the first command arrives in the first cycle after reset
    void'(add_random_elem(SMP_FZ, SDST_ARITH, 40));
    void'(add_random_elem(SMP_FP, SDST_MAT, 40));
    set_knobs(0, 0, 0);
    @(negedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    #1;
    if (!cmd_valid || !fifo_valid[FIFO_Z])
      fail("no command or bytes in the first cycle after reset");
    run_phase("after reset");
  endtask

  task automatic test_random(int phases);
    for (int ph = 0; ph < phases; ph++) begin
      int p = PRIMES_P[$urandom_range(3)];
      int z = PRIMES_Z[$urandom_range(2)];
      set_moduli(p, z);
      set_knobs((ph % 4 == 3) ? 92 : $urandom_range(60), $urandom_range(60), $urandom_range(80));
      for (int k = 0; k < 10; k++) begin
        int kind = $urandom_range(3);
        sample_dst_e dst = chance(50) ? SDST_ARITH : SDST_MAT;
        int count = chance(10) ? 0 : chance(20) ? $urandom_range(3000, 1) : $urandom_range(64, 1);
        if (kind == 0) void'(add_random_elem(SMP_FP, dst, count));
        if (kind == 1) void'(add_random_elem(SMP_FZ, dst, count));
        if (kind == 2) void'(add_random_elem(SMP_FP_STAR, dst, count));
        if (kind == 3 && k == 5) begin
          int t = $urandom_range(300, 2);
          set_tw(t, $urandom_range(t - 1, 1));
          void'(add_random_chall2());
        end
      end
      run_phase($sformatf("random %0d", ph));
    end
  endtask

  // EMPTY FIFO WORDS
  // Between phases every squeeze and command FIFO is empty. A bit of a word of
  // each is flipped there, as an upset would, and the next phase must run
  // clean against the reference with fault_o low. Each flip is a force
  // released a step later, so the word keeps the flipped value until its next
  // write.
  logic [63:0] flip_value;

  `define SAMPLE_FLIP(path, index) \
    begin \
      flip_value = '0; \
      flip_value[$bits(path)-1:0] = path; \
      flip_value[index] = ~flip_value[index]; \
      force path = flip_value[$bits(path)-1:0]; \
      #1 release path; \
    end

  task automatic flip_empty(int round);
    if (u_dut.u_fifo_p.word_level != '0 || u_dut.u_fifo_z.word_level != '0 ||
        u_dut.u_fifo_c.word_level != '0 || u_dut.cmd_p_level != '0 || u_dut.cmd_z_level != '0 ||
        u_dut.cmd_c_level != '0)
      fail($sformatf("empty %0d: a FIFO holds data before the flips", round));
    case (round % 4)
      0: begin
        `SAMPLE_FLIP(u_dut.u_fifo_p.u_words.mem_q[0], $urandom_range(63))
        `SAMPLE_FLIP(u_dut.u_fifo_z.u_words.mem_q[17], $urandom_range(63))
        `SAMPLE_FLIP(u_dut.u_fifo_c.u_words.mem_q[42], $urandom_range(63))
      end
      1: begin
        `SAMPLE_FLIP(u_dut.u_fifo_p.u_words.mem_q[63], 63)
        `SAMPLE_FLIP(u_dut.u_fifo_z.u_flags.mem_q[5], 0)
        `SAMPLE_FLIP(u_dut.u_fifo_c.u_flags.mem_q[9], 0)
      end
      2: begin
        `SAMPLE_FLIP(u_dut.u_cmd_p.mem_q[0], $urandom_range($bits(u_dut.u_cmd_p.mem_q[0]) - 1))
        `SAMPLE_FLIP(u_dut.u_cmd_z.mem_q[1], $urandom_range($bits(u_dut.u_cmd_z.mem_q[1]) - 1))
        `SAMPLE_FLIP(u_dut.u_cmd_c.mem_q[0], $urandom_range($bits(u_dut.u_cmd_c.mem_q[0]) - 1))
      end
      default: begin
        `SAMPLE_FLIP(u_dut.u_fifo_p.u_words.mem_q[31], $urandom_range(63))
        `SAMPLE_FLIP(u_dut.u_fifo_p.u_flags.mem_q[31], 0)
        `SAMPLE_FLIP(u_dut.u_fifo_z.u_words.mem_q[1], $urandom_range(63))
      end
    endcase
    repeat (20) begin
      @(posedge clk);
      if (fault) begin
        fail($sformatf("empty %0d: fault_o set by the flips", round));
        break;
      end
    end
  endtask

  task automatic test_empty();
    set_moduli(1019, 509);
    for (int round = 0; round < 8; round++) begin
      set_knobs($urandom_range(40), $urandom_range(40), $urandom_range(40));
      void'(add_random_elem(SMP_FP, SDST_ARITH, $urandom_range(400, 1)));
      void'(add_random_elem(SMP_FZ, SDST_MAT, $urandom_range(400, 1)));
      void'(add_random_elem(SMP_FP_STAR, SDST_MAT, $urandom_range(64, 1)));
      if (round % 2 == 0) begin
        set_tw(64, 20);
        void'(add_random_chall2());
      end
      run_phase($sformatf("empty %0d", round));
      flip_empty(round);
    end
    // every FIFO takes more than its depth after the last flips
    void'(add_random_elem(SMP_FP, SDST_ARITH, 2000));
    void'(add_random_elem(SMP_FZ, SDST_ARITH, 2000));
    set_tw(200, 90);
    void'(add_random_chall2());
    run_phase("empty after");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    string plan [$];
    if (!$value$plusargs("test=%s", test)) test = "ops";
    if (test == "all") begin
      plan = '{
          "ops",
          "matrix",
          "concurrent",
          "budget",
          "chall2",
          "abort",
          "reset",
          "random",
          "paired"
      };
    end else begin
      plan = '{test};
    end
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    foreach (plan[i]) begin
      case (plan[i])
        "ops": test_ops();
        "matrix": test_matrix();
        "concurrent": test_concurrent();
        "budget": test_budget();
        "chall2": test_chall2();
        "abort": test_abort();
        "reset": test_reset();
        "random": test_random((test == "all") ? 10 : 30);
        "paired": test_paired();
        "paired_large": test_paired_large();
        "empty": test_empty();
        default: fail($sformatf("unknown test %s", plan[i]));
      endcase
    end
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s: %0d errors", test, errors);
    $finish;
  end
  // ---------------------------------------------------------------------------
  // PROGRESS WATCHDOG
  // ---------------------------------------------------------------------------
  // A hang fails the run: no done and no transfer for this many cycles.
  localparam int unsigned IDLE_LIMIT = 200_000;
  int unsigned idle_cycles = 0;
  always @(posedge clk) begin
    automatic logic moved = done;
    for (int f = 0; f < FIFOS; f++) moved |= fifo_valid[f] && fifo_ready[f];
    for (int p = 0; p < PORTS; p++) moved |= out_valid[p] && out_ready[p];
    if (moved) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles > IDLE_LIMIT) $fatal(1, "watchdog: no progress for %0d cycles", IDLE_LIMIT);
    end
  end

endmodule
