// Unit testbench of cel_tree: Verify-side rebuild, Sign-side trees and path release.
module tb #(
    parameter int unsigned PATHS = 1
);
  import cel_pkg::*;

  // REFERENCE AND SPONGE (C)
  import "DPI-C" function int tb_ref_build(
    input int fast,
    input int lb,
    input int t,
    input int w,
    input int mode,
    input int seed
  );
  import "DPI-C" function int tb_ref_depth();
  import "DPI-C" function int tb_ref_chall2(input int i);
  import "DPI-C" function int tb_ref_starts(input int i);
  import "DPI-C" function int tb_ref_cover(input int i);
  import "DPI-C" function int tb_ref_body(
    input int resp_bytes,
    input int w
  );
  import "DPI-C" function int tb_ref_body_byte(input int k);
  import "DPI-C" function int tb_ref_root_seed(input int k);
  import "DPI-C" function int tb_ref_salt(input int k);
  import "DPI-C" function int tb_ref_root(input int k);
  import "DPI-C" function int tb_ref_cmt0(
    input int i,
    input int k
  );
  import "DPI-C" function int tb_ref_seed(
    input int i,
    input int k
  );
  import "DPI-C" function int tb_ref_pair(
    input int i,
    input int k
  );
  import "DPI-C" function void tb_scratch_set(
    input int k,
    input int v
  );
  import "DPI-C" function void tb_scratch_hash(
    input int shake256,
    input int inlen,
    input int ds,
    input int outlen
  );
  import "DPI-C" function int tb_scratch_out(input int k);
  import "DPI-C" function void tb_sp_begin(
    input int resume,
    input int ctx
  );
  import "DPI-C" function void tb_sp_absorb(input int b);
  import "DPI-C" function void tb_sp_suspend(input int ctx);
  import "DPI-C" function void tb_sp_finish(
    input int shake256,
    input int append_ds,
    input int ds,
    input int outlen
  );
  import "DPI-C" function int tb_sp_out(input int k);

  localparam int unsigned CMD_TIMEOUT = 100000;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT
  logic abort;
  set_cfg_t cfg;
  logic cmd_valid;
  logic cmd_ready;
  tree_cmd_t cmd;
  logic done;
  logic equal;
  logic equal_n;
  logic [PATHS-1:0] shake_cmd_valid;
  logic [PATHS-1:0] shake_cmd_ready;
  shake_cmd_t shake_cmd;
  logic [PATHS-1:0] shake_done;
  logic pack_valid;
  logic pack_ready;
  bs_beat_t pack_beat;
  logic rng_valid;
  logic rng_ready;
  bs_beat_t rng_beat;
  logic [PATHS-1:0] sqz_valid;
  logic [PATHS-1:0] sqz_ready;
  bs_beat_t [PATHS-1:0] sqz_beat;
  logic abs_valid;
  logic abs_ready;
  logic abs_ready_q;
  bs_beat_t abs_beat;
  logic [PATHS-1:0] ff_valid;
  logic [PATHS-1:0] ff_ready;
  logic [PATHS-1:0] ff_ready_q;
  ff_beat_t [PATHS-1:0] ff_beat;
  logic out_valid;
  logic out_ready;
  bs_beat_t out_beat;
  logic [MAX_T-1:0] chall2;
  logic [DIGEST_W-1:0] salt_verify;
  logic [DIGEST_W-1:0] salt_sign;
  logic sweep_done;
  logic fault;
  logic tree_fault;
  logic tree_ded;

  // any fault of the unit, whichever alarm cause it maps to
  assign fault = tree_fault || tree_ded;
  logic sec;

  cel_tree #(
      .PATHS(PATHS)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort),
      .cfg_i            (cfg),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .done_o           (done),
      .equal_o          (equal),
      .equal_n_o        (equal_n),
      .shake_cmd_valid_o(shake_cmd_valid),
      .shake_cmd_ready_i(shake_cmd_ready),
      .shake_cmd_o      (shake_cmd),
      .shake_done_i     (shake_done),
      .pack_valid_i     (pack_valid),
      .pack_ready_o     (pack_ready),
      .pack_i           (pack_beat),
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
      .out_valid_o      (out_valid),
      .out_ready_i      (out_ready),
      .out_o            (out_beat),
      .chall2_i         (chall2),
      .salt_verify_o    (salt_verify),
      .salt_sign_o      (salt_sign),
      .sweep_done_o     (sweep_done),
      .fault_o          (tree_fault),
      .ded_o            (tree_ded),
      .sec_o            (sec)
  );

  // TEST STATE
  int errors = 0;
  int checks = 0;
  int stall_pct = 0;
  int lb;
  int done_count = 0;
  logic last_equal;
  bit flush;
  bit expect_secret = 1'b0;  // sponge commands of the side under test
  int sec_count = 0;
  longint cycle = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic bit stall();
    return ($urandom_range(0, 99) < stall_pct);
  endfunction

  // BYTE SOURCES
  // Transfers are queued byte by byte with a last flag on their final byte.
  byte unsigned pack_bytes[$];
  bit pack_last[$];
  byte unsigned sqz_bytes[PATHS][$];  // per core
  bit sqz_last[PATHS][$];
  byte unsigned rng_bytes[$];
  bit rng_last[$];

  function automatic bs_beat_t next_beat(ref byte unsigned bytes[$], ref bit last[$]);
    bs_beat_t beat;
    beat = '0;
    while (bytes.size() > 0 && beat.nbytes < 8) begin
      beat.data[beat.nbytes*8+:8] = bytes.pop_front();
      beat.nbytes++;
      if (last.pop_front()) begin
        beat.last = 1'b1;
        break;
      end
    end
    return beat;
  endfunction

  function automatic bs_beat_t next_sqz_beat(input int c);
    bs_beat_t beat;
    beat = '0;
    while (sqz_bytes[c].size() > 0 && beat.nbytes < 8) begin
      beat.data[beat.nbytes*8+:8] = sqz_bytes[c].pop_front();
      beat.nbytes++;
      if (sqz_last[c].pop_front()) begin
        beat.last = 1'b1;
        break;
      end
    end
    return beat;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush) begin
      pack_valid <= 1'b0;
      sqz_valid  <= '0;
      rng_valid  <= 1'b0;
    end else begin
      if (!rng_valid || rng_ready) begin
        if (rng_bytes.size() > 0 && !stall()) begin
          rng_beat  <= next_beat(rng_bytes, rng_last);
          rng_valid <= 1'b1;
        end else begin
          rng_valid <= 1'b0;
        end
      end
      if (!pack_valid || pack_ready) begin
        if (pack_bytes.size() > 0 && !stall()) begin
          pack_beat  <= next_beat(pack_bytes, pack_last);
          pack_valid <= 1'b1;
        end else begin
          pack_valid <= 1'b0;
        end
      end
      for (int c = 0; c < PATHS; c++) begin
        if (!sqz_valid[c] || sqz_ready[c]) begin
          if (sqz_bytes[c].size() > 0 && !stall()) begin
            sqz_beat[c]  <= next_sqz_beat(c);
            sqz_valid[c] <= 1'b1;
          end else begin
            sqz_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  task automatic push_pack(input byte unsigned data[], input int n);
    for (int k = 0; k < n; k++) begin
      pack_bytes.push_back(data[k]);
      pack_last.push_back(k == n - 1);
    end
  endtask

  task automatic push_rng(input byte unsigned data[], input int n);
    for (int k = 0; k < n; k++) begin
      rng_bytes.push_back(data[k]);
      rng_last.push_back(k == n - 1);
    end
  endtask

  task automatic push_sqz(input byte unsigned data[], input int n, input int core = 0);
    for (int k = 0; k < n; k++) begin
      sqz_bytes[core].push_back(data[k]);
      sqz_last[core].push_back(k == n - 1);
    end
  endtask

  function automatic int sqz_pending();
    int n = 0;
    for (int c = 0; c < PATHS; c++) n += sqz_bytes[c].size();
    return n;
  endfunction

  typedef enum logic [2:0] {
    RS_IDLE,
    RS_ABSORB,
    RS_SQUEEZE,
    RS_DRAIN,
    RS_DONE
  } rs_state_e;

  rs_state_e rs_state[PATHS];  // per core


  // SINKS
  byte unsigned abs_bytes[$];
  bit abs_last[$];
  byte unsigned out_bytes[$];
  bit out_last[$];
  ff_beat_t ff_beats[PATHS][$];  // per core
  shake_cmd_t sponge_cmds[PATHS][$];  // per core
  bit [PATHS-1:0] ff_hold = '0;  // a core that takes no fast-forward beat
  bit sponge_hold = 1'b0;  // the sponge takes no command
  int sponge_on_core[PATHS];

  function automatic int sponge_pending();
    int n = 0;
    for (int c = 0; c < PATHS; c++) n += sponge_cmds[c].size();
    return n;
  endfunction

  function automatic int ff_pending();
    int n = 0;
    for (int c = 0; c < PATHS; c++) n += ff_beats[c].size();
    return n;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_ready_q <= 1'b0;
      out_ready <= 1'b0;
      ff_ready_q <= '0;
      shake_cmd_ready <= '0;
    end else begin
      if (abs_valid && abs_ready) begin
        for (int k = 0; k < abs_beat.nbytes; k++) begin
          abs_bytes.push_back(abs_beat.data[k*8+:8]);
          abs_last.push_back(abs_beat.last && (k == abs_beat.nbytes - 1));
        end
      end
      if (out_valid && out_ready) begin
        for (int k = 0; k < out_beat.nbytes; k++) begin
          out_bytes.push_back(out_beat.data[k*8+:8]);
          out_last.push_back(out_beat.last && (k == out_beat.nbytes - 1));
        end
      end
      for (int c = 0; c < PATHS; c++) begin
        if (ff_valid[c] && ff_ready[c]) ff_beats[c].push_back(ff_beat[c]);
        if (shake_cmd_valid[c] && shake_cmd_ready[c]) sponge_cmds[c].push_back(shake_cmd);
      end
      abs_ready_q <= !stall();
      out_ready <= !stall();
      for (int c = 0; c < PATHS; c++) ff_ready_q[c] <= !stall();
      // like the sponge, take a command only once the last output has left
      for (int c = 0; c < PATHS; c++) begin
        shake_cmd_ready[c] <= !stall() && !sponge_hold && (rs_state[c] == RS_IDLE) &&
            (sponge_cmds[c].size() == 0) && !(shake_cmd_valid[c] && shake_cmd_ready[c]) &&
            (sqz_bytes[c].size() == 0) && !sqz_valid[c];
      end
    end
  end

  // POP MEETS A READ RETURN
  // In the meet suite the sponge holds back a tree-builder beat that would pop
  // a node until the operand queue holds one node and the next node's read
  // returns in the same cycle, or until MEET_PATIENCE cycles have passed.
  localparam int MEET_PATIENCE = 24;
  bit meet_mode = 1'b0;
  int meet_wait = 0;
  int meets = 0;
  logic meet_now;
  logic build_ff;
  logic build_abs_pop;

  assign meet_now = dut.u_sign.u_build.mem_rvalid_i && (dut.u_sign.u_build.fifo_count_q == 2'd1);
  assign build_ff = dut.u_sign.u_build.ff_valid_o && !dut.u_sign.u_build.need_two;
  assign build_abs_pop = dut.u_sign.u_build.abs_valid_o && dut.u_sign.u_build.node_end;
  assign ff_ready[0] = ff_ready_q[0] && !ff_hold[0] &&
      (!meet_mode || !build_ff || meet_now || (meet_wait >= MEET_PATIENCE));
  for (genvar c = 1; c < PATHS; c++) begin : g_ff_ready
    assign ff_ready[c] = ff_ready_q[c] && !ff_hold[c];
  end
  assign abs_ready = abs_ready_q &&
      (!meet_mode || !build_abs_pop || meet_now || (meet_wait >= MEET_PATIENCE));

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      meet_wait <= 0;
    end else begin
      if ((build_ff && !ff_ready) || (build_abs_pop && !abs_ready)) meet_wait <= meet_wait + 1;
      else meet_wait <= 0;
      if (dut.u_sign.u_build.pop_one && meet_now) meets++;
    end
  end

  // SPONGE RESPONDER
  // Runs the tree's own sponge commands with OpenSSL SHAKE, one at a time on each core. A
  // fast-forward command is absorbed and finished in the cycle its beat arrives, so the cores
  // never share the reference sponge. With two paths the Verify side hashes fast-forward inputs
  // on core 1, and every sponge command that absorbs the byte stream runs on core 0. SeedLeaves
  // alternates its steps between the cores: truncated step j on core j mod 2, fast group g on
  // core g mod 2 after the middle seeds on core 0. TreeRoot runs on core 0.
  shake_cmd_t rs_cmd[PATHS];
  int rs_delay[PATHS];
  int sponge_calls = 0;
  int both_busy = 0;  // cycles in which every core runs a Sign-side command
  int split_overlap = 0;  // of those, within SeedLeaves
  int split_cases = 0;  // SeedLeaves runs with steps for both cores

  function automatic int sponge_core_wanted(input shake_cmd_t c);
    int ds;
    ds = int'(c.ds);
    if (PATHS == 1 || c.src == ABS_TREE) return 0;
    if (!expect_secret) return 1;
    if (ds >= int'(DS_HASH_BASE)) return 0;
    if (cfg.desc.tree == TREE_FAST) return (ds == 0) ? 0 : (ds - 1) % 2;
    return ds % 2;
  endfunction

  function automatic bit stream_sponge_open(input int core);
    for (int c = 0; c < PATHS; c++) begin
      if (c != core && rs_state[c] inside {RS_ABSORB, RS_SQUEEZE} && rs_cmd[c].src == ABS_TREE) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void sponge_output(input int c);
    if (rs_cmd[c].suspend) begin
      tb_sp_suspend(int'(rs_cmd[c].ctx));
    end else begin
      tb_sp_finish(int'(rs_cmd[c].shake256), int'(rs_cmd[c].append_ds), int'(rs_cmd[c].ds),
                   int'(rs_cmd[c].len0));
      if (rs_cmd[c].dst0 == SQZ_TREE) begin
        for (int k = 0; k < int'(rs_cmd[c].len0); k++) begin
          sqz_bytes[c].push_back(byte'(tb_sp_out(k)));
          sqz_last[c].push_back(k == int'(rs_cmd[c].len0) - 1);
        end
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush) begin
      for (int c = 0; c < PATHS; c++) rs_state[c] <= RS_IDLE;
      shake_done <= '0;
    end else begin
      shake_done <= '0;
      if (expect_secret) begin
        bit all_busy;
        all_busy = 1'b1;
        for (int c = 0; c < PATHS; c++) if (rs_state[c] == RS_IDLE) all_busy = 1'b0;
        if (all_busy) both_busy++;
      end
      for (int c = 0; c < PATHS; c++) begin
        unique case (rs_state[c])
          RS_IDLE: begin
            if (sponge_cmds[c].size() > 0) begin
              rs_cmd[c] = sponge_cmds[c].pop_front();
              sponge_calls++;
              sponge_on_core[c]++;
              if (rs_cmd[c].secret != expect_secret) begin
                fail($sformatf("sponge command with secret %0b, want %0b", rs_cmd[c].secret,
                               expect_secret));
              end
              if (c != sponge_core_wanted(rs_cmd[c])) begin
                fail($sformatf("sponge command with source %0d and ds %0h on core %0d, want core %0d",
                               rs_cmd[c].src, rs_cmd[c].ds, c, sponge_core_wanted(rs_cmd[c])));
              end
              if (rs_cmd[c].src == ABS_TREE) begin
                tb_sp_begin(int'(rs_cmd[c].resume), int'(rs_cmd[c].ctx));
              end
              rs_state[c] <= RS_ABSORB;
            end
          end
          RS_ABSORB: begin
            if (rs_cmd[c].src == ABS_TREE_FF) begin
              if (ff_beats[c].size() > 0) begin
                ff_beat_t b;
                b = ff_beats[c].pop_front();
                if (stream_sponge_open(c)) begin
                  fail($sformatf("core %0d hashes while another core absorbs the byte stream", c));
                end
                tb_sp_begin(int'(rs_cmd[c].resume), int'(rs_cmd[c].ctx));
                for (int k = 0; k < b.nbytes; k++) tb_sp_absorb(int'(b.data[k*8+:8]));
                sponge_output(c);
                rs_delay[c] <= $urandom_range(0, 3);
                rs_state[c] <= RS_DRAIN;
              end
            end else if (rs_cmd[c].src == ABS_TREE) begin
              while (abs_bytes.size() > 0) begin
                bit l;
                tb_sp_absorb(int'(abs_bytes.pop_front()));
                l = abs_last.pop_front();
                if (l) begin
                  rs_state[c] <= RS_SQUEEZE;
                  break;
                end
              end
            end else begin
              fail($sformatf("tree sponge command with source %0d", rs_cmd[c].src));
              rs_state[c] <= RS_SQUEEZE;
            end
          end
          RS_SQUEEZE: begin
            sponge_output(c);
            rs_delay[c] <= $urandom_range(0, 3);
            rs_state[c] <= RS_DRAIN;
          end
          RS_DRAIN: begin
            if (sqz_bytes[c].size() == 0 && !sqz_valid[c]) begin
              if (rs_delay[c] == 0) rs_state[c] <= RS_DONE;
              else rs_delay[c] <= rs_delay[c] - 1;
            end
          end
          RS_DONE: begin
            shake_done[c] <= 1'b1;
            rs_state[c]   <= RS_IDLE;
          end
          default: rs_state[c] <= RS_IDLE;
        endcase
      end
    end
  end

  // DONE MONITOR
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni && sec) sec_count++;
    if (rst_ni && done) begin
      done_count++;
      last_equal = equal;
      if (equal_n == equal) fail($sformatf("equal %0b with complement %0b", equal, equal_n));
    end
  end

  // SPONGE DONES OWED
  // The tree's done must follow the sponge's done of every sponge command it issued, on each
  // core. The sponge's done is registered at the port, so a done in the same cycle counts as
  // early. An abort drops the commands that the responder had not finished.
  int sponge_owed[PATHS];
  int owed_checks = 0;  // dones of commands that issued sponge commands
  bit command_used_sponge = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni || abort || flush) begin
      foreach (sponge_owed[c]) sponge_owed[c] = 0;
      command_used_sponge = 1'b0;
    end else begin
      if (done) begin
        for (int c = 0; c < PATHS; c++) begin
          if (sponge_owed[c] != 0) begin
            fail($sformatf("tree done with %0d sponge dones of core %0d still owed",
                           sponge_owed[c], c));
          end
        end
        if (command_used_sponge) owed_checks++;
        command_used_sponge = 1'b0;
      end
      for (int c = 0; c < PATHS; c++) begin
        if (shake_cmd_valid[c] && shake_cmd_ready[c]) begin
          sponge_owed[c]++;
          command_used_sponge = 1'b1;
        end
        if (shake_done[c]) sponge_owed[c]--;
      end
    end
  end

  // COMMANDS
  function automatic tree_cmd_t make_cmd(input tree_op_e op, input tree_reg_e sel = TREG_SALT,
                                         input int round = 0, input bit to_pack = 1'b0,
                                         input tree_side_e side = TSIDE_VERIFY);
    tree_cmd_t c;
    c = '0;
    c.op = op;
    c.side = side;
    c.reg_sel = sel;
    c.round = ROUND_W'(round);
    c.to_pack = to_pack;
    return c;
  endfunction

  // The set changes only between jobs, so a command waits until it has been steady for a few
  // cycles, as the sequencer's job start gives.
  set_cfg_t cfg_seen;
  int cfg_age = 0;

  always @(posedge clk_i) begin
    if (cfg !== cfg_seen) begin
      cfg_seen <= cfg;
      cfg_age  <= 0;
    end else if (cfg_age < 8) begin
      cfg_age <= cfg_age + 1;
    end
  end

  task automatic issue(input tree_cmd_t c);
    while ((cfg_age < 4) || (cfg !== cfg_seen)) @(posedge clk_i);
    cmd <= c;
    cmd_valid <= 1'b1;
    @(posedge clk_i);
    while (!cmd_ready) @(posedge clk_i);
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_dones(input int target);
    int cycles = 0;
    while (done_count < target) begin
      @(posedge clk_i);
      cycles++;
      if (cycles > CMD_TIMEOUT) begin
        fail($sformatf("tree hangs: %0d of %0d commands done", done_count, target));
        $finish;
      end
    end
  endtask

  // issue one command and wait for its done
  task automatic run(input tree_cmd_t c, output logic eq);
    int target;
    target = done_count + 1;
    issue(c);
    wait_dones(target);
    eq = last_equal;
  endtask

  task automatic pop_abs(input int n, output byte unsigned data[]);
    data = new[n];
    for (int k = 0; k < n; k++) begin
      bit l;
      int cycles = 0;
      while (abs_bytes.size() == 0) begin
        @(posedge clk_i);
        if (++cycles > CMD_TIMEOUT) begin
          fail("absorb stream ran dry");
          $finish;
        end
      end
      data[k] = abs_bytes.pop_front();
      l = abs_last.pop_front();
      if (l != (k == n - 1))
        fail($sformatf("absorb stream last flag wrong at byte %0d of %0d", k, n));
    end
  endtask

  // With two paths a fast-forward beat may still wait in the core's register when the
  // command is done, so the beat is awaited.
  localparam int unsigned FF_WAIT = 400;

  task automatic get_ff(input int core, output ff_beat_t b, output bit got);
    int cycles = 0;
    while (ff_beats[core].size() == 0 && cycles < FF_WAIT) begin
      @(posedge clk_i);
      cycles++;
    end
    got = (ff_beats[core].size() == 1);
    b   = '0;
    if (got) b = ff_beats[core].pop_front();
    for (int c = 0; c < PATHS; c++) begin
      if (c != core && ff_beats[c].size() != 0) begin
        fail($sformatf("fast-forward beat for core %0d reached core %0d", core, c));
        ff_beats[c].delete();
      end
    end
  endtask

  // the core of a round with two paths, and a command that names it
  function automatic int core_of(input int round);
    return (PATHS > 1) ? round % 2 : 0;
  endfunction

  function automatic tree_cmd_t on_core(input tree_cmd_t c, input int core);
    tree_cmd_t r;
    r = c;
    r.core = 1'(core);
    return r;
  endfunction

  // an aborted command leaves no stream data behind in the testbench
  task automatic flush_streams();
    pack_bytes.delete();
    pack_last.delete();
    for (int c = 0; c < PATHS; c++) begin
      sqz_bytes[c].delete();
      sqz_last[c].delete();
      ff_beats[c].delete();
    end
    rng_bytes.delete();
    rng_last.delete();
    out_bytes.delete();
    out_last.delete();
    abs_bytes.delete();
    abs_last.delete();
    for (int c = 0; c < PATHS; c++) sponge_cmds[c].delete();
  endtask

  function automatic bit streams_idle();
    return abs_bytes.size() == 0 && ff_pending() == 0 && sqz_pending() == 0 &&
        pack_bytes.size() == 0 && rng_bytes.size() == 0 && out_bytes.size() == 0 &&
        sponge_pending() == 0;
  endfunction

  function automatic bit ff_matches(input ff_beat_t b, input byte unsigned want[], input int n);
    if (int'(b.nbytes) != n) return 1'b0;
    for (int k = 0; k < n; k++) begin
      if (b.data[k*8+:8] != want[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // TWO PATHS: VERIFY ROUNDS IN PAIRS
  // Round i runs on core i % 2. When the odd round of a pair is unrevealed, core 1 hands over
  // its cmt_0 before core 0 has squeezed that of the even round, so the digest waits in core
  // 1's holding buffer while the even round's leaf is taken, sibling hashing on core 1
  // included. When both rounds of a pair are revealed, core 1's cmt_1 comes first as well,
  // and the two still reach context 0 in round order.
  localparam int unsigned TAKE_WAIT = 200;
  bit ahead_done;  // cmt_0 of the odd round went ahead

  // a core hands over what it has squeezed without any command that reads it
  task automatic wait_taken(input int core, input int keep, input string what);
    int cycles = 0;
    int left;
    do begin
      @(posedge clk_i);
      cycles++;
      left = sqz_bytes[core].size() + (sqz_valid[core] ? int'(sqz_beat[core].nbytes) : 0);
    end while (left > keep && cycles < TAKE_WAIT);
    checks++;
    if (left > keep) fail($sformatf("core %0d still holds %0d bytes of %s", core, left, what));
  endtask

  function automatic void digest_of(input byte unsigned all[], input int r,
                                    output byte unsigned d[]);
    d = new[2 * lb];
    foreach (d[k]) d[k] = all[r*2*lb+k];
  endfunction

  task automatic cmt1_pair(input int i);
    logic eq;
    int target;
    byte unsigned a[], b[], got[], second[];
    a = new[2 * lb];
    b = new[2 * lb];
    foreach (a[k]) begin
      a[k] = 8'($urandom);
      b[k] = 8'($urandom);
    end
    push_sqz(b, 2 * lb, 1);
    target = done_count + 1;
    issue(on_core(make_cmd(TR_CAPTURE, TREG_CMT1, i), 0));
    wait_taken(1, 0, "cmt_1 of the later round");
    repeat ($urandom_range(0, 30)) @(posedge clk_i);
    push_sqz(a, 2 * lb, 0);
    wait_dones(target);
    run(on_core(make_cmd(TR_CAPTURE, TREG_CMT1, i + 1), 1), eq);
    run(on_core(make_cmd(TR_EMIT, TREG_CMT1, i), 0), eq);
    run(on_core(make_cmd(TR_EMIT, TREG_CMT1, i + 1), 1), eq);
    pop_abs(2 * lb, got);
    pop_abs(2 * lb, second);
    got = {got, second};
    checks++;
    for (int k = 0; k < 4 * lb; k++) begin
      if (got[k] != ((k < 2 * lb) ? a[k] : b[k-2*lb])) begin
        fail($sformatf("rounds %0d and %0d: cmt_1 byte %0d absorbed out of order", i, i + 1, k));
        break;
      end
    end
  endtask

  task automatic verify_leaf_paired(input int i, input int t, input int skip_leaf);
    logic eq;
    int target;
    byte unsigned data[];
    bit revealed;
    int core;
    revealed = tb_ref_chall2(i) != 0;
    core = core_of(i);
    data = new[2 * lb];
    if (core == 0) begin
      ahead_done = 1'b0;
      if (i + 1 < t && tb_ref_chall2(i + 1) == 0 && i + 1 != skip_leaf) begin
        for (int k = 0; k < 2 * lb; k++) data[k] = byte'(tb_ref_cmt0(i + 1, k));
        push_sqz(data, 2 * lb, 1);
        ahead_done = 1'b1;
        wait_taken(1, 0, "cmt_0 of the later round");
      end
      if (i + 1 < t && revealed && tb_ref_chall2(i + 1) != 0) cmt1_pair(i);
    end
    if (i == skip_leaf) return;
    if (!revealed && !(core == 1 && ahead_done)) begin
      for (int k = 0; k < 2 * lb; k++) data[k] = byte'(tb_ref_cmt0(i, k));
      if (core == 0 && ahead_done) begin
        // core 0 comes late: the leaf command waits for it
        target = done_count + 1;
        issue(on_core(make_cmd(TR_LEAF, TREG_SALT, i), 0));
        repeat ($urandom_range(5, 40)) @(posedge clk_i);
        push_sqz(data, 2 * lb, 0);
        wait_dones(target);
        return;
      end
      push_sqz(data, 2 * lb, core);
    end
    run(on_core(make_cmd(TR_LEAF, TREG_SALT, i), core), eq);
  endtask

  // ONE CASE
  // corrupt: 0 none, 1 Merkle value of a node pair, 2 seed of a node pair,
  // 3 recomputed dig_chall2 differs, 4 last leaf missing
  task automatic run_case(input int fast, input int lambda_bytes, input int t, input int w,
                          input int mode, input int seed, input int corrupt);
    int   pairs;
    int   corrupt_round;
    int   corrupt_cover;
    int   seed_mismatches;
    int   expect_mismatches;
    int   skip_leaf;
    int   errors_before;
    logic eq;
    byte unsigned salt[], dig_cmt[], dig_chall2[], dig_msg[], dig_cmt1[], data[], want[];
    byte unsigned root[], calc_cmt[], calc_chall2[];
    ff_beat_t b;

    errors_before = errors;
    expect_secret = 1'b0;
    lb = lambda_bytes;
    pairs = tb_ref_build(fast, lb, t, w, mode, seed);
    if (pairs < 0) fail("reference cover exceeds nodes_max");

    cfg = '0;
    cfg.desc.tree = fast ? TREE_FAST : TREE_TRUNCATED;
    cfg.desc.lambda = (lb == 16) ? LAMBDA_128 : (lb == 24) ? LAMBDA_192 : LAMBDA_256;
    cfg.desc.t = T_W'(t);
    cfg.desc.w = T_W'(w);
    cfg.lambda_bytes = 6'(lb);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    chall2 = '0;
    for (int i = 0; i < t; i++) chall2[i] = (tb_ref_chall2(i) != 0);

    // a revealed round that starts a cover node, picked at random
    corrupt_round = -1;
    if (corrupt == 1 || corrupt == 2) begin
      int candidates[$];
      for (int i = 0; i < t; i++) if (tb_ref_starts(i) != 0) candidates.push_back(i);
      corrupt_round = candidates[$urandom_range(0, candidates.size()-1)];
    end
    corrupt_cover = (corrupt_round >= 0) ? tb_ref_cover(corrupt_round) : -1;

    salt = new[2 * lb];
    dig_cmt = new[2 * lb];
    dig_chall2 = new[2 * lb];
    dig_msg = new[2 * lb];
    dig_cmt1 = new[2 * lb];
    for (int k = 0; k < 2 * lb; k++) begin
      salt[k] = byte'(tb_ref_salt(k));
      dig_chall2[k] = byte'($urandom);
      dig_msg[k] = byte'($urandom);
      dig_cmt1[k] = byte'($urandom);
    end
    // dig_cmt = Hash_0(dig_cmt0 || dig_cmt1) over the reference root
    for (int k = 0; k < 2 * lb; k++) begin
      tb_scratch_set(k, tb_ref_root(k));
      tb_scratch_set(2 * lb + k, int'(dig_cmt1[k]));
    end
    tb_scratch_hash(int'(lb != 16), 4 * lb, 'h8000, 2 * lb);
    for (int k = 0; k < 2 * lb; k++) dig_cmt[k] = byte'(tb_scratch_out(k));

    // HEADER
    run(make_cmd(TR_CLEAR), eq);
    push_pack(salt, 2 * lb);
    push_pack(dig_cmt, 2 * lb);
    push_pack(dig_chall2, 2 * lb);
    begin
      int target = done_count + 3;
      issue(make_cmd(TR_LOAD, TREG_SALT));
      issue(make_cmd(TR_LOAD, TREG_DIG_CMT));
      issue(make_cmd(TR_LOAD, TREG_DIG_CHALL2));
      wait_dones(target);
    end
    checks++;
    for (int k = 0; k < 2 * lb; k++) begin
      if (salt_verify[k*8+:8] != salt[k]) begin
        fail($sformatf("salt_verify_o byte %0d", k));
        break;
      end
    end

    push_sqz(dig_msg, 2 * lb);
    run(make_cmd(TR_CAPTURE, TREG_DIG_MSG), eq);
    run(make_cmd(TR_EMIT_CHALL1_IN), eq);
    pop_abs(6 * lb, data);
    checks++;
    for (int k = 0; k < 2 * lb; k++) begin
      if (data[k] != dig_msg[k] || data[2*lb+k] != dig_cmt[k] || data[4*lb+k] != salt[k]) begin
        fail($sformatf("dig_chall1 input byte %0d", k));
        break;
      end
    end

    run(make_cmd(TR_REF_BUILD), eq);

    // ROUNDS
    seed_mismatches = 0;
    expect_mismatches = 0;
    // the leaf left out must be one that adds to the Merkle tree
    skip_leaf = -1;
    if (corrupt == 4) begin
      for (int i = 0; i < t; i++) if (tb_ref_chall2(i) == 0 || tb_ref_starts(i) != 0) skip_leaf = i;
    end
    for (int i = 0; i < t; i++) begin
      bit revealed = tb_ref_chall2(i) != 0;
      bit starts = tb_ref_starts(i) != 0;
      if (revealed || ($urandom_range(0, 7) == 0)) begin
        run(make_cmd(TR_COVER_QUERY, TREG_SALT, i), eq);
        checks++;
        if (eq !== (revealed && starts)) begin
          fail($sformatf("cover query of round %0d: got %0b, want %0b", i, eq, revealed && starts));
        end
      end
      if (revealed) begin
        if (starts) begin
          data = new[3 * lb];
          for (int k = 0; k < 3 * lb; k++) data[k] = byte'(tb_ref_pair(i, k));
          if (i == corrupt_round && corrupt == 1) data[lb+$urandom_range(0, 2*lb-1)] ^= 8'h01;
          if (i == corrupt_round && corrupt == 2) data[$urandom_range(0, lb-1)] ^= 8'h80;
          push_pack(data, 3 * lb);
        end
        run(make_cmd(TR_ROUND_SEED, TREG_SALT, i), eq);
        run(on_core(make_cmd(TR_EMIT_SEED_SALT, TREG_SALT, i), core_of(i)), eq);
        want = new[3 * lb];
        for (int k = 0; k < lb; k++) want[k] = byte'(tb_ref_seed(i, k));
        for (int k = 0; k < 2 * lb; k++) want[lb+k] = salt[k];
        checks++;
        begin
          bit got;
          get_ff(core_of(i), b, got);
          if (!got) begin
            fail($sformatf("round %0d: no single fast-forward beat for seed || salt", i));
          end else if (!ff_matches(b, want, 3 * lb)) begin
            seed_mismatches++;
          end
        end
        if (corrupt == 2 && tb_ref_cover(i) == corrupt_cover) expect_mismatches++;
      end
      if (PATHS > 1) begin
        verify_leaf_paired(i, t, skip_leaf);
      end else begin
        if (!revealed && i != skip_leaf) begin
          data = new[2 * lb];
          for (int k = 0; k < 2 * lb; k++) data[k] = byte'(tb_ref_cmt0(i, k));
          push_sqz(data, 2 * lb);
        end
        if (i != skip_leaf) run(make_cmd(TR_LEAF, TREG_SALT, i), eq);
      end

      // register path towards the packer now and then
      if ($urandom_range(0, 15) == 0) begin
        data = new[2 * lb];
        for (int k = 0; k < 2 * lb; k++) data[k] = byte'($urandom);
        push_pack(data, 2 * lb);
        begin
          int core = (PATHS > 1) ? $urandom_range(0, 1) : 0;
          run(on_core(make_cmd(TR_LOAD, TREG_CMT1), core), eq);
          run(on_core(make_cmd(TR_EMIT, TREG_CMT1, 0, 1'b1), core), eq);
        end
        checks++;
        for (int k = 0; k < 2 * lb; k++) begin
          if (out_bytes.size() == 0) begin
            fail("packer stream short");
            break;
          end
          if (out_bytes.pop_front() != data[k] || out_last.pop_front() != (k == 2 * lb - 1)) begin
            fail($sformatf("TR_EMIT to the packer, byte %0d", k));
            break;
          end
        end
      end
    end
    checks++;
    if (seed_mismatches != expect_mismatches) begin
      fail($sformatf(
           "%0d rebuilt seeds differ from the reference, %0d expected",
           seed_mismatches,
           expect_mismatches
           ));
    end

    // ROOT AND DIGESTS
    run(make_cmd(TR_ROOT), eq);
    run(make_cmd(TR_EMIT, TREG_DIG_CMT0), eq);
    pop_abs(2 * lb, root);
    begin
      bit same = 1'b1;
      for (int k = 0; k < 2 * lb; k++) if (root[k] != byte'(tb_ref_root(k))) same = 1'b0;
      checks++;
      if (corrupt == 0 || corrupt == 2 || corrupt == 3) begin
        if (!same) fail("rebuilt root differs from the reference");
      end else if (corrupt == 1 && same) begin
        fail("root unchanged by a corrupted Merkle node");
      end
    end

    push_pack(dig_cmt1, 2 * lb);
    run(make_cmd(TR_LOAD, TREG_DIG_CMT1), eq);
    run(make_cmd(TR_EMIT_CMT_IN), eq);
    want = new[4 * lb];
    for (int k = 0; k < 2 * lb; k++) begin
      want[k] = root[k];
      want[2*lb+k] = dig_cmt1[k];
    end
    checks++;
    begin
      bit got;
      get_ff(0, b, got);
      if (!got) fail("no dig_cmt input beat");
      else if (!ff_matches(b, want, 4 * lb)) fail("dig_cmt input beat");
    end

    calc_cmt = new[2 * lb];
    for (int k = 0; k < 4 * lb; k++) tb_scratch_set(k, int'(want[k]));
    tb_scratch_hash(int'(lb != 16), 4 * lb, 'h8000, 2 * lb);
    for (int k = 0; k < 2 * lb; k++) calc_cmt[k] = byte'(tb_scratch_out(k));
    push_sqz(calc_cmt, 2 * lb);
    run(make_cmd(TR_CAPTURE, TREG_CALC_CMT), eq);
    calc_chall2 = new[2 * lb];
    foreach (calc_chall2[k]) calc_chall2[k] = dig_chall2[k];
    if (corrupt == 3) calc_chall2[$urandom_range(0, 2*lb-1)] ^= 8'h10;
    push_sqz(calc_chall2, 2 * lb);
    run(make_cmd(TR_CAPTURE, TREG_CALC_CHALL2), eq);

    run(make_cmd(TR_COMPARE), eq);
    checks++;
    if (eq !== (corrupt == 0 || corrupt == 2)) begin
      fail($sformatf("TR_COMPARE gave %0b with corruption %0d", eq, corrupt));
    end
    if (fault) fail("reference tree parity fault without an upset");

    if (!streams_idle()) fail("streams left with data at the end of a case");
    $display("case %s lb=%0d t=%0d w=%0d mode=%0d corrupt=%0d pairs=%0d sponge=%0d: %s",
             fast ? "fast" : "truncated", lb, t, w, mode, corrupt, pairs, sponge_calls,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // ABORT IN MID-COMMAND
  // Abort while the tree runs its own sponge commands, then flush the
  // testbench streams and check that the next case runs cleanly.
  task automatic run_abort_case(input int fast, input int lambda_bytes, input int t,
                                input int seed);
    logic eq;
    byte unsigned data[];
    int target;
    int errors_before = errors;
    lb = lambda_bytes;
    void'(tb_ref_build(fast, lb, t, 1, 0, seed));
    cfg = '0;
    cfg.desc.tree = fast ? TREE_FAST : TREE_TRUNCATED;
    cfg.desc.lambda = (lb == 16) ? LAMBDA_128 : (lb == 24) ? LAMBDA_192 : LAMBDA_256;
    cfg.desc.t = T_W'(t);
    cfg.desc.w = 1;
    cfg.lambda_bytes = 6'(lb);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    chall2 = '0;
    for (int i = 0; i < t; i++) chall2[i] = (tb_ref_chall2(i) != 0);
    run(make_cmd(TR_CLEAR), eq);
    run(make_cmd(TR_REF_BUILD), eq);
    for (int i = 0; i < t; i++) begin
      if (tb_ref_chall2(i) != 0) begin
        data = new[3 * lb];
        for (int k = 0; k < 3 * lb; k++) data[k] = byte'(tb_ref_pair(i, k));
        push_pack(data, 3 * lb);
        target = done_count + 2;
        issue(make_cmd(TR_ROUND_SEED, TREG_SALT, i));
        issue(make_cmd(TR_LEAF, TREG_SALT, i));
        repeat ($urandom_range(2, 30)) @(posedge clk_i);
        break;
      end
    end
    abort <= 1'b1;
    flush <= 1'b1;
    repeat (4) @(posedge clk_i);
    abort <= 1'b0;
    flush <= 1'b0;
    flush_streams();
    @(posedge clk_i);
    checks++;
    if (!cmd_ready) fail("tree not ready after an abort");
    if (done_count > target) fail("extra done after an abort");
    done_count = 0;
    $display("abort case %s lb=%0d t=%0d: %s", fast ? "fast" : "truncated", lb, t,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // SIGN SIDE
  localparam int unsigned RESP_STANDIN = 5;  // bytes standing in for a response in the body

  function automatic tree_cmd_t sign_cmd(input tree_op_e op, input tree_reg_e sel = TREG_SALT,
                                         input int round = 0, input bit to_pack = 1'b0);
    return make_cmd(op, sel, round, to_pack, TSIDE_SIGN);
  endfunction

  task automatic set_cfg(input int fast, input int t, input int w);
    cfg = '0;
    cfg.desc.tree = fast ? TREE_FAST : TREE_TRUNCATED;
    cfg.desc.lambda = (lb == 16) ? LAMBDA_128 : (lb == 24) ? LAMBDA_192 : LAMBDA_256;
    cfg.desc.t = T_W'(t);
    cfg.desc.w = T_W'(w);
    cfg.lambda_bytes = 6'(lb);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
  endtask

  task automatic pop_out(input int n, output byte unsigned data[]);
    data = new[n];
    for (int k = 0; k < n; k++) begin
      if (out_bytes.size() == 0) begin
        fail($sformatf("packer stream short: %0d of %0d bytes", k, n));
        return;
      end
      data[k] = out_bytes.pop_front();
      if (out_last.pop_front() != (k == n - 1)) begin
        fail($sformatf("packer stream last flag wrong at byte %0d of %0d", k, n));
      end
    end
  endtask

  // Expected values of one Sign case, kept in the testbench so that a
  // Verify case may run in between.
  typedef struct {
    int fast;
    int lb;
    int t;
    int w;
    logic [MAX_T-1:0] chall2;
    byte unsigned salt[];
    byte unsigned root_seed[];
    byte unsigned seeds[];
    byte unsigned cmt0[];
    byte unsigned root[];
    byte unsigned body[];
  } sign_expect_t;

  function automatic void sign_expect(input int fast, input int t, input int w, input int mode,
                                      input int seed, output sign_expect_t e);
    int len;
    void'(tb_ref_build(fast, lb, t, w, mode, seed));
    e.fast = fast;
    e.lb = lb;
    e.t = t;
    e.w = w;
    e.chall2 = '0;
    for (int i = 0; i < t; i++) e.chall2[i] = (tb_ref_chall2(i) != 0);
    e.salt = new[2 * lb];
    e.root = new[2 * lb];
    for (int k = 0; k < 2 * lb; k++) begin
      e.salt[k] = byte'(tb_ref_salt(k));
      e.root[k] = byte'(tb_ref_root(k));
    end
    e.root_seed = new[lb];
    for (int k = 0; k < lb; k++) e.root_seed[k] = byte'(tb_ref_root_seed(k));
    e.seeds = new[t * lb];
    e.cmt0  = new[t * 2 * lb];
    for (int i = 0; i < t; i++) begin
      for (int k = 0; k < lb; k++) e.seeds[i*lb+k] = byte'(tb_ref_seed(i, k));
      for (int k = 0; k < 2 * lb; k++) e.cmt0[i*2*lb+k] = byte'(tb_ref_cmt0(i, k));
    end
    len = tb_ref_body(RESP_STANDIN, w);
    e.body = new[len];
    for (int k = 0; k < len; k++) e.body[k] = byte'(tb_ref_body_byte(k));
  endfunction

  task automatic sign_restore(input sign_expect_t e);
    lb = e.lb;
    set_cfg(e.fast, e.t, e.w);
    cfg.depth = TREE_DEPTH_W'($clog2(e.t));
    chall2 = e.chall2;
    expect_secret = 1'b1;
  endtask

  // A Verify case on other parameters, run between Sign-side steps
  task automatic verify_between(input int n);
    int save_lb = lb;
    int save_stall = stall_pct;
    run_case(n % 2, (n % 3 == 0) ? 16 : (n % 3 == 1) ? 24 : 32, 21, 9, 0, 700 + n, 0);
    stall_pct = save_stall;
    lb = save_lb;
  endtask

  task automatic load_seed_salt(input sign_expect_t e);
    logic eq;
    push_rng(e.root_seed, lb);
    push_rng(e.salt, 2 * lb);
    run(sign_cmd(TR_LOAD, TREG_SEED), eq);
    run(sign_cmd(TR_LOAD, TREG_SALT), eq);
    checks++;
    for (int k = 0; k < 2 * lb; k++) begin
      if (salt_sign[k*8+:8] != e.salt[k]) begin
        fail($sformatf("salt_sign_o byte %0d", k));
        break;
      end
    end
    if (salt_verify == salt_sign && lb > 0 && salt_verify != '0) begin
      fail("the Sign-side salt load reached the Verify side");
    end
  endtask

  task automatic check_round_seed(input sign_expect_t e, input int i, output bit same);
    logic eq;
    byte unsigned want[];
    ff_beat_t b;
    bit got;
    run(on_core(sign_cmd(TR_ROUND_SEED, TREG_SALT, i), core_of(i)), eq);
    run(on_core(sign_cmd(TR_EMIT_SEED_SALT, TREG_SALT, i), core_of(i)), eq);
    want = new[3 * lb];
    for (int k = 0; k < lb; k++) want[k] = e.seeds[i*lb+k];
    for (int k = 0; k < 2 * lb; k++) want[lb+k] = e.salt[k];
    same = 1'b0;
    get_ff(core_of(i), b, got);
    if (!got) begin
      fail($sformatf("round %0d: no single fast-forward beat for seed || salt", i));
      for (int c = 0; c < PATHS; c++) ff_beats[c].delete();
    end else begin
      same = ff_matches(b, want, 3 * lb);
    end
  endtask

  task automatic load_leaves(input sign_expect_t e, input int skip = -1);
    logic eq;
    byte unsigned data[];
    data = new[2 * lb];
    for (int i = 0; i < e.t; i++) begin
      if (i == skip) continue;
      for (int k = 0; k < 2 * lb; k++) data[k] = e.cmt0[i*2*lb+k];
      push_sqz(data, 2 * lb);
      run(sign_cmd(TR_LEAF, TREG_SALT, i), eq);
    end
  endtask

  // TWO PATHS: SIGN FIRST LOOP
  // Round 2j runs on core 0 and round 2j + 1 on core 1. Each pair hands over cmt_1 of both
  // rounds, absorbed into context 0 in round order, and cmt_0 of the pair before. Core 1 hands
  // over its two digests first, and now and then the next pair's cmt_1 as well, which waits
  // at lambda 256 because the holding buffer takes two digests.
  task automatic load_leaves_paired(input sign_expect_t e);
    logic eq;
    int t;
    int pairs;
    int target;
    byte unsigned cmt1[], d[], got[];
    bit sent[];
    t = e.t;
    pairs = (t + 1) / 2;
    cmt1 = new[t * 2 * lb];
    sent = new[t];
    foreach (cmt1[k]) cmt1[k] = 8'($urandom);
    for (int j = 0; j < pairs; j++) begin
      int a = 2 * j;
      int b = 2 * j + 1;
      int keep = 0;
      if (b < t && !sent[b]) begin
        digest_of(cmt1, b, d);
        push_sqz(d, 2 * lb, 1);
      end
      if (j > 0) begin
        digest_of(e.cmt0, b - 2, d);
        push_sqz(d, 2 * lb, 1);
      end
      if ((j % 3 == 1) && (b + 2 < t)) begin
        digest_of(cmt1, b + 2, d);
        push_sqz(d, 2 * lb, 1);
        sent[b+2] = 1'b1;
        keep = 2 * lb;
      end
      if (b < t || j > 0) begin
        wait_taken(1, keep, "the digests of its round");
        if (keep != 0 && lb == 32) begin
          repeat (20) @(posedge clk_i);
          checks++;
          if (sqz_bytes[1].size() + (sqz_valid[1] ? int'(sqz_beat[1].nbytes) : 0) != keep) begin
            fail("core 1's holding buffer took a third digest at lambda 256");
          end
        end
      end
      target = done_count + 1;
      issue(on_core(sign_cmd(TR_CAPTURE, TREG_CMT1, a), 0));
      repeat ($urandom_range(0, 30)) @(posedge clk_i);
      digest_of(cmt1, a, d);
      push_sqz(d, 2 * lb, 0);
      if (j > 0) begin
        digest_of(e.cmt0, a - 2, d);
        push_sqz(d, 2 * lb, 0);
      end
      wait_dones(target);
      run(on_core(sign_cmd(TR_EMIT, TREG_CMT1, a), 0), eq);
      if (b < t) begin
        run(on_core(sign_cmd(TR_CAPTURE, TREG_CMT1, b), 1), eq);
        run(on_core(sign_cmd(TR_EMIT, TREG_CMT1, b), 1), eq);
      end
      pop_abs(2 * lb, got);
      if (b < t) begin
        pop_abs(2 * lb, d);
        got = {got, d};
      end
      checks++;
      foreach (got[k]) begin
        if (got[k] != cmt1[a*2*lb+k]) begin
          fail($sformatf("pair %0d: cmt_1 byte %0d absorbed out of round order", j, k));
          break;
        end
      end
      if (j > 0) begin
        run(on_core(sign_cmd(TR_LEAF, TREG_SALT, a - 2), 0), eq);
        run(on_core(sign_cmd(TR_LEAF, TREG_SALT, b - 2), 1), eq);
      end
    end
    begin
      int a = 2 * (pairs - 1);
      int b = a + 1;
      if (b < t) begin
        digest_of(e.cmt0, b, d);
        push_sqz(d, 2 * lb, 1);
      end
      digest_of(e.cmt0, a, d);
      push_sqz(d, 2 * lb, 0);
      run(on_core(sign_cmd(TR_LEAF, TREG_SALT, a), 0), eq);
      if (b < t) run(on_core(sign_cmd(TR_LEAF, TREG_SALT, b), 1), eq);
    end
  endtask

  // dig_chall1 input on the Sign side: dig_msg || dig_cmt || salt
  task automatic sign_chall1_input(input sign_expect_t e);
    logic eq;
    byte unsigned msg[], cmt[], data[];
    msg = new[2 * lb];
    cmt = new[2 * lb];
    foreach (msg[k]) begin
      msg[k] = byte'($urandom);
      cmt[k] = byte'($urandom);
    end
    push_sqz(msg, 2 * lb);
    run(sign_cmd(TR_CAPTURE, TREG_DIG_MSG), eq);
    push_sqz(cmt, 2 * lb);
    run(sign_cmd(TR_CAPTURE, TREG_DIG_CMT), eq);
    run(sign_cmd(TR_EMIT_CHALL1_IN), eq);
    pop_abs(6 * lb, data);
    checks++;
    for (int k = 0; k < 2 * lb; k++) begin
      if (data[k] != msg[k] || data[2*lb+k] != cmt[k] || data[4*lb+k] != e.salt[k]) begin
        fail($sformatf("Sign-side dig_chall1 input byte %0d", k));
        break;
      end
    end
    verify_chall1_input(msg);
  endtask

  // Verify-side dig_chall1 input: with to_path, as verify after sign runs it, the Sign side's
  // dig_msg before the Verify side's own dig_cmt and salt; without it the Verify side's dig_msg
  task automatic verify_chall1_input(input byte unsigned sign_msg[]);
    logic eq;
    byte unsigned own[], cmt[], salt[], data[];
    tree_cmd_t c;
    own  = new[2 * lb];
    cmt  = new[2 * lb];
    salt = new[2 * lb];
    foreach (own[k]) begin
      own[k]  = byte'($urandom);
      cmt[k]  = byte'($urandom);
      salt[k] = byte'($urandom);
    end
    push_pack(own, 2 * lb);
    run(make_cmd(TR_LOAD, TREG_DIG_MSG), eq);
    push_pack(cmt, 2 * lb);
    run(make_cmd(TR_LOAD, TREG_DIG_CMT), eq);
    push_pack(salt, 2 * lb);
    run(make_cmd(TR_LOAD, TREG_SALT), eq);
    for (int from_sign = 1; from_sign >= 0; from_sign--) begin
      c = make_cmd(TR_EMIT_CHALL1_IN);
      c.to_path = 1'(from_sign);
      run(c, eq);
      pop_abs(6 * lb, data);
      checks++;
      for (int k = 0; k < 2 * lb; k++) begin
        if (data[k] != (from_sign ? sign_msg[k] : own[k]) || data[2*lb+k] != cmt[k] ||
            data[4*lb+k] != salt[k]) begin
          fail($sformatf("Verify-side dig_chall1 input %s the Sign side's dig_msg, byte %0d",
                         from_sign ? "with" : "without", k));
          break;
        end
      end
    end
  endtask

  // interleave: 1 runs Verify cases after the leaves, after the root and
  // after the reference tree, as a VERIFY between PRESIGN and SIGN and a
  // verify-after-sign would
  // A path seed for verify after sign reaches the Verify side ahead of the
  // parser bytes and never the packer stream.
  int path_round;
  byte unsigned path_seed[];

  task automatic check_path_seed(input int i, input byte unsigned seed_node[]);
    logic eq;
    byte unsigned tail[], got[];
    tree_cmd_t c;
    c = sign_cmd(TR_EMIT_BODY, TREG_SEED, i);
    c.to_path = 1'b1;
    run(c, eq);
    checks++;
    if (!eq) fail($sformatf("round %0d: path seed not released", i));
    if (out_bytes.size() != 0) fail("path seed appeared on the packer stream");
    tail = new[lb];
    foreach (tail[k]) tail[k] = 8'($urandom);
    push_pack(tail, lb);
    run(make_cmd(TR_LOAD, TREG_SALT), eq);
    run(make_cmd(TR_EMIT, TREG_SALT), eq);
    pop_abs(2 * lb, got);
    checks++;
    for (int k = 0; k < 2 * lb; k++) begin
      if (got[k] != ((k < lb) ? seed_node[k] : tail[k-lb])) begin
        fail($sformatf(
             "round %0d: Verify side read byte %0d of seed and parser as %02x", i, k, got[k]));
        break;
      end
    end
  endtask

  // A cover query for a round taken as unrevealed faults on a revealed one.
  task automatic check_hidden_query(input sign_expect_t e, input int t, input bit revealed);
    logic eq;
    tree_cmd_t c;
    for (int i = 0; i < t; i++) begin
      if (e.chall2[i] == revealed) begin
        c = sign_cmd(TR_COVER_QUERY, TREG_SALT, i);
        c.hidden = 1'b1;
        run(c, eq);
        expect_fault($sformatf("cover query of round %0d taken as unrevealed", i), revealed);
        if (revealed) run(sign_cmd(TR_CLEAR), eq);
        return;
      end
    end
  endtask

  task automatic run_sign_case(input int fast, input int lambda_bytes, input int t, input int w,
                               input int mode, input int seed, input int interleave);
    logic eq;
    sign_expect_t e;
    byte unsigned data[], body[$];
    int calls;
    int calls1;
    int busy;
    longint start;
    int seed_bad = 0;
    int errors_before = errors;
    lb = lambda_bytes;
    sign_expect(fast, t, w, mode, seed, e);
    sign_restore(e);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());

    run(sign_cmd(TR_CLEAR), eq);
    load_seed_salt(e);
    sign_chall1_input(e);

    // SEED TREE
    calls = sponge_calls;
    calls1 = sponge_on_core[PATHS-1];
    busy = both_busy;
    start = cycle;
    run(sign_cmd(TR_SEED_LEAVES), eq);
    $display("  SeedLeaves t=%0d lb=%0d: %0d cycles with the testbench sponge", t, lb,
             cycle - start);
    checks++;
    if (sponge_calls - calls != (fast ? 5 : t - 1)) begin
      fail($sformatf("SeedLeaves made %0d sponge calls", sponge_calls - calls));
    end
    if (PATHS > 1) begin
      // every step on its core is checked by the responder, and the two cores overlap
      checks++;
      if (sponge_on_core[PATHS-1] - calls1 != (fast ? 2 : (t - 1) / 2)) begin
        fail($sformatf("SeedLeaves made %0d sponge calls on core 1",
                       sponge_on_core[PATHS-1] - calls1));
      end
      split_overlap += both_busy - busy;
      if (fast || t > 2) split_cases++;
    end
    for (int i = 0; i < t; i++) begin
      bit same;
      check_round_seed(e, i, same);
      if (!same) seed_bad++;
    end
    checks++;
    if (seed_bad != 0) fail($sformatf("%0d round seeds differ from the reference", seed_bad));

    // MERKLE TREE
    if (PATHS > 1) load_leaves_paired(e);
    else load_leaves(e);
    if (interleave != 0) begin
      verify_between(seed);
      sign_restore(e);
    end
    calls = sponge_calls;
    start = cycle;
    run(sign_cmd(TR_TREE_ROOT), eq);
    $display("  TreeRoot t=%0d lb=%0d: %0d cycles with the testbench sponge", t, lb, cycle - start);
    checks++;
    if (sponge_calls - calls != (fast ? 5 : t - 1)) begin
      fail($sformatf("TreeRoot made %0d sponge calls", sponge_calls - calls));
    end
    if (interleave != 0) begin
      verify_between(seed + 1);
      sign_restore(e);
    end
    run(sign_cmd(TR_EMIT, TREG_DIG_CMT0), eq);
    pop_abs(2 * lb, data);
    checks++;
    foreach (data[k]) begin
      if (data[k] != e.root[k]) begin
        fail("dig_cmt0 differs from the reference root");
        break;
      end
    end

    // PATH AND PROOF
    path_round = -1;
    run(sign_cmd(TR_REF_BUILD), eq);
    if (interleave != 0) begin
      verify_between(seed + 2);
      sign_restore(e);
    end
    for (int i = 0; i < t; i++) begin
      byte unsigned seed_node[], merkle_node[];
      logic eq_seed, eq_merkle;
      if (!e.chall2[i]) begin
        repeat (RESP_STANDIN) body.push_back(8'h00);
        if ($urandom_range(0, 7) != 0) continue;
      end
      run(sign_cmd(TR_EMIT_BODY, TREG_SEED, i, 1'b1), eq_seed);
      pop_out(eq_seed ? lb : 0, seed_node);
      run(sign_cmd(TR_EMIT_BODY, TREG_SALT, i, 1'b1), eq_merkle);
      pop_out(eq_merkle ? 2 * lb : 0, merkle_node);
      checks++;
      if (eq_seed !== eq_merkle) fail($sformatf("round %0d: the two emissions disagree", i));
      if (!e.chall2[i] && eq_seed) fail($sformatf("unrevealed round %0d released a node", i));
      foreach (seed_node[k]) body.push_back(seed_node[k]);
      foreach (merkle_node[k]) body.push_back(merkle_node[k]);
      if (eq_seed && (path_round < 0)) begin
        path_round = i;
        path_seed  = seed_node;
      end
    end
    if (path_round >= 0) check_path_seed(path_round, path_seed);
    check_hidden_query(e, t, 1'b0);
    while (body.size() < e.body.size()) body.push_back(8'h00);
    checks++;
    if (body.size() != e.body.size()) begin
      fail($sformatf("body of %0d bytes, reference %0d", body.size(), e.body.size()));
    end else begin
      foreach (body[k]) begin
        if (body[k] != e.body[k]) begin
          fail($sformatf("body byte %0d: got %02x, want %02x", k, body[k], e.body[k]));
          break;
        end
      end
    end
    checks++;
    if (fault) fail("fault_o high on a clean Sign case");
    if (!streams_idle()) fail("streams left with data at the end of a Sign case");
    check_hidden_query(e, t, 1'b1);
    $display("sign case %s lb=%0d t=%0d w=%0d mode=%0d interleave=%0d: %s",
             fast ? "fast" : "truncated", lb, t, w, mode, interleave,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // Abort while SeedLeaves or TreeRoot runs its sponge calls
  task automatic run_sign_abort_case(input int fast, input int lambda_bytes, input int t,
                                     input int seed);
    logic eq;
    sign_expect_t e;
    int errors_before = errors;
    lb = lambda_bytes;
    sign_expect(fast, t, t / 2, 0, seed, e);
    sign_restore(e);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    run(sign_cmd(TR_CLEAR), eq);
    load_seed_salt(e);
    if (seed % 2 == 0) begin
      issue(sign_cmd(TR_SEED_LEAVES));
    end else begin
      run(sign_cmd(TR_SEED_LEAVES), eq);
      load_leaves(e);
      issue(sign_cmd(TR_TREE_ROOT));
    end
    repeat ($urandom_range(5, 200)) @(posedge clk_i);
    abort <= 1'b1;
    flush <= 1'b1;
    repeat (4) @(posedge clk_i);
    abort <= 1'b0;
    flush <= 1'b0;
    flush_streams();
    @(posedge clk_i);
    done_count = 0;
    run(sign_cmd(TR_CLEAR), eq);
    checks++;
    if (fault) fail("fault_o high after an abort and a clear");
    $display("sign abort case %s lb=%0d t=%0d: %s", fast ? "fast" : "truncated", lb, t,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // STORED-WORD FAULTS
  // The SRAM models are written through hierarchical paths: tile 0 holds
  // stored bits 0 to 63 of a word, tile 1 bits 64 to 127 and so on. The
  // first 256 stored bits of a word are the data of its first codeword.
  function automatic void seed_word_flip(input int addr, input int bit_index);
    if (bit_index < 64) begin
      dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_2048.u_macro.mem[addr][bit_index] ^= 1'b1;
    end else begin
      dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[1].u_tile.g_2048.u_macro.mem[addr][bit_index-64] ^= 1'b1;
    end
  endfunction

  function automatic void merkle_word_flip(input int addr, input int bit_index);
    if (bit_index < 64) begin
      dut.u_sign.u_merkle_mem.u_ram.g_macro.g_bank[0].g_tile[2].u_tile.g_2048.u_macro.mem[addr][bit_index] ^= 1'b1;
    end else begin
      dut.u_sign.u_merkle_mem.u_ram.g_macro.g_bank[0].g_tile[3].u_tile.g_2048.u_macro.mem[addr][bit_index-64] ^= 1'b1;
    end
  endfunction

  // a write that went to another address: the whole stored word of src at dst
  function automatic void seed_word_copy(input int src, input int dst);
    dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_2048.u_macro.mem[dst] =
        dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_2048.u_macro.mem[src];
    dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[1].u_tile.g_2048.u_macro.mem[dst] =
        dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[1].u_tile.g_2048.u_macro.mem[src];
    dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[2].u_tile.g_2048.u_macro.mem[dst] =
        dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[2].u_tile.g_2048.u_macro.mem[src];
    dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[3].u_tile.g_2048.u_macro.mem[dst] =
        dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[3].u_tile.g_2048.u_macro.mem[src];
    dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[4].u_tile.g_2048.u_macro.mem[dst] =
        dut.u_sign.u_seed_mem.u_ram.g_macro.g_bank[0].g_tile[4].u_tile.g_2048.u_macro.mem[src];
  endfunction

  // node of round i, from the interface specification's tree layout
  function automatic int leaf_of(input int fast, input int t, input int i);
    int q = 1 << $clog2(t);
    if (fast) return 5 + i;
    return (i < 2 * t - q) ? q - 1 + i : q - 1 + i - t;
  endfunction

  task automatic expect_fault(input string what, input bit want);
    repeat (4) @(posedge clk_i);
    checks++;
    if (fault !== want) fail($sformatf("%s: fault_o %0b, want %0b", what, fault, want));
  endtask

  task automatic run_sign_fault_case(input int fast, input int lambda_bytes, input int t,
                                     input int seed);
    logic eq;
    sign_expect_t e;
    byte unsigned data[];
    bit same;
    int i;
    int node;
    int sec_before;
    int errors_before = errors;
    lb = lambda_bytes;
    sign_expect(fast, t, t / 2, 0, seed, e);
    sign_restore(e);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    i = $urandom_range(0, t - 1);
    node = leaf_of(fast, t, i);

    // unwritten words after a clear
    run(sign_cmd(TR_CLEAR), eq);
    expect_fault("after a clear", 1'b0);
    run(sign_cmd(TR_ROUND_SEED, TREG_SALT, i), eq);
    expect_fault("round seed read from a cleared tree", 1'b1);
    run(sign_cmd(TR_CLEAR), eq);
    expect_fault("clear after a fault", 1'b0);
    load_seed_salt(e);
    run(sign_cmd(TR_SEED_LEAVES), eq);
    load_leaves(e, i);
    run(sign_cmd(TR_TREE_ROOT), eq);
    expect_fault("TreeRoot with the leaf of one round never written", 1'b1);

    // one corrected bit in a seed word, then a second bit
    run(sign_cmd(TR_CLEAR), eq);
    load_seed_salt(e);
    run(sign_cmd(TR_SEED_LEAVES), eq);
    seed_word_flip(node, $urandom_range(0, 63));
    sec_before = sec_count;
    check_round_seed(e, i, same);
    expect_fault("single-bit error in a seed word", 1'b0);
    checks++;
    if (!same) fail("seed with a single-bit error not corrected");
    if (sec_count != sec_before + 1)
      fail($sformatf("%0d corrected-bit pulses, want 1", sec_count - sec_before));
    seed_word_flip(node, $urandom_range(64, 127));
    check_round_seed(e, i, same);
    expect_fault("double-bit error in a seed word", 1'b1);

    // a seed word written to the wrong address
    run(sign_cmd(TR_CLEAR), eq);
    load_seed_salt(e);
    run(sign_cmd(TR_SEED_LEAVES), eq);
    begin
      int other = (i + 1 + $urandom_range(0, t - 2)) % t;
      seed_word_copy(node, leaf_of(fast, t, other));
      check_round_seed(e, other, same);
      expect_fault("seed word at the wrong address", 1'b1);
    end

    // Merkle words: a corrected bit, then a double error, while TreeRoot reads them
    run(sign_cmd(TR_CLEAR), eq);
    load_leaves(e);
    merkle_word_flip(node, $urandom_range(0, 63));
    sec_before = sec_count;
    run(sign_cmd(TR_TREE_ROOT), eq);
    run(sign_cmd(TR_EMIT, TREG_DIG_CMT0), eq);
    pop_abs(2 * lb, data);
    expect_fault("single-bit error in a Merkle word", 1'b0);
    checks++;
    foreach (data[k]) begin
      if (data[k] != e.root[k]) begin
        fail("root wrong after a corrected Merkle word");
        break;
      end
    end
    if (sec_count != sec_before + 1)
      fail($sformatf("%0d corrected-bit pulses in TreeRoot, want 1", sec_count - sec_before));
    merkle_word_flip(node, $urandom_range(64, 127));
    run(sign_cmd(TR_TREE_ROOT), eq);
    expect_fault("double-bit error in a Merkle word", 1'b1);
    run(sign_cmd(TR_CLEAR), eq);
    expect_fault("clear after a Merkle fault", 1'b0);

    // an upset read address pointing at an unrevealed leaf releases nothing
    begin
      int starter = -1;
      int hidden = -1;
      int target;
      for (int r = 0; r < t; r++) begin
        if (e.chall2[r] && starter < 0 && tb_ref_starts(r) != 0) starter = r;
        if (!e.chall2[r]) hidden = r;
      end
      run(sign_cmd(TR_CLEAR), eq);
      load_seed_salt(e);
      run(sign_cmd(TR_SEED_LEAVES), eq);
      run(sign_cmd(TR_REF_BUILD), eq);
      target = done_count + 1;
      issue(sign_cmd(TR_EMIT_BODY, TREG_SEED, starter, 1'b1));
      @(negedge clk_i);
      while (dut.u_sign.state_q != 6) @(negedge clk_i);
      dut.u_sign.node_addr_q = NODE_IDX_W'(leaf_of(fast, t, hidden));
      wait_dones(target);
      expect_fault("seed release from an upset read address", 1'b1);
      checks++;
      if (out_bytes.size() != 0) fail("an unrevealed seed reached the packer stream");
      out_bytes.delete();
      out_last.delete();
    end

    run_sign_msg_faults();

    // a secret register never goes to the packer
    run(sign_cmd(TR_CLEAR), eq);
    run(sign_cmd(TR_EMIT, TREG_SEED, 0, 1'b1), eq);
    expect_fault("root seed towards the packer", 1'b1);
    checks++;
    if (out_bytes.size() != 0) fail("root seed bytes reached the packer stream");
    run(sign_cmd(TR_CLEAR), eq);
    $display("sign fault case %s lb=%0d t=%0d round=%0d node=%0d: %s", fast ? "fast" : "truncated",
             lb, t, i, node, errors == errors_before ? "ok" : "FAILED");
  endtask

  // DIG_MSG CHECK
  // The Sign side's dig_msg keeps the parity of each word from its receipt while the register
  // holds a digest, from the capture until the next capture, clear or abort.
  task automatic capture_dig_msg();
    logic eq;
    byte unsigned msg[];
    msg = new[2 * lb];
    foreach (msg[k]) msg[k] = byte'($urandom);
    push_sqz(msg, 2 * lb);
    run(sign_cmd(TR_CAPTURE, TREG_DIG_MSG), eq);
  endtask

  localparam int unsigned S_RECV_CODE = 1;  // S_RECV of cel_tree_sign

  task automatic run_sign_msg_faults();
    logic eq;
    int b = $urandom_range(0, 16 * lb - 1);
    int target;

    run(sign_cmd(TR_CLEAR), eq);
    @(negedge clk_i);
    dut.u_sign.reg_q[TREG_DIG_MSG][b] = ~dut.u_sign.reg_q[TREG_DIG_MSG][b];
    expect_fault("dig_msg bit flipped while the register holds no digest", 1'b0);
    capture_dig_msg();
    expect_fault("dig_msg captured", 1'b0);
    @(negedge clk_i);
    dut.u_sign.reg_q[TREG_DIG_MSG][b] = ~dut.u_sign.reg_q[TREG_DIG_MSG][b];
    expect_fault($sformatf("dig_msg bit %0d flipped", b), 1'b1);
    run(sign_cmd(TR_CLEAR), eq);
    expect_fault("clear after a dig_msg fault", 1'b0);

    capture_dig_msg();
    @(negedge clk_i);
    dut.u_sign.msg_parity_q[b/64] = ~dut.u_sign.msg_parity_q[b/64];
    expect_fault("dig_msg parity bit flipped", 1'b1);
    run(sign_cmd(TR_CLEAR), eq);

    capture_dig_msg();
    @(negedge clk_i);
    dut.u_sign.msg_valid_n_q = ~dut.u_sign.msg_valid_n_q;
    expect_fault("dig_msg valid complement flipped", 1'b1);
    run(sign_cmd(TR_CLEAR), eq);

    @(negedge clk_i);
    dut.u_sign.msg_valid_q = ~dut.u_sign.msg_valid_q;
    expect_fault("dig_msg valid bit flipped while the register holds no digest", 1'b1);
    run(sign_cmd(TR_CLEAR), eq);

    // a word past the 2 LB bytes of the set holds no data
    if (lb < MAX_LAMBDA_BYTES) begin
      int past = 16 * lb + $urandom_range(0, 16 * (MAX_LAMBDA_BYTES - lb) - 1);
      capture_dig_msg();
      @(negedge clk_i);
      dut.u_sign.reg_q[TREG_DIG_MSG][past] = ~dut.u_sign.reg_q[TREG_DIG_MSG][past];
      expect_fault("dig_msg bit past 2 LB bytes flipped", 1'b0);
      run(sign_cmd(TR_CLEAR), eq);
    end

    // a new capture ends the check of the old digest when it is taken
    capture_dig_msg();
    begin
      byte unsigned msg[];
      msg = new[2 * lb];
      foreach (msg[k]) msg[k] = byte'($urandom);
      target = done_count + 1;
      issue(sign_cmd(TR_CAPTURE, TREG_DIG_MSG));
      while (dut.u_sign.state_q != S_RECV_CODE) @(posedge clk_i);
      @(negedge clk_i);
      dut.u_sign.reg_q[TREG_DIG_MSG][b] = ~dut.u_sign.reg_q[TREG_DIG_MSG][b];
      expect_fault("old dig_msg bit flipped while a new capture waits for its bytes", 1'b0);
      push_sqz(msg, 2 * lb);
      wait_dones(target);
      expect_fault("dig_msg captured again", 1'b0);
    end
    run(sign_cmd(TR_CLEAR), eq);

    // the parity is the one taken when each word was received
    target = done_count + 1;
    for (int k = 0; k < 8; k++) begin
      sqz_bytes[0].push_back(byte'($urandom));
      sqz_last[0].push_back(1'b0);
    end
    issue(sign_cmd(TR_CAPTURE, TREG_DIG_MSG));
    while (dut.u_sign.word_q == 0) @(posedge clk_i);
    @(negedge clk_i);
    dut.u_sign.rx_q[b%64] = ~dut.u_sign.rx_q[b%64];
    for (int k = 8; k < 2 * lb; k++) begin
      sqz_bytes[0].push_back(byte'($urandom));
      sqz_last[0].push_back(k == 2 * lb - 1);
    end
    wait_dones(target);
    expect_fault("first dig_msg word flipped between its receipt and the last word", 1'b1);
    run(sign_cmd(TR_CLEAR), eq);
    expect_fault("clear after the dig_msg faults", 1'b0);
  endtask

  // SIGN-SIDE REFERENCE-TREE UPSET
  task automatic run_sign_parity_case(input int fast, input int lambda_bytes, input int t,
                                      input int seed);
    logic eq;
    sign_expect_t e;
    int node;
    int errors_before = errors;
    lb = lambda_bytes;
    sign_expect(fast, t, t / 2, 0, seed, e);
    sign_restore(e);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    run(sign_cmd(TR_CLEAR), eq);
    node = fast ? $urandom_range(5, 4 + t) : $urandom_range(0, 2 * t - 2);
    issue(sign_cmd(TR_REF_BUILD));
    while (dut.u_sign.u_ref.build_state_q == 0) @(posedge clk_i);
    repeat ($urandom_range(0, t - 1)) @(posedge clk_i);
    @(negedge clk_i);
    dut.u_sign.u_ref.node_q[node] = ~dut.u_sign.u_ref.node_q[node];
    wait_dones(done_count + 1);
    expect_fault("Sign-side reference tree upset during the build", 1'b1);
    run(sign_cmd(TR_CLEAR), eq);
    $display("sign parity case t=%0d node=%0d: %s", t, node,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // SECRET REGISTERS ON THE PACKER STREAM
  // An upset during an emit must not route the root seed or seed_e to the packer. Secret bytes
  // are drawn from 8'h80 to 8'hff and every public byte from 8'h01 to 8'h7f, so a packer byte
  // with the value of any secret byte is a leak.
  localparam int unsigned S_EMIT_CODE = 2;  // S_EMIT of cel_tree_sign

  typedef enum int {
    LK_SEL_SEED,     // header emit, register select turned to TREG_SEED
    LK_SEL_SEED_E,   // header emit, register select turned to TREG_SEED_E
    LK_DEST_SEED_E,  // seed_e towards the sponge, destination turned to the packer
    LK_DEST_SEED,    // root seed towards the sponge, destination turned to the packer
    LK_DEST_N,       // header emit, complement of the destination flipped
    LK_KIND          // seed node release, emit kind turned to a register emit
  } leak_upset_e;

  function automatic void draw_bytes(output byte unsigned b[], input int n, input bit secret);
    b = new[n];
    foreach (b[k]) begin
      b[k] = secret ? 8'($urandom_range(8'h80, 8'hff)) : 8'($urandom_range(8'h01, 8'h7f));
    end
  endfunction

  // packer bytes from index `from` on with the value of a byte of either secret
  function automatic int secret_hits(input int from, input byte unsigned a[],
                                     input byte unsigned b[]);
    int n = 0;
    for (int k = from; k < out_bytes.size(); k++) begin
      bit hit = 1'b0;
      foreach (a[j]) hit |= (out_bytes[k] == a[j]);
      foreach (b[j]) hit |= (out_bytes[k] == b[j]);
      n += int'(hit);
    end
    return n;
  endfunction

  // The header emit of dig_chall2 must leave whole, with no fault and no secret byte.
  task automatic header_emit(input byte unsigned header[], input byte unsigned root[],
                             input byte unsigned seed_e[], input string what);
    logic eq;
    byte unsigned got[];
    out_bytes.delete();
    out_last.delete();
    run(sign_cmd(TR_EMIT, TREG_DIG_CHALL2, 0, 1'b1), eq);
    checks++;
    if (secret_hits(0, root, seed_e) != 0) begin
      fail($sformatf("%s: secret bytes on the packer stream", what));
    end
    pop_out(2 * lb, got);
    foreach (got[k]) begin
      if (got[k] != header[k]) begin
        fail($sformatf("%s: header byte %0d is %02x, want %02x", what, k, got[k], header[k]));
        break;
      end
    end
    expect_fault(what, 1'b0);
  endtask

  task automatic leak_upset(input leak_upset_e u, input int starter, input byte unsigned root[],
                            input byte unsigned seed_e[], input byte unsigned header[]);
    logic eq;
    tree_cmd_t c;
    int words;
    int beats;
    int sent;
    int flip_at;
    int target;
    int waited;
    int hits;
    bit live;
    string what;
    what = u.name();
    unique case (u)
      LK_DEST_SEED_E: c = sign_cmd(TR_EMIT, TREG_SEED_E);
      LK_DEST_SEED: c = sign_cmd(TR_EMIT, TREG_SEED);
      LK_KIND: c = sign_cmd(TR_EMIT_BODY, TREG_SEED, starter, 1'b1);
      default: c = sign_cmd(TR_EMIT, TREG_DIG_CHALL2, 0, 1'b1);
    endcase
    if (u == LK_KIND) run(sign_cmd(TR_REF_BUILD), eq);
    words = (c.reg_sel == TREG_SEED) ? lb / 8 : lb / 4;
    // the root seed fills only the low half of a register, so its select turns before it leaves
    beats = $urandom_range(0, ((u == LK_SEL_SEED) ? lb / 8 : words) - 1);
    out_bytes.delete();
    out_last.delete();
    abs_bytes.delete();
    abs_last.delete();

    // the flip goes in after `beats` beats of the emit have left
    target = done_count + 1;
    issue(c);
    waited = 0;
    do begin
      @(negedge clk_i);
      sent = (c.to_pack ? out_bytes.size() : abs_bytes.size()) / 8;
      if (++waited > CMD_TIMEOUT) begin
        fail($sformatf("%s: the emit never reached beat %0d", what, beats));
        $finish;
      end
    end while (!(dut.u_sign.state_q == S_EMIT_CODE && sent >= beats));
    unique case (u)
      LK_SEL_SEED, LK_SEL_SEED_E: live = (dut.u_sign.cmd_q.reg_sel == TREG_DIG_CHALL2);
      LK_DEST_SEED_E, LK_DEST_SEED:
      live = !dut.u_sign.emit_to_pack_q && dut.u_sign.emit_to_pack_n_q;
      LK_DEST_N: live = dut.u_sign.emit_to_pack_q && !dut.u_sign.emit_to_pack_n_q;
      default: live = (dut.u_sign.emit_kind_q == cel_tree_pkg::EK_LEAF);
    endcase
    checks++;
    if (!live || sent != beats) fail($sformatf("%s: the upset missed a live emit", what));
    // The upset breaks the Sign side's own output assertions on purpose, so they are off from
    // the flip until the abort.
    $assertoff(0, dut.u_sign);
    flip_at = out_bytes.size();
    unique case (u)
      LK_SEL_SEED: dut.u_sign.cmd_q.reg_sel = TREG_SEED;
      LK_SEL_SEED_E: dut.u_sign.cmd_q.reg_sel = TREG_SEED_E;
      LK_DEST_SEED_E, LK_DEST_SEED: dut.u_sign.emit_to_pack_q = 1'b1;
      LK_DEST_N: dut.u_sign.emit_to_pack_n_q = 1'b1;
      default: dut.u_sign.emit_kind_q = cel_tree_pkg::EK_REG;
    endcase

    // The sequencer aborts a few cycles after fault_o, and without a fault the emit runs out.
    waited = 0;
    while (!fault && done_count < target && waited < 64) begin
      @(posedge clk_i);
      waited++;
    end
    if (fault) repeat ($urandom_range(0, 3)) @(posedge clk_i);
    checks++;
    if (!fault) fail($sformatf("%s: fault_o did not rise", what));
    hits = secret_hits(flip_at, root, seed_e);
    if (hits != 0) fail($sformatf("%s: %0d secret bytes on the packer stream", what, hits));
    if (c.reg_sel == TREG_DIG_CHALL2) begin
      for (int k = 0; k < flip_at; k++) begin
        if (out_bytes[k] != header[k]) begin
          fail($sformatf("%s: header byte %0d before the upset is %02x", what, k, out_bytes[k]));
          break;
        end
      end
    end
    $display("  %s after %0d of %0d beats: %0d packer bytes after the upset, fault_o %0b", what,
             beats, words, out_bytes.size() - flip_at, fault);

    // clean after the abort: fault_o low and the header leaves whole
    pulse_abort();
    $asserton(0, dut.u_sign);
    expect_fault({what, ": after the abort"}, 1'b0);
    header_emit(header, root, seed_e, {what, ": header emit after the abort"});
  endtask

  task automatic run_sign_leak_case(input int fast, input int lambda_bytes, input int t,
                                    input int seed);
    logic eq;
    sign_expect_t e;
    byte unsigned root[], seed_e[], salt[], header[], copy[];
    int starter = -1;
    int hits;
    int errors_before = errors;
    lb = lambda_bytes;
    sign_expect(fast, t, t / 2, 0, seed, e);
    sign_restore(e);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    for (int r = 0; r < t; r++) begin
      if (e.chall2[r] && starter < 0 && tb_ref_starts(r) != 0) starter = r;
    end
    draw_bytes(root, lb, 1'b1);
    draw_bytes(seed_e, 2 * lb, 1'b1);
    draw_bytes(salt, 2 * lb, 1'b0);
    draw_bytes(header, 2 * lb, 1'b0);
    draw_bytes(copy, 2 * lb, 1'b0);
    foreach (root[k]) copy[k] = root[k];

    run(sign_cmd(TR_CLEAR), eq);
    push_rng(root, lb);
    run(sign_cmd(TR_LOAD, TREG_SEED), eq);
    push_rng(seed_e, 2 * lb);
    run(sign_cmd(TR_LOAD, TREG_SEED_E), eq);
    push_rng(salt, 2 * lb);
    run(sign_cmd(TR_LOAD, TREG_SALT), eq);
    push_rng(header, 2 * lb);
    run(sign_cmd(TR_LOAD, TREG_DIG_CHALL2), eq);
    push_rng(copy, 2 * lb);
    run(sign_cmd(TR_LOAD, TREG_DIG_MSG), eq);
    run(sign_cmd(TR_SEED_LEAVES), eq);

    // controls: the header leaves whole, and a public register holding a copy of the root seed
    // shows the scan finds its bytes
    header_emit(header, root, seed_e, "header emit without an upset");
    out_bytes.delete();
    out_last.delete();
    run(sign_cmd(TR_EMIT, TREG_DIG_MSG, 0, 1'b1), eq);
    hits = secret_hits(0, root, seed_e);
    checks++;
    if (hits != lb) begin
      fail($sformatf("the scan found %0d bytes of a root seed copy, want %0d", hits, lb));
    end
    out_bytes.delete();
    out_last.delete();

    for (int u = LK_SEL_SEED; u <= LK_KIND; u++) begin
      leak_upset(leak_upset_e'(u), starter, root, seed_e, header);
    end
    run(sign_cmd(TR_CLEAR), eq);
    $display("sign leak case %s lb=%0d t=%0d: %s", fast ? "fast" : "truncated", lb, t,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // REFERENCE-TREE UPSET DURING THE BUILD
  // One node bit of the Verify side's reference tree is flipped while
  // TR_REF_BUILD runs, which must raise fault_o; TR_CLEAR then lowers it.
  task automatic run_parity_case(input int lambda_bytes, input int t, input int w, input int seed);
    logic eq;
    int   target;
    int   node;
    int   delay;
    int   errors_before = errors;
    lb = lambda_bytes;
    void'(tb_ref_build(0, lb, t, w, 0, seed));
    cfg = '0;
    cfg.desc.tree = TREE_TRUNCATED;
    cfg.desc.lambda = (lb == 16) ? LAMBDA_128 : (lb == 24) ? LAMBDA_192 : LAMBDA_256;
    cfg.desc.t = T_W'(t);
    cfg.desc.w = T_W'(w);
    cfg.lambda_bytes = 6'(lb);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    chall2 = '0;
    for (int i = 0; i < t; i++) chall2[i] = (tb_ref_chall2(i) != 0);
    run(make_cmd(TR_CLEAR), eq);
    node   = $urandom_range(0, 2 * t - 2);
    delay  = $urandom_range(1, t + tb_ref_depth());
    target = done_count + 1;
    issue(make_cmd(TR_REF_BUILD));
    while (dut.u_verify.u_ref.build_state_q == 0) @(posedge clk_i);
    repeat (delay - 1) @(posedge clk_i);
    @(negedge clk_i);
    dut.u_verify.u_ref.node_q[node] = ~dut.u_verify.u_ref.node_q[node];
    wait_dones(target);
    repeat (2) @(posedge clk_i);
    checks++;
    if (!fault)
      fail($sformatf("node %0d flipped %0d cycles into the build went unseen", node, delay));
    run(make_cmd(TR_CLEAR), eq);
    @(posedge clk_i);
    checks++;
    if (fault) fail("fault_o still high after TR_CLEAR");

    // The same upset while the side is idle is no fault until a command uses the tree.
    run(make_cmd(TR_REF_BUILD), eq);
    @(negedge clk_i);
    dut.u_verify.u_ref.node_q[node] = ~dut.u_verify.u_ref.node_q[node];
    repeat (20) @(posedge clk_i);
    checks++;
    if (fault) fail($sformatf("node %0d flipped while idle raised fault_o", node));
    run(make_cmd(TR_COVER_QUERY, TREG_SALT, 0), eq);
    expect_fault("node flipped while idle, then a cover query", 1'b1);
    run(make_cmd(TR_CLEAR), eq);
    @(posedge clk_i);
    checks++;
    if (fault) fail("fault_o still high after TR_CLEAR");
    $display("parity case t=%0d node=%0d delay=%0d: %s", t, node, delay,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // TWO PATHS: FAST-FORWARD REGISTERS AND HOLDING STORAGE
  // These reach into the two-path structure, which a one-path build does not have, so they
  // sit in a generate block and run when the main sequence asks for them.
  bit hold_go = 1'b0;
  bit hold_finished = 1'b0;
  int own_past_held[PATHS];  // counted by the two-path block

  task automatic pulse_abort();
    abort <= 1'b1;
    flush <= 1'b1;
    repeat (4) @(posedge clk_i);
    abort <= 1'b0;
    flush <= 1'b0;
    flush_streams();
    @(posedge clk_i);
  endtask

  task automatic verify_setup(input int fast, input int lambda_bytes, input int t, input int w,
                              input int seed);
    logic eq;
    byte unsigned salt[];
    lb = lambda_bytes;
    void'(tb_ref_build(fast, lb, t, w, 0, seed));
    cfg = '0;
    cfg.desc.tree = fast ? TREE_FAST : TREE_TRUNCATED;
    cfg.desc.lambda = (lb == 16) ? LAMBDA_128 : (lb == 24) ? LAMBDA_192 : LAMBDA_256;
    cfg.desc.t = T_W'(t);
    cfg.desc.w = T_W'(w);
    cfg.lambda_bytes = 6'(lb);
    cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
    chall2 = '0;
    for (int i = 0; i < t; i++) chall2[i] = (tb_ref_chall2(i) != 0);
    expect_secret = 1'b0;
    run(make_cmd(TR_CLEAR), eq);
    salt = new[2 * lb];
    foreach (salt[k]) salt[k] = byte'(tb_ref_salt(k));
    push_pack(salt, 2 * lb);
    run(make_cmd(TR_LOAD, TREG_SALT), eq);
    run(make_cmd(TR_REF_BUILD), eq);
  endtask

  // cycles in which a core is offered a sponge command, over a stretch
  task automatic count_offers(input int core, input int cycles, output int offers);
    offers = 0;
    repeat (cycles) begin
      @(posedge clk_i);
      if (shake_cmd_valid[core]) offers++;
    end
  endtask

  if (PATHS > 1) begin : g_two_path_tests
    // FAST-FORWARD REGISTERS
    // TR_EMIT_SEED_SALT ends once the beat is in the core's register, whether or not the core
    // takes it, and the tree's own sponge command for that core waits until it has.
    task automatic run_ff_case(input int seed);
      logic eq;
      sign_expect_t e;
      ff_beat_t b;
      bit got;
      bit same;
      int i0, i1, r, target, offers;
      int calls;
      byte unsigned want[], data[];
      int errors_before = errors;

      // Sign side: core 1 holds its beat while core 0 goes on
      lb = 24;
      sign_expect(0, 16, 8, 0, seed, e);
      sign_restore(e);
      cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
      run(sign_cmd(TR_CLEAR), eq);
      load_seed_salt(e);
      run(sign_cmd(TR_SEED_LEAVES), eq);
      i1 = $urandom_range(0, 15);
      i0 = (i1 + 1 + $urandom_range(0, 14)) % 16;
      ff_hold[1] <= 1'b1;
      run(on_core(sign_cmd(TR_ROUND_SEED, TREG_SALT, i1), 1), eq);
      run(on_core(sign_cmd(TR_EMIT_SEED_SALT, TREG_SALT, i1), 1), eq);
      repeat (8) @(posedge clk_i);
      checks++;
      if (!ff_valid[1] || ff_beats[1].size() != 0) begin
        fail("TR_EMIT_SEED_SALT to core 1 did not end with its beat held for the core");
      end
      if (ff_valid[0]) fail("a beat for core 1 was offered to core 0");
      check_round_seed(e, i0 - (i0 % 2), same);
      checks++;
      if (!same) fail("core 0's seed || salt wrong while core 1 holds its own");

      // the builder's first sponge command waits for core 0's register
      ff_hold[0] <= 1'b1;
      run(on_core(sign_cmd(TR_EMIT_SEED_SALT, TREG_SALT, i0), 0), eq);
      sponge_hold <= 1'b1;
      calls = sponge_calls;
      target = done_count + 1;
      issue(sign_cmd(TR_SEED_LEAVES));
      count_offers(0, 60, offers);
      checks++;
      if (offers != 0) fail("sponge command offered to core 0 while its register was full");
      ff_hold[0] <= 1'b0;
      get_ff(0, b, got);
      want = new[3 * lb];
      for (int k = 0; k < lb; k++) want[k] = e.seeds[(i0-(i0%2))*lb+k];
      for (int k = 0; k < 2 * lb; k++) want[lb+k] = e.salt[k];
      checks++;
      if (!got || !ff_matches(b, want, 3 * lb)) fail("held seed || salt of core 0 wrong");
      count_offers(0, 20, offers);
      checks++;
      if (offers == 0) fail("sponge command not offered once core 0's register emptied");

      // The builder's second step runs on core 1, so its register is emptied before the
      // sponge takes any step, and the held beat is checked before a step can reach it.
      ff_hold[1] <= 1'b0;
      get_ff(1, b, got);
      for (int k = 0; k < lb; k++) want[k] = e.seeds[i1*lb+k];
      checks++;
      if (!got || !ff_matches(b, want, 3 * lb)) fail("held seed || salt of core 1 wrong");
      sponge_hold <= 1'b0;
      wait_dones(target);
      check_round_seed(e, i1, same);
      checks++;
      if (!same) fail("round seed wrong after the held SeedLeaves");
      if (sponge_calls - calls != 15) fail("SeedLeaves lost a sponge call behind the register");

      // Verify side: seed expansion on core 1 waits for core 1's register
      verify_setup(0, 16, 16, 15, seed + 1);
      r = -1;
      for (int i = 0; i < 16; i++) begin
        if (r < 0 && tb_ref_chall2(i) != 0 && tb_ref_starts(i) != 0 &&
            tb_ref_cover(i) != leaf_of(0, 16, i)) begin
          r = i;
        end
      end
      checks++;
      if (r < 0) begin
        fail("no cover node above a leaf");
      end else begin
        calls = sponge_on_core[1];
        ff_hold[1] <= 1'b1;
        run(on_core(make_cmd(TR_EMIT_SEED_SALT, TREG_SALT, r), 1), eq);
        data = new[3 * lb];
        for (int k = 0; k < 3 * lb; k++) data[k] = byte'(tb_ref_pair(r, k));
        push_pack(data, 3 * lb);
        target = done_count + 1;
        issue(make_cmd(TR_ROUND_SEED, TREG_SALT, r));
        count_offers(1, 60, offers);
        checks++;
        if (offers != 0) fail("sponge command offered to core 1 while its register was full");
        ff_hold[1] <= 1'b0;
        get_ff(1, b, got);
        checks++;
        if (!got || int'(b.nbytes) != 3 * lb) fail("held beat of core 1 lost");
        wait_dones(target);
        run(on_core(make_cmd(TR_EMIT_SEED_SALT, TREG_SALT, r), 0), eq);
        get_ff(0, b, got);
        want = new[3 * lb];
        for (int k = 0; k < lb; k++) want[k] = byte'(tb_ref_seed(r, k));
        for (int k = 0; k < 2 * lb; k++) want[lb+k] = byte'(tb_ref_salt(k));
        checks++;
        if (!got || !ff_matches(b, want, 3 * lb)) fail("seed expanded behind the register wrong");
        if (sponge_on_core[1] == calls) fail("the seed expansion ran no sponge call on core 1");
      end
      checks++;
      if (fault) fail("fault_o high in the fast-forward case");
      if (!streams_idle()) fail("streams left with data after the fast-forward case");
      $display("fast-forward register case: %s", errors == errors_before ? "ok" : "FAILED");
    endtask

    // HOLDING STORAGE UPSETS
    function automatic int hold_level(input int core);
      if (core == 0) return int'(dut.g_two_paths.u_cores.g_core[0].u_hold.level_q);
      return int'(dut.g_two_paths.u_cores.g_core[1].u_hold.level_q);
    endfunction

    function automatic int hold_rd(input int core);
      if (core == 0) return int'(dut.g_two_paths.u_cores.g_core[0].u_hold.rd_q);
      return int'(dut.g_two_paths.u_cores.g_core[1].u_hold.rd_q);
    endfunction

    task automatic flip_hold_word(input int core, input int entry, input int bit_index);
      $assertoff(0, dut.g_two_paths);
      @(negedge clk_i);
      if (core == 0) dut.g_two_paths.u_cores.g_core[0].u_hold.word_q[entry][bit_index] ^= 1'b1;
      else dut.g_two_paths.u_cores.g_core[1].u_hold.word_q[entry][bit_index] ^= 1'b1;
    endtask

    task automatic flip_hold_level(input int core);
      $assertoff(0, dut.g_two_paths);
      @(negedge clk_i);
      if (core == 0) dut.g_two_paths.u_cores.g_core[0].u_hold.level_q[0] ^= 1'b1;
      else dut.g_two_paths.u_cores.g_core[1].u_hold.level_q[0] ^= 1'b1;
    endtask

    task automatic flip_ff(input int core, input int bit_index, input bit valid_pair);
      $assertoff(0, dut.g_two_paths);
      @(negedge clk_i);
      if (core == 0) begin
        if (valid_pair) dut.g_two_paths.u_cores.g_core[0].u_ff.valid_n_q ^= 1'b1;
        else dut.g_two_paths.u_cores.g_core[0].u_ff.data_q[bit_index] ^= 1'b1;
      end else begin
        if (valid_pair) dut.g_two_paths.u_cores.g_core[1].u_ff.valid_n_q ^= 1'b1;
        else dut.g_two_paths.u_cores.g_core[1].u_ff.data_q[bit_index] ^= 1'b1;
      end
    endtask

    task automatic flip_cmt1(input int core, input int word, input int bit_index);
      $assertoff(0, dut.g_two_paths);
      @(negedge clk_i);
      dut.g_two_paths.u_cmt1.reg_q[core][word][bit_index] ^= 1'b1;
    endtask

    task automatic flip_own(input int core);
      $assertoff(0, dut.g_two_paths);
      @(negedge clk_i);
      dut.g_two_paths.u_cores.own_n_q[core] ^= 1'b1;
    endtask

    // 0 the core whose buffer a capture reads, 1 the core whose fast-forward register is written,
    // 2 the parity over both
    task automatic flip_cores(input int which);
      $assertoff(0, dut.g_two_paths);
      @(negedge clk_i);
      unique case (which)
        0: dut.g_two_paths.u_cores.run_core_q ^= 1'b1;
        1: dut.g_two_paths.u_cores.ff_core_q ^= 1'b1;
        default: dut.g_two_paths.u_cores.core_parity_q ^= 1'b1;
      endcase
    endtask

    // An upset breaks the handshake and pointer assertions of the storage it hits, so they are
    // off from the flip until the clear or abort that empties the storage.
    task automatic clear_upset(input bit by_abort);
      logic eq;
      if (by_abort) pulse_abort();
      else run(make_cmd(TR_CLEAR), eq);
      $asserton(0, dut.g_two_paths);
    endtask

    task automatic run_hold_fault_case(input int seed);
      logic eq;
      byte unsigned data[], got[];
      int errors_before = errors;
      verify_setup(0, 32, 16, 8, seed);
      expect_fault("two-path unit after a clear", 1'b0);
      for (int c = 0; c < 2; c++) begin
        string core = $sformatf("core %0d", c);
        data = new[2 * lb];

        // a digest waiting in the holding buffer, then after its capture
        foreach (data[k]) data[k] = 8'($urandom);
        push_sqz(data, 2 * lb, c);
        wait_taken(c, 0, "a digest");
        flip_hold_word(c, (hold_rd(c) + $urandom_range(0, hold_level(c) - 1)) % 16,
                       $urandom_range(0, $bits(bs_beat_t) - 1));
        expect_fault({"holding buffer word of ", core, " that holds a digest"}, 1'b1);
        clear_upset(1'b0);
        expect_fault({"clear after a holding buffer upset of ", core}, 1'b0);
        checks++;
        if (hold_level(c) != 0) fail({"clear left words in the holding buffer of ", core});
        foreach (data[k]) data[k] = 8'($urandom);
        push_sqz(data, 2 * lb, c);
        run(on_core(make_cmd(TR_CAPTURE, TREG_DIG_MSG), c), eq);
        flip_hold_word(c, $urandom_range(0, 15), $urandom_range(0, $bits(bs_beat_t) - 1));
        expect_fault({"holding buffer word of ", core, " after its capture"}, 1'b0);

        // the level, which says which words hold data
        flip_hold_level(c);
        expect_fault({"holding buffer level of ", core}, 1'b1);
        clear_upset(1'b1);
        expect_fault({"abort after a level upset of ", core}, 1'b0);

        // fast-forward register, full and empty
        ff_hold[c] <= 1'b1;
        run(on_core(make_cmd(TR_EMIT_SEED_SALT), c), eq);
        flip_ff(c, $urandom_range(0, $bits(ff_beat_t) - 1), 1'b0);
        expect_fault({"fast-forward register of ", core, " that holds a beat"}, 1'b1);
        clear_upset(1'b0);
        expect_fault({"clear after a fast-forward upset of ", core}, 1'b0);
        checks++;
        if (ff_valid[c]) fail({"clear left a beat in the fast-forward register of ", core});
        ff_hold[c] <= 1'b0;
        flip_ff(c, $urandom_range(0, $bits(ff_beat_t) - 1), 1'b0);
        expect_fault({"empty fast-forward register of ", core}, 1'b0);
        flip_ff(c, 0, 1'b1);
        expect_fault({"fast-forward valid pair of ", core}, 1'b1);
        checks++;
        if (ff_valid[c]) fail({"a split valid pair offered a beat to ", core});
        clear_upset(1'b0);
        expect_fault({"clear after a valid pair upset of ", core}, 1'b0);

        // cmt_1 register, holding a value and cleared
        foreach (data[k]) data[k] = 8'($urandom);
        push_pack(data, 2 * lb);
        run(on_core(make_cmd(TR_LOAD, TREG_CMT1), c), eq);
        flip_cmt1(c, $urandom_range(0, 7), $urandom_range(0, 63));
        expect_fault({"cmt_1 register of ", core, " that holds a value"}, 1'b1);
        clear_upset(1'b0);
        expect_fault({"clear after a cmt_1 upset of ", core}, 1'b0);
        flip_cmt1(c, $urandom_range(0, 7), $urandom_range(0, 63));
        expect_fault({"cleared cmt_1 register of ", core}, 1'b0);
        clear_upset(1'b0);

        // the flag that routes the core's own sponge output
        flip_own(c);
        expect_fault({"own-output flag of ", core}, 1'b1);
        clear_upset(1'b1);
        expect_fault({"abort after an own-output flag upset of ", core}, 1'b0);
      end

      // words above 2 LB bytes hold no data at lambda 128
      verify_setup(0, 16, 16, 8, seed + 1);
      data = new[2 * lb];
      foreach (data[k]) data[k] = 8'($urandom);
      push_pack(data, 2 * lb);
      run(on_core(make_cmd(TR_LOAD, TREG_CMT1), 1), eq);
      flip_cmt1(1, $urandom_range(4, 7), $urandom_range(0, 63));
      expect_fault("cmt_1 register word above 2 LB bytes", 1'b0);
      run(on_core(make_cmd(TR_EMIT, TREG_CMT1, 0, 1'b1), 1), eq);
      pop_out(2 * lb, got);
      checks++;
      foreach (got[k]) begin
        if (got[k] != data[k]) begin
          fail("cmt_1 register of core 1 read back wrong at lambda 128");
          break;
        end
      end
      flip_cmt1(1, $urandom_range(0, 3), $urandom_range(0, 63));
      expect_fault("cmt_1 register word at lambda 128", 1'b1);
      clear_upset(1'b0);
      expect_fault("clear after the last upset", 1'b0);
      checks++;
      if (!streams_idle()) fail("streams left with data after the holding storage case");
      $display("holding storage upset case: %s", errors == errors_before ? "ok" : "FAILED");
    endtask

    // CORES OF THE RUNNING COMMAND
    // Each register flipped while the unit is idle raises one fault. The abort, or a TR_CLEAR,
    // ends it, and a capture and a fast-forward beat on each core then come out right with no
    // fault after them.
    task automatic run_cores_fault_case(input int seed);
      logic eq;
      byte unsigned data[], got[];
      ff_beat_t b;
      bit found;
      string names[3] = '{
          "core of the running command",
          "core of the fast-forward register",
          "parity of the cores"
      };
      int errors_before = errors;
      verify_setup(0, 24, 16, 8, seed);
      expect_fault("two-path unit before the cores upsets", 1'b0);
      for (int n = 0; n < 4; n++) begin
        int which = n % 3;
        bit by_abort = (n < 3);
        string what = {names[which], by_abort ? ", then an abort" : ", then TR_CLEAR"};
        flip_cores(which);
        expect_fault({what, ": flipped while idle"}, 1'b1);
        clear_upset(by_abort);
        expect_fault({what, ": after the recovery"}, 1'b0);
        if (!by_abort) begin
          verify_setup(0, 24, 16, 8, seed + n);
        end
        for (int c = 0; c < 2; c++) begin
          string core = $sformatf("core %0d", c);
          data = new[2 * lb];
          foreach (data[k]) data[k] = 8'($urandom);
          push_sqz(data, 2 * lb, c);
          run(on_core(make_cmd(TR_CAPTURE, TREG_DIG_MSG), c), eq);
          run(make_cmd(TR_EMIT, TREG_DIG_MSG, 0, 1'b1), eq);
          pop_out(2 * lb, got);
          checks++;
          foreach (got[k]) begin
            if (got[k] != data[k]) begin
              fail({what, ": digest captured from ", core, " read back wrong"});
              break;
            end
          end
          run(on_core(make_cmd(TR_EMIT_SEED_SALT), c), eq);
          get_ff(c, b, found);
          checks++;
          if (!found || int'(b.nbytes) != 3 * lb) begin
            fail({what, ": no seed || salt beat reached ", core});
          end else begin
            for (int k = 0; k < 2 * lb; k++) begin
              if (b.data[(lb+k)*8+:8] != byte'(tb_ref_salt(k))) begin
                fail({what, ": salt of the beat to ", core, " wrong"});
                break;
              end
            end
          end
        end
        expect_fault({what, ": commands after the recovery"}, 1'b0);
      end
      checks++;
      if (!streams_idle()) fail("streams left with data after the cores case");
      $display("cores upset case: %s", errors == errors_before ? "ok" : "FAILED");
    endtask

    // CAPTURE STATE OF THE SEED TREE EXPANSION
    // One register of a core's capture, write slot or owed count, or the core's parity bit, is
    // flipped while SeedLeaves runs and once while the unit is idle. Each raises a fault, the
    // abort ends it, and a SeedLeaves after the clear must give the reference seeds.
    task automatic flip_capture(input int core, input int which);
      @(negedge clk_i);
      if (core == 0) begin
        unique case (which)
          0: dut.u_sign.u_build.cap_addr_q[0] ^= 1'b1;
          1: dut.u_sign.u_build.cap_word_q[0] ^= 1'b1;
          2: dut.u_sign.u_build.owed_q[0] ^= 1'b1;
          3: dut.u_sign.u_build.wr_addr_q[1] ^= 1'b1;
          4: dut.u_sign.u_build.cap_last_q[0] ^= 1'b1;
          default: dut.u_sign.u_build.g_split.cap_parity_q[0] ^= 1'b1;
        endcase
      end else begin
        unique case (which)
          0: dut.u_sign.u_build.g_split.addr1_q[0] ^= 1'b1;
          1: dut.u_sign.u_build.g_split.word1_q[0] ^= 1'b1;
          2: dut.u_sign.u_build.g_split.owed1_q[0] ^= 1'b1;
          3: dut.u_sign.u_build.g_split.slot1_addr_q[1] ^= 1'b1;
          4: dut.u_sign.u_build.g_split.last1_q[0] ^= 1'b1;
          default: dut.u_sign.u_build.g_split.cap_parity_q[PATHS-1] ^= 1'b1;
        endcase
      end
    endtask

    function automatic bit capture_active(input int core);
      if (core == 0) return dut.u_sign.u_build.cap_active_q;
      return dut.u_sign.u_build.g_split.active1_q;
    endfunction

    task automatic capture_abort();
      abort <= 1'b1;
      flush <= 1'b1;
      repeat (4) @(posedge clk_i);
      abort <= 1'b0;
      flush <= 1'b0;
      flush_streams();
      @(posedge clk_i);
      done_count = 0;
      $asserton(0, dut.u_sign.u_build);
    endtask

    task automatic run_capture_fault_case(input int fast, input int seed);
      logic eq;
      sign_expect_t e;
      bit same;
      int waited;
      int errors_before = errors;
      string names[6] = '{"capture address", "word count", "owed count", "write slot address",
                          "last node", "parity bit"};
      lb = 16;
      sign_expect(fast, 16, 8, 0, seed, e);
      sign_restore(e);
      cfg.depth = TREE_DEPTH_W'(tb_ref_depth());
      for (int c = 0; c < 2; c++) begin
        for (int which = 0; which < 6; which++) begin
          string what = $sformatf("core %0d %s", c, names[which]);
          run(sign_cmd(TR_CLEAR), eq);
          load_seed_salt(e);
          $assertoff(0, dut.u_sign.u_build);
          issue(sign_cmd(TR_SEED_LEAVES));
          waited = 0;
          while (!capture_active(c) && waited < 2000) begin
            @(posedge clk_i);
            waited++;
          end
          checks++;
          if (!capture_active(c)) fail({what, ": the capture never started"});
          repeat ($urandom_range(0, 2)) @(posedge clk_i);
          flip_capture(c, which);
          expect_fault({what, " flipped during SeedLeaves"}, 1'b1);
          capture_abort();
          run(sign_cmd(TR_CLEAR), eq);
          expect_fault({what, ": after the abort and a clear"}, 1'b0);
        end

        // between commands, with the unit idle
        $assertoff(0, dut.u_sign.u_build);
        flip_capture(c, $urandom_range(0, 5));
        expect_fault($sformatf("core %0d capture state flipped while idle", c), 1'b1);
        capture_abort();
        expect_fault($sformatf("core %0d capture state: after the abort", c), 1'b0);
      end

      // a clean SeedLeaves on both cores after the upsets
      run(sign_cmd(TR_CLEAR), eq);
      load_seed_salt(e);
      run(sign_cmd(TR_SEED_LEAVES), eq);
      for (int i = 0; i < 8; i++) begin
        check_round_seed(e, i, same);
        checks++;
        if (!same) fail($sformatf("round seed %0d wrong after the capture upsets", i));
      end
      expect_fault("SeedLeaves after the capture upsets", 1'b0);
      $display("capture upset case %s: %s", fast ? "fast" : "truncated",
               errors == errors_before ? "ok" : "FAILED");
    endtask

    // A core takes the tree's own sponge command while its holding buffer keeps a digest for a
    // later command, so the command's output must pass the buffer.
    for (genvar c = 0; c < PATHS; c++) begin : g_own_past_held
      always @(posedge clk_i) begin
        if (rst_ni && shake_cmd_valid[c] && shake_cmd_ready[c] &&
            (dut.g_two_paths.u_cores.g_core[c].u_hold.level_q != 0)) begin
          own_past_held[c]++;
        end
      end
    end


    initial begin
      wait (hold_go);
      stall_pct = 20;
      run_ff_case(900);
      run_ff_case(901);
      stall_pct = 0;
      run_hold_fault_case(910);
      stall_pct = 30;
      run_hold_fault_case(911);
      stall_pct = 0;
      run_cores_fault_case(920);
      stall_pct = 30;
      run_cores_fault_case(921);
      stall_pct = 0;
      run_capture_fault_case(0, 940);
      stall_pct = 30;
      run_capture_fault_case(1, 941);
      hold_finished = 1'b1;
    end
  end

  // SUITES
  // Cases are queued first and run from one call site, which keeps the
  // compiled testbench small.
  typedef struct {
    int abort_first;
    int fast;
    int lb;
    int t;
    int w;
    int mode;
    int seed;
    int corrupt;
    int stall;
    int parity;
  } case_t;

  case_t cases[$];
  int t_list[] = '{2, 3, 4, 5, 16, 21, 24};
  int lb_list[] = '{16, 24, 32};

  function automatic void add(input int fast, input int lb, input int t, input int w,
                              input int mode, input int seed, input int corrupt, input int stall,
                              input int abort_first = 0);
    case_t c;
    c.abort_first = abort_first;
    c.fast = fast;
    c.lb = lb;
    c.t = t;
    c.w = w;
    c.mode = mode;
    c.seed = seed;
    c.corrupt = corrupt;
    c.stall = stall;
    c.parity = 0;
    cases.push_back(c);
  endfunction

  // w near 1, near t - 1 and in between, with ones spread or at either end
  function automatic void add_weights(input int fast, input int lb, input int t, inout int seed);
    int stall;
    stall = (seed % 3 == 0) ? 0 : (seed % 3 == 1) ? 30 : 60;
    add(fast, lb, t, 1, 0, seed++, 0, stall);
    add(fast, lb, t, t - 1, 0, seed++, 0, stall);
    if (t > 2) begin
      add(fast, lb, t, 1, 1, seed++, 0, stall);
      add(fast, lb, t, t - 1, 2, seed++, 0, stall);
    end
    if (t > 3) begin
      add(fast, lb, t, 2, 0, seed++, 0, stall);
      add(fast, lb, t, t - 2, 0, seed++, 0, stall);
      add(fast, lb, t, t / 2, 0, seed++, 0, stall);
      add(fast, lb, t, t / 2, 1, seed++, 0, stall);
      add(fast, lb, t, t / 2, 2, seed++, 0, stall);
    end
  endfunction

  function automatic void suite_small(input int fast);
    int seed = 1;
    foreach (lb_list[l]) begin
      foreach (t_list[n]) begin
        if (fast && t_list[n] < 4) continue;
        add_weights(fast, lb_list[l], t_list[n], seed);
      end
    end
  endfunction

  function automatic void suite_large(input int fast);
    add(fast, 32, 1024, 900, 0, 11, 0, 20);
    add(fast, 16, 1024, 1, 0, 12, 0, 20);
    add(fast, 24, 1024, 1023, 0, 13, 0, 20);
    add(fast, 32, 1024, 700, 1, 14, 0, 20);
    add(fast, 16, 1024, 700, 2, 15, 0, 20);
    add(fast, 24, 1024, 3, 2, 16, 0, 50);
  endfunction

  function automatic void suite_corrupt();
    int seed = 100;
    foreach (lb_list[l]) begin
      for (int fast = 0; fast < 2; fast++) begin
        for (int corrupt = 1; corrupt <= 4; corrupt++) begin
          add(fast, lb_list[l], 21, 12, 0, seed++, corrupt, 25);
          add(fast, lb_list[l], 5, 4, 2, seed++, corrupt, 25);
        end
      end
    end
    add(0, 32, 24, 23, 0, seed++, 1, 40);
    add(0, 16, 16, 15, 1, seed++, 4, 40);
    add(0, 24, 1024, 512, 0, seed++, 1, 10);
    add(1, 24, 1024, 512, 0, seed++, 4, 10);
    for (int k = 0; k < 6; k++) add(k % 2, lb_list[k%3], 24, 15, 0, seed++, 0, 30, 1);
  endfunction

  // a reference-tree upset at a random point of the build
  function automatic void suite_parity();
    int tl[] = '{2, 3, 5, 16, 21, 24, 1024};
    int seed = 300;
    foreach (tl[n]) begin
      for (int k = 0; k < 4; k++) begin
        add(0, lb_list[k%3], tl[n], (tl[n] + 1) / 2, 0, seed++, 0, 0);
        cases[$].parity = 1;
      end
    end
  endfunction

  // Sign cases: kind 0 normal, 1 with Verify cases in between, 2 abort,
  // 3 stored-word faults, 4 reference-tree upset, 5 secret registers on the packer stream
  typedef struct {
    int kind;
    int fast;
    int lb;
    int t;
    int w;
    int mode;
    int seed;
    int stall;
  } sign_case_t;

  sign_case_t sign_cases[$];

  function automatic void add_sign(input int kind, input int fast, input int lb, input int t,
                                   input int w, input int mode, input int seed, input int stall);
    sign_case_t c;
    c.kind = kind;
    c.fast = fast;
    c.lb = lb;
    c.t = t;
    c.w = w;
    c.mode = mode;
    c.seed = seed;
    c.stall = stall;
    sign_cases.push_back(c);
  endfunction

  function automatic void suite_sign_small();
    int tl[] = '{2, 3, 5, 16, 21};
    int seed = 500;
    foreach (lb_list[l]) begin
      for (int fast = 0; fast < 2; fast++) begin
        foreach (tl[n]) begin
          if (fast && tl[n] < 4) continue;
          add_sign(0, fast, lb_list[l], tl[n], (tl[n] + 1) / 2, 0, seed++, 20 * (seed % 3));
          add_sign(0, fast, lb_list[l], tl[n], 1, 1, seed++, 30);
          add_sign(0, fast, lb_list[l], tl[n], tl[n] - 1, 2, seed++, 0);
        end
        add_sign(1, fast, lb_list[l], 16, 9, 0, seed++, 25);
      end
    end
  endfunction

  function automatic void suite_sign_large();
    int seed = 600;
    foreach (lb_list[l]) begin
      for (int fast = 0; fast < 2; fast++) begin
        add_sign(0, fast, lb_list[l], 1024, (l == 2) ? 900 : 300 + 200 * l, l % 3, seed++, 10);
      end
    end
    add_sign(1, 0, 32, 1024, 900, 0, seed++, 10);
    add_sign(3, 0, 32, 1024, 900, 0, seed++, 0);
    add_sign(3, 1, 24, 1024, 500, 0, seed++, 0);
    add_sign(2, 1, 32, 1024, 900, 0, seed++, 0);
    add_sign(2, 0, 16, 1024, 100, 0, seed++, 0);
    add_sign(0, 1, 32, 1024, 900, 0, seed++, 0);
  endfunction

  // SeedLeaves over both cores with two paths: even and odd step counts, groups of unequal
  // size, and backpressure on every stream
  function automatic void suite_sign_split();
    int tl[] = '{2, 3, 4, 6, 7, 9, 33, 64, 127};
    int seed = 1100;
    foreach (lb_list[l]) begin
      for (int fast = 0; fast < 2; fast++) begin
        foreach (tl[n]) begin
          if (fast && tl[n] < 4) continue;
          add_sign(0, fast, lb_list[l], tl[n], (tl[n] + 1) / 2, n % 3, seed++, 15 * (n % 4));
        end
      end
    end
    add_sign(2, 0, 32, 33, 16, 0, seed++, 20);
    add_sign(2, 1, 32, 33, 16, 0, seed++, 20);
    add_sign(3, 0, 24, 9, 4, 0, seed++, 20);
  endfunction

  // every round count of a SeedLeaves or TreeRoot with pops held for a read return
  function automatic void suite_sign_meet();
    int tl[] = '{2, 3, 5, 16, 21};
    int seed = 700;
    foreach (lb_list[l]) begin
      for (int fast = 0; fast < 2; fast++) begin
        foreach (tl[n]) begin
          if (fast && tl[n] < 4) continue;
          add_sign(0, fast, lb_list[l], tl[n], (tl[n] + 1) / 2, 0, seed++, 0);
        end
      end
    end
  endfunction

  // quick: the shorter list that the Verilator run takes
  function automatic void suite_sign_faults(input bit quick);
    int tl[] = quick ? '{5, 21} : '{5, 16, 21};
    int seed = 800;
    foreach (lb_list[l]) begin
      for (int fast = 0; fast < 2; fast++) begin
        foreach (tl[n]) begin
          add_sign(3, fast, lb_list[l], tl[n], tl[n] / 2, 0, seed++, 20);
          add_sign(2, fast, lb_list[l], tl[n], tl[n] / 2, 0, seed++, 20);
          if (!quick) add_sign(0, fast, lb_list[l], tl[n], tl[n] / 2, 0, seed++, 20);
          add_sign(4, fast, lb_list[l], tl[n], tl[n] / 2, 0, seed++, 0);
        end
      end
    end
    foreach (lb_list[l]) begin
      for (int fast = 0; fast < 2; fast++) add_sign(5, fast, lb_list[l], 21, 10, 0, seed++, 20);
    end
  endfunction

  // MAIN
  string suite;
  int rand_seed;

  initial begin
    abort = 1'b0;
    flush = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    cfg = '0;
    chall2 = '0;
    if (!$value$plusargs("suite=%s", suite)) suite = "small";
    if ($value$plusargs("seed=%d", rand_seed)) void'($urandom(rand_seed));
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    // the first case issues a command in the first cycle after reset
    add(0, 16, 3, 2, 0, 7, 0, 0);
    case (suite)
      "small": suite_small(0);
      "fast": suite_small(1);
      "large": suite_large(0);
      "large_fast": suite_large(1);
      "corrupt": suite_corrupt();
      "parity": suite_parity();
      "sign_small": suite_sign_small();
      "sign_large": suite_sign_large();
      "sign_split": suite_sign_split();
      "sign_faults": suite_sign_faults(1'b0);
      "sign_faults_quick": suite_sign_faults(1'b1);
      "sign_meet": begin
        meet_mode = 1'b1;
        suite_sign_meet();
      end
      "hold": ;
      default: fail($sformatf("unknown suite %s", suite));
    endcase
    foreach (cases[n]) begin
      stall_pct = cases[n].stall;
      if (cases[n].abort_first != 0) begin
        run_abort_case(cases[n].fast, cases[n].lb, cases[n].t, cases[n].seed + 1000);
      end
      if (cases[n].parity != 0) begin
        run_parity_case(cases[n].lb, cases[n].t, cases[n].w, cases[n].seed);
        continue;
      end
      run_case(cases[n].fast, cases[n].lb, cases[n].t, cases[n].w, cases[n].mode, cases[n].seed,
               cases[n].corrupt);
    end
    foreach (sign_cases[n]) begin
      stall_pct = sign_cases[n].stall;
      unique case (sign_cases[n].kind)
        0, 1:
        run_sign_case(sign_cases[n].fast, sign_cases[n].lb, sign_cases[n].t, sign_cases[n].w,
                      sign_cases[n].mode, sign_cases[n].seed, sign_cases[n].kind);
        2:
        run_sign_abort_case(sign_cases[n].fast, sign_cases[n].lb, sign_cases[n].t,
                            sign_cases[n].seed);
        3:
        run_sign_fault_case(sign_cases[n].fast, sign_cases[n].lb, sign_cases[n].t,
                            sign_cases[n].seed);
        5:
        run_sign_leak_case(sign_cases[n].fast, sign_cases[n].lb, sign_cases[n].t,
                           sign_cases[n].seed);
        default:
        run_sign_parity_case(sign_cases[n].fast, sign_cases[n].lb, sign_cases[n].t,
                             sign_cases[n].seed);
      endcase
    end
    if (PATHS > 1 && suite == "small") begin
      checks++;
      $display("own sponge commands taken past a held digest: core 0 %0d, core 1 %0d",
               own_past_held[0], own_past_held[PATHS-1]);
      if (own_past_held[PATHS-1] == 0) begin
        fail("no own sponge command of core 1 was taken past a held digest");
      end
    end
    if (suite == "hold") begin
      if (PATHS == 1) begin
        fail("the hold suite needs two paths");
      end else begin
        hold_go = 1'b1;
        wait (hold_finished);
      end
    end
    if (!sweep_done) fail("sweep_done_o low after reset");
    $display("tree dones after own sponge commands: %0d", owed_checks);
    checks += owed_checks;
    if (sponge_calls > 0 && owed_checks == 0) fail("no tree done followed a sponge command");
    if (PATHS > 1 && split_cases > 0) begin
      $display("SeedLeaves on both cores: %0d runs, %0d cycles with both cores busy", split_cases,
               split_overlap);
      checks++;
      if (split_overlap == 0) fail("SeedLeaves never ran on both cores at once");
    end
    if (meet_mode) begin
      $display("meet: %0d pops met a read return", meets);
      checks++;
      if (meets == 0) fail("no pop met a read return");
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS suite %s: %0d checks", suite, checks);
    end else begin
      $fatal(1, "FAIL suite %s: %0d errors in %0d checks", suite, errors, checks);
    end
    $finish;
  end
endmodule
