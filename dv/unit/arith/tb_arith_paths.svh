// ---------------------------------------------------------------------------
// TWO PATHS: PORTS AND THE FOUR V BUFFERS
// ---------------------------------------------------------------------------
// Round 2j runs on path 0 and round 2j+1 on path 1, and with two paths a product reads and
// shows v buffer round[1:0] of the two-path cel_mat.
localparam tset_t TINY_G_T5 = '{"tiny-g-t5", 1'b1, 509, 127, 16, 16, 8, 6, 5};
localparam tset_t TINY_R_T1 = '{"tiny-r-t1", 1'b0, 127, 7, 2, 16, 8, 0, 1};

if (PATHS > 1) begin : g_two
  assign fp_valid_all = {ar_fp1_valid, ar_fp_valid};
  assign fz_valid_all = {ar_fz1_valid, ar_fz_valid};
  assign fp_all = {ar_fp1, ar_fp};
  assign fz_all = {ar_fz1, ar_fz};
  assign ar_fp_ready = fp_ready_all[0];
  assign ar_fp1_ready = fp_ready_all[1];
  assign ar_fz_ready = fz_ready_all[0];
  assign ar_fz1_ready = fz_ready_all[1];
  assign v_buf_arith = v_buf;

  // ---------------------------------------------------------------------------
  // ROUND PAIRS
  // ---------------------------------------------------------------------------
  // e' and u' of the rounds of one path in round order, after lead cycles. Ordered streams
  // give each round's e' whole before its u', as the shake squeezes them; otherwise the two
  // streams run side by side.
  task automatic drive_path(int path, int lead, bit ordered, vec_t eprime[$], vec_t uprime[$]);
    repeat (lead) @(posedge clk);
    if (ordered) begin
      foreach (uprime[i]) begin
        if (eprime.size() != 0) begin
          if (path != 0) drive_ar_fz1(eprime[i]);
          else drive_ar_fz(eprime[i]);
        end
        if (path != 0) drive_ar_fp1(uprime[i]);
        else drive_ar_fp(uprime[i]);
      end
    end else begin
      fork
        foreach (eprime[i]) begin
          if (path != 0) drive_ar_fz1(eprime[i]);
          else drive_ar_fz(eprime[i]);
        end
        foreach (uprime[i]) begin
          if (path != 0) drive_ar_fp1(uprime[i]);
          else drive_ar_fp(uprime[i]);
        end
      join
    end
  endtask

  // Verify rounds 0 to count - 1, each pair unrevealed, mixed or revealed in turn, with a few
  // drawn at random. y arrives from the parser in round order, each y whole before the next.
  // With v_ahead the v of up to four rounds is loaded ahead of their products, so each product
  // must read its own round's buffer.
  task automatic verify_pairs(tset_t s, int set, int count, int lead, bit v_ahead, bit ordered);
    bit zero[$];
    vec_t a[$], b[$];
    vec_t eprime[2][$], uprime[2][$];
    int zero_rounds[$];
    int target, s_base;
    string name;
    name = $sformatf("%s verify pairs", s.name);
    for (int r = 0; r < count; r++) begin
      string tag = $sformatf("%s round %0d", name, r);
      unique case ((r / 2) % 4)
        0: zero.push_back(1'b1);
        1: zero.push_back((r % 2) == 0);
        2: zero.push_back((r % 2) == 1);
        default: zero.push_back(1'b0);
      endcase
      if (($urandom % 4) == 0) zero[r] = $urandom % 2;
      if (zero[r]) begin
        a.push_back(random_vec(s.n, s.p));
        b.push_back(random_vec(nv_of(s), s.z));
        push_s(ref_verify_zero(s, ref_chall1[r], a[r], b[r]), {tag, " (zero)"});
        push_y(a[r], {tag, " (zero)"});
        zero_rounds.push_back(r);
      end else begin
        a.push_back(random_vec(nv_of(s), s.z));
        b.push_back(random_vec(s.n, s.p));
        push_y(ref_response(s, ref_chall1[r], a[r], b[r]), {tag, " (response)"});
        eprime[r%2].push_back(a[r]);
        uprime[r%2].push_back(b[r]);
      end
    end
    target = ar_done_count + count;
    s_base = s_vectors;
    fork
      for (int r = 0; r < count; r++) ar_command(zero[r] ? AR_VERIFY_ZERO : AR_RESPONSE, set, r, r % 2);
      drive_path(0, lead, ordered, eprime[0], uprime[0]);
      drive_path(1, 0, ordered, eprime[1], uprime[1]);
      if (v_ahead) begin
        fork
          foreach (zero_rounds[k]) drive_ar_y(a[zero_rounds[k]]);
          foreach (zero_rounds[k]) begin
            // buffer round[1:0] is free once the product four rounds back has its s'
            int earlier = 0;
            foreach (zero_rounds[j]) if (zero_rounds[j] <= zero_rounds[k] - 4) earlier++;
            while (s_vectors < s_base + earlier) @(posedge clk);
            fork
              mat_command(MAT_LOAD_V, VBUF_W'(zero_rounds[k]));
              drive_mt_v(b[zero_rounds[k]]);
            join
          end
        join
      end else begin
        foreach (zero_rounds[k]) begin
          drive_ar_y(a[zero_rounds[k]]);
          fork
            mat_command(MAT_LOAD_V, VBUF_W'(zero_rounds[k]));
            drive_mt_v(b[zero_rounds[k]]);
          join
        end
      end
    join
    wait_outputs(name, target);
    $display("%s: %0d rounds checked (%0d unrevealed, path 0 %0d cycles behind, v %s, %s streams)",
             name, count, zero_rounds.size(), lead, v_ahead ? "ahead" : "after y",
             ordered ? "ordered" : "side by side");
  endtask

  // AR_COMMIT of rounds 0 to count - 1, then AR_RESPONSE_STORED of the same rounds. A stored
  // response rewrites the v buffer of the round four back, which cel_pack reads after its y.
  task automatic sign_pairs(tset_t s, int set, int count, int lead, bit ordered);
    vec_t eprime[2][$], uprime[2][$], none[$];
    int target, y_base;
    string name;
    name = $sformatf("%s sign pairs", s.name);
    mat_command(MAT_CLEAR);
    ref_estore.delete();
    keygen_syn(s, set, 1);
    for (int r = 0; r < count; r++) begin
      vec_t e = random_vec(nv_of(s), s.z);
      vec_t u = random_vec(s.n, s.p);
      ref_estore[r] = e;
      eprime[r%2].push_back(e);
      uprime[r%2].push_back(u);
      push_s(ref_commit(s, e, u), $sformatf("%s commit %0d", name, r), ref_v(s, e));
    end
    target = ar_done_count + count;
    fork
      for (int r = 0; r < count; r++) ar_command(AR_COMMIT, set, r, r % 2);
      drive_path(0, lead, ordered, eprime[0], uprime[0]);
      drive_path(1, 0, ordered, eprime[1], uprime[1]);
    join
    wait_outputs($sformatf("%s commit", name), target);
    load_chall1(s, set, 1);
    for (int p = 0; p < 2; p++) uprime[p].delete();
    for (int r = 0; r < count; r++) begin
      vec_t u = random_vec(s.n, s.p);
      uprime[r%2].push_back(u);
      push_y(ref_response(s, ref_chall1[r], ref_estore[r], u), $sformatf(
             "%s stored response %0d", name, r), ref_v(s, ref_estore[r]));
    end
    target = ar_done_count + count;
    y_base = y_vectors;
    fork
      for (int r = 0; r < count; r++) begin
        if (r >= 4) while (y_vectors < y_base + r - 3) @(posedge clk);
        ar_command(AR_RESPONSE_STORED, set, r, r % 2);
      end
      drive_path(0, lead, ordered, none, uprime[0]);
      drive_path(1, 0, ordered, none, uprime[1]);
    join
    wait_outputs($sformatf("%s stored response", name), target);
    $display("%s: %0d commits and stored responses checked (path 0 %0d cycles behind)", name,
             count, lead);
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS OF THE PATH STATE
  // ---------------------------------------------------------------------------
  // One bit of a path register, the issue stage's v buffer or a slot's v buffer is flipped
  // while a path-1 product runs, and the fault must follow. Forced values are static.
  logic path_flipped;
  logic [VBUF_W-1:0] buffer_flipped;
  logic [2*MAX_PATHS-1:0][VBUF_W-1:0] slot_buffers_flipped;

`ifndef VERILATOR
  task automatic expect_path_flip(tset_t s, int set, string target_name);
    int fault_before = fault_count;
    arith_op_e op;
    op = (target_name == "slot v buffer") ? AR_COMMIT : AR_RESPONSE;
    check_results = 1'b0;
    fork
      begin
        fork
          ar_command(op, set, 1, 1);
          drive_ar_fz1(random_vec(nv_of(s), s.z));
          drive_ar_fp1(random_vec(s.n, s.p));
        join
        while (fault_count == fault_before) @(posedge clk);
      end
      begin
        if (target_name inside {"take path"}) begin
          do @(posedge clk); while (!(ar_cmd_valid && ar_cmd_ready));
        end else if (target_name == "slot v buffer") begin
          do @(posedge clk); while (u_arith.u_slots.busy_q == '0);
        end else begin
          do @(posedge clk); while (!u_arith.issue_busy);
        end
        #1;
        unique case (target_name)
          "take path": begin
            path_flipped = !u_arith.g_paths.path_q;
            force u_arith.g_paths.path_q = path_flipped;
            #1 release u_arith.g_paths.path_q;
          end
          "issue path": begin
            path_flipped = !u_arith.g_paths.issue_path_q;
            force u_arith.g_paths.issue_path_q = path_flipped;
            #1 release u_arith.g_paths.issue_path_q;
          end
          "issue v buffer": begin
            buffer_flipped = u_arith.g_paths.issue_buffer_q ^ VBUF_W'(2);
            force u_arith.g_paths.issue_buffer_q = buffer_flipped;
            #1 release u_arith.g_paths.issue_buffer_q;
          end
          default: begin
            slot_buffers_flipped = u_arith.u_slots.g_buffer.buffer_q;
            slot_buffers_flipped[u_arith.take_slot] ^= VBUF_W'(1);
            force u_arith.u_slots.g_buffer.buffer_q = slot_buffers_flipped;
            #1 release u_arith.u_slots.g_buffer.buffer_q;
          end
        endcase
        while (fault_count == fault_before) @(posedge clk);
      end
      begin
        repeat (2000) @(posedge clk);
      end
    join_any
    disable fork;
    if (fault_count == fault_before) begin
      $error("%s flipped in a path-1 %s: no fault", target_name, op.name());
      errors++;
    end else begin
      $display("%s flipped in a path-1 %s: fault raised", target_name, op.name());
    end
    pulse_abort();
    check_results = 1'b1;
  endtask
`else
  // The names in a generate branch that is not built are still resolved by Verilator, so its
  // one-path build leaves the flips out, and a two-path build there reports them missing.
  task automatic expect_path_flip(tset_t s, int set, string target_name);
    $error("%s flip: not built in the Verilator build", target_name);
    errors++;
  endtask
`endif

  task automatic test_path_flips(tset_t s, int set);
    string targets[4] = '{"take path", "issue path", "issue v buffer", "slot v buffer"};
    mat_command(MAT_CLEAR);
    keygen_syn(s, set);
    load_chall1(s, set);
    foreach (targets[i]) expect_path_flip(s, set, targets[i]);
    // the unit works on after the aborts
    verify_pairs(s, set, 4, 0, 1'b0, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // PAIR CYCLES
  // ---------------------------------------------------------------------------
  // Eight rounds back to back, both paths at four elements a cycle from the start and no
  // backpressure. The figure is the steady state: done pulses of rounds 1 to 7, per pair.
  // Side by side, e' and u' of a round arrive together, as in the one-path figures. Ordered,
  // each round's e' arrives whole before its u', as the shake squeezes them. From eight lanes
  // on, two rounds must fit in two SHAKE rounds either way.
  localparam int unsigned PAIR_ROUNDS = 8;

  function automatic void per_pair(string name, tset_t s);
    int cycles;
    if (sign_done_cycles.size() < PAIR_ROUNDS) begin
      $error("%s %s: %0d done pulses, expected %0d", s.name, name, sign_done_cycles.size(),
             PAIR_ROUNDS);
      errors++;
      return;
    end
    cycles = (sign_done_cycles[PAIR_ROUNDS-1] - sign_done_cycles[1]) / ((PAIR_ROUNDS - 2) / 2);
    $display("CYCLES %s LANES=%0d PATHS=2: %s, %0d cycles per pair (two SHAKE rounds %0d)",
             s.name, LANES, name, cycles, 2 * SHAKE_ROUND_CYCLES);
    if ((LANES >= 8) && (cycles > 2 * SHAKE_ROUND_CYCLES)) begin
      $error("%s LANES=%0d: %0d cycles per pair of %s, more than two SHAKE rounds of %0d",
             s.name, LANES, cycles, name, SHAKE_ROUND_CYCLES);
      errors++;
    end
  endfunction

  task automatic measure_commit_pairs(tset_t s, int set, bit ordered);
    vec_t eprime[2][$], uprime[2][$];
    int target;
    for (int r = 0; r < PAIR_ROUNDS; r++) begin
      vec_t e = random_vec(nv_of(s), s.z);
      vec_t u = random_vec(s.n, s.p);
      ref_estore[r] = e;
      eprime[r%2].push_back(e);
      uprime[r%2].push_back(u);
      push_s(ref_commit(s, e, u), $sformatf("%s pair commit %0d", s.name, r), ref_v(s, e));
    end
    repeat (10) @(posedge clk);
    target = ar_done_count + PAIR_ROUNDS;
    sign_done_cycles.delete();
    fork
      for (int r = 0; r < PAIR_ROUNDS; r++) ar_command(AR_COMMIT, set, r, r % 2);
      drive_path(0, 0, ordered, eprime[0], uprime[0]);
      drive_path(1, 0, ordered, eprime[1], uprime[1]);
    join
    wait_outputs($sformatf("%s pair commit", s.name), target);
    per_pair(ordered ? "AR_COMMIT pairs, each e' before its u'" :
                 "AR_COMMIT pairs, e' and u' side by side", s);
  endtask

  task automatic measure_pairs(tset_t s, int set);
    vec_t uprime[2][$], none[$];
    int target, y_base;
    int saved_gap = gap_pct;
    int saved_ready = ready_pct;
    mat_command(MAT_CLEAR);
    ref_estore.delete();
    keygen_syn(s, set);
    load_chall1(s, set);
    gap_pct = 0;
    ready_pct = 100;
    full_beats = 1'b1;
    measure_commit_pairs(s, set, 1'b1);
    measure_commit_pairs(s, set, 1'b0);

    for (int r = 0; r < PAIR_ROUNDS; r++) begin
      vec_t u = random_vec(s.n, s.p);
      uprime[r%2].push_back(u);
      push_y(ref_response(s, ref_chall1[r], ref_estore[r], u), $sformatf(
             "%s pair stored response %0d", s.name, r), ref_v(s, ref_estore[r]));
    end
    repeat (10) @(posedge clk);
    target = ar_done_count + PAIR_ROUNDS;
    y_base = y_vectors;
    sign_done_cycles.delete();
    fork
      for (int r = 0; r < PAIR_ROUNDS; r++) begin
        if (r >= 4) while (y_vectors < y_base + r - 3) @(posedge clk);
        ar_command(AR_RESPONSE_STORED, set, r, r % 2);
      end
      drive_path(0, 0, 1'b1, none, uprime[0]);
      drive_path(1, 0, 1'b1, none, uprime[1]);
    join
    wait_outputs($sformatf("%s pair stored response", s.name), target);
    per_pair("AR_RESPONSE_STORED pairs", s);
    gap_pct = saved_gap;
    ready_pct = saved_ready;
    full_beats = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // TEST LIST
  // ---------------------------------------------------------------------------
  task automatic test_pairs();
    tset_t sets[7] = '{TINY_R, TINY_G, TINY_G_T5, TINY_R_T1, SMALL_G, SMALL_R, EDGE_G2};
    int slots[7] = '{0, 1, 1, 0, 1, 0, 3};
    load_and_check(0, TINY_R);
    load_and_check(1, TINY_G);
    load_and_check(3, EDGE_R);
    foreach (sets[i]) begin
      int count;
      count = (sets[i].t < 12) ? sets[i].t : 12;
      expand_bank(sets[i], slots[i]);
      load_chall1(sets[i], slots[i], 1);
      verify_pairs(sets[i], slots[i], count, 150, 1'b0, 1'b0);
      verify_pairs(sets[i], slots[i], count, 40, 1'b1, 1'b1);
      sign_pairs(sets[i], slots[i], (count < 9) ? count : 9, 150, 1'b0);
      sign_pairs(sets[i], slots[i], (count < 6) ? count : 6, 0, 1'b1);
      load_chall1(sets[i], slots[i]);
      verify_pairs(sets[i], slots[i], count, 0, 1'b1, 1'b0);
    end
    expand_bank(TINY_R, 0);
    test_path_flips(TINY_R, 0);
    expand_bank(TINY_G, 1);
    test_path_flips(TINY_G, 1);
  endtask

  task automatic test_large_pairs();
    tset_t sets[2] = '{LARGE_R, LARGE_G};
    load_and_check(2, LARGE_R);
    foreach (sets[i]) begin
      expand_bank(sets[i], 2);
      load_chall1(sets[i], 2, 1);
      verify_pairs(sets[i], 2, 8, 300, 1'b1, 1'b0);
      sign_pairs(sets[i], 2, 6, 300, 1'b1);
      measure_pairs(sets[i], 2);
    end
  endtask
end else begin : g_two
  assign fp_valid_all = ar_fp_valid;
  assign fz_valid_all = ar_fz_valid;
  assign fp_all = ar_fp;
  assign fz_all = ar_fz;
  assign ar_fp_ready = fp_ready_all;
  assign ar_fz_ready = fz_ready_all;
  assign ar_fp1_ready = 1'b0;
  assign ar_fz1_ready = 1'b0;
  assign v_buf_arith = v_buf;

  task automatic test_pairs();
    $error("the round pair tests need PATHS = 2");
    errors++;
  endtask

  task automatic test_large_pairs();
    $error("the round pair tests need PATHS = 2");
    errors++;
  endtask
end
