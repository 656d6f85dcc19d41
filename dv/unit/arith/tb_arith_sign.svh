// ---------------------------------------------------------------------------
// SIGN SIDE REFERENCE
// ---------------------------------------------------------------------------
vec_t ref_ebar;  // e-bar of the last AR_KEYGEN_SYN
vec_t ref_estore[int];  // e' (nv elements) of every committed round

// s = g^(e-bar) H^T, the KeyGen syndrome
function automatic vec_t ref_syndrome(tset_t s, vec_t ebar);
  vec_t e, out;
  for (int j = 0; j < s.n; j++) e.push_back(mod_pow(s.g, ebar[j], s.p));
  for (int col = 0; col < s.n - s.k; col++) begin
    int acc = e[s.k+col];
    for (int r = 0; r < s.k; r++) acc = (acc + e[r] * ref_vt[r][col]) % s.p;
    out.push_back(acc);
  end
  return out;
endfunction

// v-bar = e-bar - e'-bar over F_z
function automatic vec_t ref_vbar(tset_t s, vec_t eprime);
  vec_t epbar, out;
  epbar = expand_z(s, eprime);
  for (int j = 0; j < s.n; j++) out.push_back((ref_ebar[j] - epbar[j] + s.z) % s.z);
  return out;
endfunction

// v as it enters cmt_0: v-bar, or v_G = e_G - e'_G for RSDP(G)
function automatic vec_t ref_v(tset_t s, vec_t eprime);
  vec_t out;
  if (!s.rsdpg) return ref_vbar(s, eprime);
  for (int j = 0; j < s.m; j++) out.push_back((ref_ebar[s.n-s.m+j] - eprime[j] + s.z) % s.z);
  return out;
endfunction

// s' = (g^(v-bar) * u') H^T
function automatic vec_t ref_commit(tset_t s, vec_t eprime, vec_t uprime);
  vec_t vbar, u, out;
  vbar = ref_vbar(s, eprime);
  for (int j = 0; j < s.n; j++) u.push_back((mod_pow(s.g, vbar[j], s.p) * uprime[j]) % s.p);
  for (int col = 0; col < s.n - s.k; col++) begin
    int acc = u[s.k+col];
    for (int r = 0; r < s.k; r++) acc = (acc + u[r] * ref_vt[r][col]) % s.p;
    out.push_back(acc);
  end
  return out;
endfunction

// ---------------------------------------------------------------------------
// SIGN SIDE DRIVERS
// ---------------------------------------------------------------------------
int sign_done_cycles[$];
int commit_start;

always @(posedge clk) if (ar_done) sign_done_cycles.push_back(cycle);

// wait for done pulses and every expected vector
task automatic wait_outputs(string name, int target);
  fork
    begin
      while ((ar_done_count < target) || (exp_s_q.size() != 0) || (exp_y_q.size() != 0)) begin
        @(posedge clk);
      end
    end
    begin
      repeat (200000) @(posedge clk);
      $error("%s: time-out, %0d done pulses missing, %0d s' and %0d y outstanding", name,
             target - ar_done_count, exp_s_q.size(), exp_y_q.size());
      errors++;
    end
  join_any
  disable fork;
  repeat (3) @(posedge clk);
endtask

// path: the path named in the command, which AR_KEYGEN_SYN and AR_CHALL1_LOAD do not use
task automatic keygen_syn(tset_t s, int set, int path = 0);
  vec_t e;
  vec_t no_v;
  int   target;
  e = random_vec(nv_of(s), s.z);
  ref_ebar = expand_z(s, e);
  push_s(ref_syndrome(s, ref_ebar), $sformatf("%s keygen", s.name), no_v, 1'b1);
  target = ar_done_count + 1;
  fork
    ar_command(AR_KEYGEN_SYN, set, 0, path);
    drive_ar_fz(e);
  join
  wait_outputs($sformatf("%s keygen", s.name), target);
  for (int j = 0; j < s.n; j++) begin
    if (int'(u_mat.e_q[j]) != ref_ebar[j]) begin
      $error("%s keygen: e flop %0d is %0d, expected %0d", s.name, j, u_mat.e_q[j], ref_ebar[j]);
      errors++;
      break;
    end
  end
  $display("%s: AR_KEYGEN_SYN checked", s.name);
endtask

// AR_COMMIT for each round in the list, back to back
task automatic commit_rounds(tset_t s, int set, int rounds[$]);
  vec_t eprime [$];
  vec_t uprime [$];
  int   target;
  foreach (rounds[i]) begin
    eprime.push_back(random_vec(nv_of(s), s.z));
    uprime.push_back(random_vec(s.n, s.p));
    ref_estore[rounds[i]] = eprime[i];
    push_s(ref_commit(s, eprime[i], uprime[i]), $sformatf("%s commit %0d", s.name, rounds[i]),
           ref_v(s, eprime[i]));
  end
  target = ar_done_count + rounds.size();
  sign_done_cycles.delete();
  commit_start = cycle;
  fork
    foreach (rounds[i]) ar_command(AR_COMMIT, set, rounds[i]);
    foreach (eprime[i]) drive_ar_fz(eprime[i]);
    foreach (uprime[i]) drive_ar_fp(uprime[i]);
  join
  wait_outputs($sformatf("%s commit", s.name), target);
  $display("%s: %0d AR_COMMIT rounds checked", s.name, rounds.size());
endtask

// cel_pack reads a v buffer after its y, and the stored response two commands later writes
// that buffer again once it is taken, so each one waits for the y two commands back
task automatic issue_rounds(arith_op_e op, int set, int rounds[$], int y_base);
  foreach (rounds[i]) begin
    if ((op == AR_RESPONSE_STORED) && (i >= 2)) begin
      while (y_vectors < y_base + i - 1) @(posedge clk);
    end
    ar_command(op, set, rounds[i]);
  end
endtask

// second-loop y from the stored e', with new u'
task automatic respond_stored(tset_t s, int set, int rounds[$]);
  vec_t uprime [$];
  int   target;
  int   y_base;
  foreach (rounds[i]) begin
    uprime.push_back(random_vec(s.n, s.p));
    push_y(ref_response(s, ref_chall1[rounds[i]], ref_estore[rounds[i]], uprime[i]), $sformatf(
           "%s stored response %0d", s.name, rounds[i]), ref_v(s, ref_estore[rounds[i]]));
  end
  target = ar_done_count + rounds.size();
  y_base = y_vectors;
  fork
    issue_rounds(AR_RESPONSE_STORED, set, rounds, y_base);
    foreach (uprime[i]) drive_ar_fp(uprime[i]);
  join
  wait_outputs($sformatf("%s stored response", s.name), target);
  $display("%s: %0d stored responses checked", s.name, rounds.size());
endtask

task automatic load_chall1(tset_t s, int set, int path = 0);
  vec_t chall1;
  int   target;
  chall1 = random_vec(s.t, s.p, 1);
  foreach (chall1[i]) ref_chall1[i] = chall1[i];
  target = ar_done_count + 1;
  fork
    ar_command(AR_CHALL1_LOAD, set, 0, path);
    drive_ar_fp(chall1);
  join
  wait_outputs("chall1", target);
endtask

// distinct rounds below t, within one macro of the store when asked
function automatic void pick_rounds(tset_t s, int count, output int rounds[$], input bit low = 0);
  int used  [int];
  int limit;
  limit = (low && (s.t > 32)) ? 32 : s.t;
  rounds.delete();
  while (rounds.size() < count) begin
    int r = $urandom % limit;
    if (!used.exists(r)) begin
      used[r] = 1;
      rounds.push_back(r);
    end
  end
endfunction

// KeyGen, commits and stored responses of one set
task automatic sign_flow(tset_t s, int set, int count);
  int rounds[$];
  mat_command(MAT_CLEAR);
  ref_estore.delete();
  keygen_syn(s, set);
  pick_rounds(s, count, rounds);
  commit_rounds(s, set, rounds);
  load_chall1(s, set);
  rounds.shuffle();
  respond_stored(s, set, rounds);
endtask

// ---------------------------------------------------------------------------
// E' STORE FAULTS: macro 0 holds rounds 0 to 31
// ---------------------------------------------------------------------------
function automatic int est_local(int round, int word);
  return (round * (MAX_N / EST_ELEMS) + word) % EST_MACRO_DEPTH;
endfunction

task automatic est_flip(int round, int word, int bit_index);
  u_mat.u_estore.g_macro[0].u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_2048.u_macro.mem[est_local(
      round, word
  )][bit_index] ^= 1'b1;
endtask

task automatic est_copy(int from_round, int to_round);
  u_mat.u_estore.g_macro[0].u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_2048.u_macro.mem[est_local(
      to_round, 0
  )] = u_mat.u_estore.g_macro[0].u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_2048.u_macro.mem[
      est_local(
      from_round, 0
  )];
endtask

`define TB_EST_MEM \
  u_mat.u_estore.g_macro[0].u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_2048.u_macro.mem

// one word of macro 0 written over another, as a misaddressed macro access would leave it
task automatic est_copy_word(int from_round, int from_word, int to_round, int to_word);
  `TB_EST_MEM[est_local(to_round, to_word)] = `TB_EST_MEM[est_local(from_round, from_word)];
endtask

logic [EST_WORD_W-1:0] saved_words[MAX_N/EST_ELEMS];

// one stored response of round, then an abort; faulted when it raised the fault
task automatic store_read_faults(tset_t s, int set, int round, output bit faulted);
  int fault_before = fault_count;
  fork
    begin
      fork
        ar_command(AR_RESPONSE_STORED, set, round);
        drive_ar_fp(random_vec(s.n, s.p));
      join
    end
    begin
      while (fault_count == fault_before) @(posedge clk);
    end
    begin
      repeat (2000) @(posedge clk);
    end
  join_any
  disable fork;
  faulted = (fault_count != fault_before);
  pulse_abort();
endtask

// a stored response of round that must raise the fault
task automatic expect_store_fault(tset_t s, int set, int round, string what);
  int fault_before = fault_count;
  int done_before = ar_done_count;
  check_results = 1'b0;
  fork
    begin
      fork
        ar_command(AR_RESPONSE_STORED, set, round);
        drive_ar_fp(random_vec(s.n, s.p));
      join
    end
    begin
      while (fault_count == fault_before) @(posedge clk);
    end
    begin
      repeat (2000) @(posedge clk);
    end
  join_any
  disable fork;
  if (fault_count == fault_before) begin
    $error("%s: no fault", what);
    errors++;
  end else begin
    $display("%s: fault raised", what);
  end
  pulse_abort();
  check_results = 1'b1;
endtask

// An e' vector with one bit of the store's round register (or of its read
// word index) flipped once the vector has started, which must raise the
// fault. Both rounds that the register can then name hold written words, so
// only the register's own check can tell. The forced values are static
// variables, as a force expression must be.
logic [ROUND_W-1:0] round_flipped;
logic [N_W-1:0] word_flipped;

task automatic expect_round_flip(tset_t s, int set, int round, int bit_index, bit write,
                                 string what, input bit flip_word = 1'b0);
  int fault_before = fault_count;
  check_results = 1'b0;
  fork
    begin
      fork
        ar_command(write ? AR_COMMIT : AR_RESPONSE_STORED, set, round);
        if (write) drive_ar_fz(random_vec(nv_of(s), s.z));
        drive_ar_fp(random_vec(s.n, s.p));
      join
    end
    begin
      // A write flip lands in the first cycle in which the store holds the
      // vector's round, before its first beat is taken: the round check stops
      // after the vector's last beat, when the round is no longer used.
      if (write) begin
        while (!u_mat.u_estore.use_q) @(posedge clk);
        #1;
      end else begin
        while (!u_mat.u_estore.rd_active_q) @(posedge clk);
        @(posedge clk);
        #1;
      end
      if (flip_word) begin
        word_flipped = u_mat.u_estore.rd_word_q;
        word_flipped[bit_index] = !word_flipped[bit_index];
        force u_mat.u_estore.rd_word_q = word_flipped;
        #1 release u_mat.u_estore.rd_word_q;
      end else begin
        round_flipped = u_mat.u_estore.round_q;
        round_flipped[bit_index] = !round_flipped[bit_index];
        force u_mat.u_estore.round_q = round_flipped;
        #1 release u_mat.u_estore.round_q;
      end
      while (fault_count == fault_before) @(posedge clk);
    end
    begin
      repeat (2000) @(posedge clk);
    end
  join_any
  disable fork;
  if (fault_count == fault_before) begin
    $error("%s: no fault", what);
    errors++;
  end else begin
    $display("%s: fault raised", what);
  end
  pulse_abort();
  check_results = 1'b1;
endtask

// The round in cel_arith's command register flipped after the take and before
// the e' vector starts. The store must see it against the parity sent with the
// start, since the other round named holds written words.
task automatic expect_command_round_flip(tset_t s, int set, int round, int bit_index, bit write,
                                         string what);
  int fault_before = fault_count;
  check_results = 1'b0;
  fork
    begin
      fork
        ar_command(write ? AR_COMMIT : AR_RESPONSE_STORED, set, round);
        if (write) drive_ar_fz(random_vec(nv_of(s), s.z));
        drive_ar_fp(random_vec(s.n, s.p));
      join
    end
    begin
      do @(posedge clk); while (!(ar_cmd_valid && ar_cmd_ready));
      #1;
      round_flipped = u_arith.u_front.round_q;
      round_flipped[bit_index] = !round_flipped[bit_index];
      force u_arith.u_front.round_q = round_flipped;
      #1 release u_arith.u_front.round_q;
      while (fault_count == fault_before) @(posedge clk);
    end
    begin
      repeat (2000) @(posedge clk);
    end
  join_any
  disable fork;
  if (fault_count == fault_before) begin
    $error("%s: no fault", what);
    errors++;
  end else begin
    $display("%s: fault raised", what);
  end
  pulse_abort();
  check_results = 1'b1;
endtask

// The round in cel_arith's command register flipped just after the chall1
// read is issued, when an e' read has also started for AR_RESPONSE_STORED. Bit 0 then
// picks the other round's chall1 from the captured word, and the store has
// already checked its round, so only the command register's own check can
// tell. AR_VERIFY_ZERO gets no y or v, as the fault is due before it takes y.
task automatic expect_live_round_flip(tset_t s, int set, int round, arith_op_e op, int bit_index,
                                      string what);
  int fault_before = fault_count;
  check_results = 1'b0;
  fork
    begin
      fork
        ar_command(op, set, round);
        if (op == AR_RESPONSE) drive_ar_fz(random_vec(nv_of(s), s.z));
        if (op != AR_VERIFY_ZERO) drive_ar_fp(random_vec(s.n, s.p));
      join
      // AR_VERIFY_ZERO has no input to drive, so this branch must not end first
      while (fault_count == fault_before) @(posedge clk);
    end
    begin
      do @(posedge clk); while (!u_arith.u_front.ch1_read_o);
      #1;
      // cel_mat registers the start at its port, so the store may take it in this cycle
      if ((op == AR_RESPONSE_STORED) &&
          !(u_mat.u_estore.rd_active_q || (u_mat.ep_start_q && u_mat.ep_start_cfg_q.read))) begin
        $error("%s: the e' read had not started at the flip", what);
        errors++;
      end
      round_flipped = u_arith.u_front.round_q;
      round_flipped[bit_index] = !round_flipped[bit_index];
      force u_arith.u_front.round_q = round_flipped;
      #1 release u_arith.u_front.round_q;
      while (fault_count == fault_before) @(posedge clk);
    end
    begin
      repeat (2000) @(posedge clk);
    end
  join_any
  disable fork;
  if (fault_count == fault_before) begin
    $error("%s: no fault", what);
    errors++;
  end else begin
    $display("%s: fault raised", what);
  end
  pulse_abort();
  check_results = 1'b1;
endtask

// The index carried beside a read, which sets the beat's count and last flag,
// flipped at one stage of the read pipeline while that stage holds a word.
logic [1:0][N_W-1:0] index_flipped;

task automatic expect_index_flip(tset_t s, int set, int round, int stage, int bit_index,
                                 string what);
  int fault_before = fault_count;
  check_results = 1'b0;
  fork
    begin
      fork
        ar_command(AR_RESPONSE_STORED, set, round);
        drive_ar_fp(random_vec(s.n, s.p));
      join
    end
    begin
      do begin
        @(posedge clk);
        #1;
      end while (!u_mat.u_estore.rd_stage_q[stage]);
      index_flipped = u_mat.u_estore.rd_index_q;
      index_flipped[stage][bit_index] = !index_flipped[stage][bit_index];
      force u_mat.u_estore.rd_index_q = index_flipped;
      #1 release u_mat.u_estore.rd_index_q;
      while (fault_count == fault_before) @(posedge clk);
    end
    begin
      repeat (2000) @(posedge clk);
    end
  join_any
  disable fork;
  if (fault_count == fault_before) begin
    $error("%s: no fault", what);
    errors++;
  end else begin
    $display("%s: fault raised", what);
  end
  pulse_abort();
  check_results = 1'b1;
endtask

task automatic test_store_faults(tset_t s, int set);
  int rounds[$];
  int sec_before, fault_before;
  mat_command(MAT_CLEAR);
  ref_estore.delete();
  keygen_syn(s, set);
  pick_rounds(s, 4, rounds, 1'b1);
  commit_rounds(s, set, rounds);
  load_chall1(s, set);

  // a round never written since the clear
  begin
    int unwritten = 0;
    while (ref_estore.exists(unwritten)) unwritten++;
    expect_store_fault(s, set, unwritten, "unwritten round");
  end

  // one flipped bit is corrected, in data and in the flag
  sec_before   = sec_count;
  fault_before = fault_count;
  est_flip(rounds[0], 0, 3);
  est_flip(rounds[1], 0, EST_DATA_W);
  respond_stored(s, set, rounds[0:1]);
  if ((sec_count < sec_before + 2) || (fault_count != fault_before)) begin
    $error("single-bit flips in the e' store: %0d corrections, %0d faults", sec_count - sec_before,
           fault_count - fault_before);
    errors++;
  end else begin
    $display("single-bit flips in the e' store corrected");
  end
  est_flip(rounds[0], 0, 3);
  est_flip(rounds[1], 0, EST_DATA_W);

  // two flipped bits
  est_flip(rounds[2], 0, 1);
  est_flip(rounds[2], 0, EST_WORD_W - 1);
  expect_store_fault(s, set, rounds[2], "double-bit flip in the e' store");

  // a word written at another address reads as a fault, not as data
  est_copy(rounds[0], rounds[3]);
  expect_store_fault(s, set, rounds[3], "misaddressed e' word");

  // the round register flipped in a read and in a write, between two written rounds
  begin
    int pair[$];
    pair.push_back(2 * ($urandom % (((s.t < 32) ? s.t : 32) / 2)));
    pair.push_back(pair[0] + 1);
    commit_rounds(s, set, pair);
    expect_round_flip(s, set, pair[0], 0, 1'b0, "round flipped in an e' read");
    expect_round_flip(s, set, pair[1], 0, 1'b1, "round flipped in an e' write");
    expect_round_flip(s, set, pair[0], 1, 1'b0, "read word index flipped in an e' read", 1'b1);
    expect_command_round_flip(s, set, pair[0], 0, 1'b0, "command round flipped before an e' read");
    expect_command_round_flip(s, set, pair[1], 0, 1'b1, "command round flipped before an e' write");
    expect_live_round_flip(s, set, pair[0], AR_RESPONSE_STORED, 0,
                           "command round flipped after an e' read started");
    expect_live_round_flip(s, set, pair[1], AR_RESPONSE, 0, "command round flipped in AR_RESPONSE");
    expect_live_round_flip(s, set, pair[0], AR_VERIFY_ZERO, 0,
                           "command round flipped in AR_VERIFY_ZERO");
    expect_index_flip(s, set, pair[0], 1, 0, "read index flipped beside a stored word");
    expect_index_flip(s, set, pair[0], 0, 1, "read index flipped beside a requested word");
  end

  // the clear resets every written flag
  mat_command(MAT_CLEAR);
  expect_store_fault(s, set, rounds[0], "read after MAT_CLEAR");
endtask

// A stored response of a round whose word was written at another address must fault for
// every pair of addresses, not only for addresses a bit or two apart: whole rounds copied
// over each other, and words of one round copied over each other.
task automatic test_store_misaddress(tset_t s, int set);
  int rounds[$];
  int words;
  int tried = 0;
  int missed = 0;
  bit faulted;
  words = (nv_of(s) + EST_ELEMS - 1) / EST_ELEMS;
  mat_command(MAT_CLEAR);
  ref_estore.delete();
  keygen_syn(s, set);
  for (int r = 0; r < s.t && r < 32; r++) rounds.push_back(r);
  commit_rounds(s, set, rounds);
  load_chall1(s, set);
  check_results = 1'b0;
  foreach (rounds[from]) begin
    foreach (rounds[to]) begin
      if (from == to) continue;
      for (int w = 0; w < words; w++) begin
        saved_words[w] = `TB_EST_MEM[est_local(rounds[to], w)];
        est_copy_word(rounds[from], w, rounds[to], w);
      end
      tried++;
      store_read_faults(s, set, rounds[to], faulted);
      if (!faulted) begin
        $error("round %0d copied over round %0d: no fault", rounds[from], rounds[to]);
        missed++;
      end
      for (int w = 0; w < words; w++) `TB_EST_MEM[est_local(rounds[to], w)] = saved_words[w];
    end
  end
  for (int r = 0; r < 4; r++) begin
    for (int from = 0; from < words; from ++) begin
      for (int to = 0; to < words; to++) begin
        if (from == to) continue;
        saved_words[0] = `TB_EST_MEM[est_local(rounds[r], to)];
        est_copy_word(rounds[r], from, rounds[r], to);
        tried++;
        store_read_faults(s, set, rounds[r], faulted);
        if (!faulted) begin
          $error("round %0d word %0d copied over word %0d: no fault", rounds[r], from, to);
          missed++;
        end
        `TB_EST_MEM[est_local(rounds[r], to)] = saved_words[0];
      end
    end
  end
  check_results = 1'b1;
  errors += missed;
  $display("%s: %0d of %0d misaddressed e' store reads raised the fault", s.name, tried - missed,
           tried);
  // the restored store reads back as before
  respond_stored(s, set, rounds[0:3]);
endtask

// AR_CLEAR and MAT_CLEAR leave no secret behind
task automatic test_clears(tset_t s, int set);
  int   target;
  int   nonzero;
  vec_t u;
  sign_flow(s, set, 3);
  target = ar_done_count + 1;
  ar_command(AR_CLEAR, set, 0);
  wait_outputs("AR_CLEAR", target);
  nonzero = 0;
  for (int c = 0; c < MAX_N; c++) begin
    if (u_arith.id_row_q[c] != 0) nonzero++;
    for (int b = 0; b < 2; b++) begin
      if (u_arith.ybank_q[b][c] != 0 || u_arith.sbank_q[b][c] != 0 || u_arith.zvec_q[b][c] != 0) begin
        nonzero++;
      end
    end
  end
  // chall1 reads as zero, so y = u'
  u = random_vec(s.n, s.p);
  push_y(u, "response after AR_CLEAR");
  target = ar_done_count + 1;
  fork
    ar_command(AR_RESPONSE, set, $urandom % s.t);
    drive_ar_fp(u);
    drive_ar_fz(random_vec(nv_of(s), s.z));
  join
  wait_outputs("response after AR_CLEAR", target);
  mat_command(MAT_CLEAR);
  for (int c = 0; c < MAX_N; c++) begin
    if (u_mat.e_q[c] != 0 || u_mat.vbuf_q[0][c] != 0 || u_mat.vbuf_q[1][c] != 0) nonzero++;
  end
  if (nonzero != 0) begin
    $error("%0d vector elements left after AR_CLEAR and MAT_CLEAR", nonzero);
    errors++;
  end else begin
    $display("AR_CLEAR and MAT_CLEAR zeroed every vector");
  end
endtask

// SHAKE cycles of one Sign round of the largest sets, from the throughput budget
localparam int unsigned SHAKE_ROUND_CYCLES = 190;

// AR_COMMIT back to back with e' and u' at a fixed rate and no backpressure. From eight lanes
// on, a round in steady state must fit in the SHAKE time of a round.
task automatic measure_commit(tset_t s, int set, int per_cycle);
  int rounds[$];
  int per_round;
  int saved_gap = gap_pct;
  int saved_ready = ready_pct;
  gap_pct = 0;
  ready_pct = 100;
  full_beats = 1'b1;
  full_count = per_cycle;
  mat_command(MAT_CLEAR);
  keygen_syn(s, set);
  pick_rounds(s, 6, rounds);
  repeat (10) @(posedge clk);
  commit_rounds(s, set, rounds);
  if (sign_done_cycles.size() < 6) begin
    $error("%s: %0d AR_COMMIT done pulses, expected 6", s.name, sign_done_cycles.size());
    errors++;
  end else begin
    per_round = (sign_done_cycles[5] - sign_done_cycles[0]) / 5;
    $display(
        "CYCLES %s LANES=%0d: AR_COMMIT with %0d e' and %0d u' per cycle, %0d cycles from command to the first done, %0d per round back to back (SHAKE round %0d)",
        s.name, LANES, per_cycle, per_cycle, sign_done_cycles[0] - commit_start, per_round,
        SHAKE_ROUND_CYCLES);
    if ((LANES >= 8) && (per_round > SHAKE_ROUND_CYCLES)) begin
      $error("%s LANES=%0d: %0d cycles per AR_COMMIT round, more than the SHAKE round of %0d",
             s.name, LANES, per_round, SHAKE_ROUND_CYCLES);
      errors++;
    end
  end
  gap_pct = saved_gap;
  ready_pct = saved_ready;
  full_beats = 1'b0;
  full_count = ELEMS_PER_BEAT;
endtask

task automatic test_sign();
  tset_t sets[5] = '{TINY_R, TINY_G, SMALL_G, SMALL_R, EDGE_G2};
  int slots[5] = '{0, 1, 1, 0, 3};
  int counts[5] = '{6, 6, 4, 4, 3};
  load_and_check(0, TINY_R);
  load_and_check(1, TINY_G);
  load_and_check(3, EDGE_R);
  foreach (sets[i]) begin
    // the n = 255 set runs in the simulator only, to keep the Verilator run short
    if (short_run && (sets[i].n > 32)) continue;
    expand_bank(sets[i], slots[i]);
    sign_flow(sets[i], slots[i], counts[i]);
  end
  expand_bank(TINY_R, 0);
  test_store_faults(TINY_R, 0);
  test_store_misaddress(TINY_R, 0);
  expand_bank(TINY_G, 1);
  test_clears(TINY_G, 1);
endtask

// AR_RESPONSE_STORED back to back with u' at four per cycle and no backpressure
task automatic measure_stored(tset_t s, int set);
  int rounds[$];
  int saved_gap = gap_pct;
  int saved_ready = ready_pct;
  mat_command(MAT_CLEAR);
  ref_estore.delete();
  keygen_syn(s, set);
  pick_rounds(s, 6, rounds);
  commit_rounds(s, set, rounds);
  load_chall1(s, set);
  gap_pct = 0;
  ready_pct = 100;
  full_beats = 1'b1;
  repeat (10) @(posedge clk);
  sign_done_cycles.delete();
  commit_start = cycle;
  respond_stored(s, set, rounds);
  if (sign_done_cycles.size() < 6) begin
    $error("%s: %0d AR_RESPONSE_STORED done pulses, expected 6", s.name, sign_done_cycles.size());
    errors++;
  end else begin
    $display(
        "CYCLES %s LANES=%0d: AR_RESPONSE_STORED with 4 u' per cycle, %0d cycles from command to the first done, %0d per round back to back",
        s.name, LANES, sign_done_cycles[0] - commit_start,
        (sign_done_cycles[5] - sign_done_cycles[0]) / 5);
  end
  gap_pct = saved_gap;
  ready_pct = saved_ready;
  full_beats = 1'b0;
endtask

// The second loop's stream order. Each round's sponge squeezes the e'_G bytes, which are
// dropped, then the u' budget into FIFO P, and y of round r - 1 is absorbed only after the
// squeeze of round r. FIFO P holds less than a u' budget, so that squeeze ends only once
// cel_arith has taken the u' elements of the rest. v is not packed in the second loop, so it
// is not checked here. From eight lanes on a round must fit in the SHAKE time of a round.
localparam int unsigned FIFO_P_BYTES = 512;
localparam int unsigned SQUEEZE_LEAD = 50;  // e'_G bytes at 8 a cycle, and a permutation
localparam int unsigned STREAM_ROUNDS = 8;

task automatic measure_stream(tset_t s, int set);
  int   rounds[$];
  vec_t uprime[$];
  int wp, u_held, y_base, fp_base, target, per_round;
  int saved_gap = gap_pct;
  int saved_ready = ready_pct;
  wp = $clog2(s.p);
  u_held = (((2 * s.n * wp + 7) / 8 + 16) - FIFO_P_BYTES) * 8 / wp;
  mat_command(MAT_CLEAR);
  ref_estore.delete();
  keygen_syn(s, set);
  pick_rounds(s, STREAM_ROUNDS, rounds);
  commit_rounds(s, set, rounds);
  load_chall1(s, set);
  foreach (rounds[i]) begin
    uprime.push_back(random_vec(s.n, s.p));
    push_y(ref_response(s, ref_chall1[rounds[i]], ref_estore[rounds[i]], uprime[i]), $sformatf(
           "%s stream response %0d", s.name, rounds[i]));
  end
  gap_pct = 0;
  ready_pct = 100;
  full_beats = 1'b1;
  check_v = 1'b0;
  repeat (10) @(posedge clk);
  target = ar_done_count + rounds.size();
  y_base = y_vectors;
  fp_base = fp_elements;
  y_hold_from = y_base;
  sign_done_cycles.delete();
  fork
    foreach (rounds[i]) ar_command(AR_RESPONSE_STORED, set, rounds[i]);
    begin
      foreach (uprime[i]) begin
        if (i >= 2) begin
          while (y_vectors < y_base + i - 1) @(posedge clk);
          repeat (SQUEEZE_LEAD) @(posedge clk);
        end
        drive_ar_fp(uprime[i]);
      end
    end
    begin
      for (int i = 1; i < rounds.size(); i++) begin
        while (fp_elements < fp_base + i * s.n + u_held) @(posedge clk);
        y_hold_from = y_base + i;
      end
      while (fp_elements < fp_base + rounds.size() * s.n) @(posedge clk);
      y_hold_from = -1;
    end
  join
  wait_outputs($sformatf("%s stream response", s.name), target);
  y_hold_from = -1;
  check_v = 1'b1;
  if (sign_done_cycles.size() < STREAM_ROUNDS) begin
    $error("%s: %0d AR_RESPONSE_STORED done pulses, expected %0d", s.name, sign_done_cycles.size(),
           STREAM_ROUNDS);
    errors++;
  end else begin
    per_round = (sign_done_cycles[STREAM_ROUNDS-1] - sign_done_cycles[2]) / (STREAM_ROUNDS - 3);
    $display(
        "CYCLES %s LANES=%0d: AR_RESPONSE_STORED in the second loop's stream order, %0d per round (SHAKE round %0d)",
        s.name, LANES, per_round, SHAKE_ROUND_CYCLES);
    if ((LANES >= 8) && (per_round > SHAKE_ROUND_CYCLES)) begin
      $error(
          "%s LANES=%0d: %0d cycles per stored response round in stream order, more than the SHAKE round of %0d",
          s.name, LANES, per_round, SHAKE_ROUND_CYCLES);
      errors++;
    end
  end
  gap_pct = saved_gap;
  ready_pct = saved_ready;
  full_beats = 1'b0;
endtask

task automatic test_sign_large();
  tset_t sets[2] = '{LARGE_R, LARGE_G};
  load_and_check(2, LARGE_R);
  foreach (sets[i]) begin
    expand_bank(sets[i], 2);
    sign_flow(sets[i], 2, 3);
    for (int rate = 4; rate >= 2; rate -= 2) measure_commit(sets[i], 2, rate);
    measure_stored(sets[i], 2);
    measure_stream(sets[i], 2);
  end
  test_store_faults(LARGE_G, 2);
endtask
