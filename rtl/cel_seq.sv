// Microcoded job sequencer for KeyGen, Sign, Verify and the slot jobs.
module cel_seq
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT,
    parameter int unsigned PATHS     = PATHS_DEFAULT
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // jobs from cel_jobq
    input  logic                            job_valid_i,
    output logic                            job_ready_o,
    input  job_t                            job_i,
    input  logic                            abort_i,
    input  logic                            rng_starved_i,       // no TRNG word for ENT_BOUND cycles
    input  logic                            bus_stall_i,         // the subordinate stopped answering
    input  logic                            job_bus_error_i,     // the job queue ends the job with BUS_ERROR
    output logic                            result_valid_o,
    input  logic                            result_ready_i,
    output job_result_t                     result_o,
    // parameter sets and random bytes from cel_csr
    output logic           [     SET_W-1:0] job_set_o,
    output logic                            job_active_o,
    input  set_cfg_t                        cfg_i,
    input  logic           [PARAM_SETS-1:0] set_loaded_i,
    input  logic                            lc_change_i,
    input  logic                            test_mode_i,
    output logic                            rng_req_valid_o,
    input  logic                            rng_req_ready_i,
    output rng_req_t                        rng_req_o,
    // every unit stops its command and drops its streams
    output logic                            unit_abort_o,
    // cel_keys
    output logic                            key_cmd_valid_o,
    input  logic                            key_cmd_ready_i,
    output key_cmd_t                        key_cmd_o,
    input  logic                            key_done_i,
    input  slot_info_t     [ KEY_SLOTS-1:0] slot_info_i,
    input  logic           [  DIGEST_W-1:0] seed_pk_i,
    // cel_shake, one per path
    output logic           [     PATHS-1:0] shake_cmd_valid_o,
    input  logic           [     PATHS-1:0] shake_cmd_ready_i,
    output shake_cmd_t     [     PATHS-1:0] shake_cmd_o,
    input  logic           [     PATHS-1:0] shake_done_i,
    output logic                            shadow_all_o,        // every sponge in lockstep
    // cel_sample, one per path
    output logic           [     PATHS-1:0] sample_cmd_valid_o,
    input  logic           [     PATHS-1:0] sample_cmd_ready_i,
    output sample_cmd_t    [     PATHS-1:0] sample_cmd_o,
    input  logic           [     PATHS-1:0] sample_done_i,
    input  logic           [     MAX_T-1:0] chall2_i,
    // cel_arith
    output logic                            arith_cmd_valid_o,
    input  logic                            arith_cmd_ready_i,
    output arith_cmd_t                      arith_cmd_o,
    input  logic                            arith_done_i,
    // cel_mat
    output logic                            mat_cmd_valid_o,
    input  logic                            mat_cmd_ready_i,
    output mat_cmd_t                        mat_cmd_o,
    input  logic                            mat_done_i,
    input  logic                            mat_tag_hit_i,
    // cel_tree
    output logic                            tree_cmd_valid_o,
    input  logic                            tree_cmd_ready_i,
    output tree_cmd_t                       tree_cmd_o,
    input  logic                            tree_done_i,
    input  logic                            tree_equal_i,
    input  logic                            tree_equal_n_i,
    // cel_pack
    output logic                            pack_cmd_valid_o,
    input  logic                            pack_cmd_ready_i,
    output pack_cmd_t                       pack_cmd_o,
    input  logic                            pack_done_i,
    input  logic                            pack_invalid_i,
    input  logic                            pack_invalid_n_i,
    // cel_dma data transfers
    output logic                            rd_cmd_valid_o,
    input  logic                            rd_cmd_ready_i,
    output dma_read_cmd_t                   rd_cmd_o,
    input  logic                            rd_done_i,
    input  logic                            rd_error_i,
    output logic                            wr_cmd_valid_o,
    input  logic                            wr_cmd_ready_i,
    output dma_write_cmd_t                  wr_cmd_o,
    input  logic                            wr_done_i,
    input  logic                            wr_error_i,
    input  logic                            wr_idle_i,
    // the watchdog pauses only while the DMA waits on the bus or random bytes are awaited
    input  logic                            dma_bus_wait_i,
    input  logic                            rng_wait_i,
    // faults
    input  fault_t                          unit_fault_i,
    input  logic                            unit_repair_i,       // sponge and tree parity flags
    input  logic                            key_fault_i,         // a check of the key slots
    input  logic                            record_fault_i,      // the job queue's record reads FAULT
    output logic                            zeroize_outside_o,   // key slot fault outside a job
    output logic                            fault_valid_o,
    output logic                            corrected_o,         // an idle value restored
    output fault_t                          fault_o,
    output logic                            idle_o,
    // KeyGen's syndrome output is dropped while a SIGN or PRESIGN rebuilds e
    output logic                            drop_syndrome_o,
    // parked presign for the PRESIGN register
    output logic                            presign_valid_o,
    output logic           [    SLOT_W-1:0] presign_slot_o,
    output logic           [     SET_W-1:0] presign_set_o
);

  `include "cel_assert.svh"

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  job_state_e                 state_q;
  job_state_e                 state_d;
  (* keep *)
  loop_state_e                loop_q;
  loop_state_e                loop_d;
  logic        [ ROUND_W-1:0] round_q;
  logic        [ ROUND_W-1:0] round_d;
  (* keep *)
  logic                       round_parity_q;
  logic                       pc_load;
  pc_digits_t                 pc_load_digits;
  logic        [ UADDR_W-1:0] pc_load_addr;
  logic        [CURSOR_W-1:0] cursor;
  logic        [         1:0] cursor_moved;
  logic                       tail_empty;
  logic                       written;
  logic                       cursor_parity_error;
  logic                       scrub;
  logic                       scrub_set;
  logic                       revoke;
  logic                       slot_commit;
  logic                       start_last;
  logic                       kill;
  job_status_e                status_q;
  logic                       status_illegal;
  job_t                       job;
  job_const_t                 const_q;

  logic                       op_keygen;
  logic                       op_sign;
  logic                       op_presign;
  logic                       op_import;
  logic                       in_start;
  logic                       in_run;
  logic                       in_abort;
  logic                       in_clean;
  logic                       in_result;
  logic                       in_scrub;
  logic                       in_quiet;
  logic                       executing;
  logic                       running;
  logic                       held;
  logic                       unit_reset;

  assign op_keygen = (job.opcode == 8'(OP_KEYGEN));
  assign op_sign = (job.opcode == 8'(OP_SIGN));
  assign op_presign = (job.opcode == 8'(OP_PRESIGN));
  assign op_import = (job.opcode == 8'(OP_IMPORT_PK));
  assign shadow_all_o = op_keygen || op_sign || op_presign;
  assign in_start = (state_q == JOB_START);
  assign in_run = (state_q == JOB_RUN);
  assign in_abort = (state_q == JOB_ABORT);
  assign in_clean = (state_q == JOB_CLEAN);
  assign in_result = (state_q == JOB_RESULT);
  assign in_scrub = (state_q == JOB_SCRUB);
  assign in_quiet = (PATHS > 1) && (state_q == JOB_QUIET);
  assign executing = in_run || in_clean || in_scrub;

  // ---------------------------------------------------------------------------
  // JOB
  // ---------------------------------------------------------------------------
  logic [AXI_ADDR_W-1:0] sig_addr;
  logic                  job_parity_error;
  logic                  job_bad;
  logic                  const_parity_error;

  cel_seq_job u_job (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .load_i              ((state_q == JOB_IDLE) && job_valid_i && !revoke),
      .job_i               (job_i),
      .start_i             (in_start),
      .settled_i           (start_last),
      .cfg_i               (cfg_i),
      .job_o               (job),
      .sig_addr_o          (sig_addr),
      .const_o             (const_q),
      .parity_error_o      (job_parity_error),
      .bad_o               (job_bad),
      .const_parity_error_o(const_parity_error)
  );

  // ---------------------------------------------------------------------------
  // CODED STATE CHECKS
  // ---------------------------------------------------------------------------
  logic state_illegal;
  logic between_jobs;
  logic fault_outside;  // raised while no job runs
  logic loop_illegal;
  logic pc_illegal;

  cel_d3_check u_state_check (
      .state_i  (state_q),
      .illegal_o(state_illegal)
  );

  cel_d3_check u_loop_check (
      .state_i  (loop_q),
      .illegal_o(loop_illegal)
  );

  // ---------------------------------------------------------------------------
  // MICROCODE FETCH
  // ---------------------------------------------------------------------------
  uword_t word;
  logic   fetch;
  logic   stepping;  // a program runs and its word is in the register
  logic   advance;
  logic   taken;

  cel_seq_pc #(
      .PATHS(PATHS)
  ) u_pc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .taken_i      (taken),
      .load_i       (pc_load),
      .load_digits_i(pc_load_digits),
      .load_addr_i  (pc_load_addr),
      .word_o       (word),
      .fetch_o      (fetch),
      .illegal_o    (pc_illegal)
  );

  assign stepping = executing && !fetch;

  // ---------------------------------------------------------------------------
  // SCOREBOARD AND COMMAND ISSUE
  // ---------------------------------------------------------------------------
  unit_mask_t             done;
  unit_mask_t             done_units;
  unit_mask_t             empty;
  unit_mask_t             free;
  logic       [PATHS-1:0] sponge_pending;
  logic                   sponge_core;
  logic                   pair;
  logic                   board_parity_error;
  logic                   board_count_error;
  logic                   cmd_parity_error;
  logic                   address_parity_error;
  logic                   issue_parity_error;
  logic                   issue;
  logic                   sponge_op;
  logic                   cmd_clear;

  always_comb begin
    done_units = '0;
    done_units[UNIT_KEYS] = key_done_i;
    done_units[UNIT_SHAKE] = shake_done_i[0];
    done_units[UNIT_SAMPLE] = sample_done_i[0];
    done_units[UNIT_ARITH] = arith_done_i;
    done_units[UNIT_MAT] = mat_done_i;
    done_units[UNIT_TREE] = tree_done_i;
    done_units[UNIT_PACK] = pack_done_i;
    done_units[UNIT_READ] = rd_done_i;
    done_units[UNIT_WRITE] = wr_done_i;
    done_units[UNIT_RNG] = rng_req_valid_o && rng_req_ready_i;
    if (PATHS > 1) begin
      done_units[UNIT_SHAKE1]  = shake_done_i[PATHS-1];
      done_units[UNIT_SAMPLE1] = sample_done_i[PATHS-1];
    end
  end

  assign done = executing ? done_units : '0;

  cel_seq_board #(
      .PATHS(PATHS)
  ) u_board (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (in_start || in_abort || between_jobs),
      .issue_i         (issue),
      .issue_unit_i    (word.unit),
      .issue_sponge_i  (sponge_op),
      .sponge_core_i   (sponge_core),
      .done_i          (done),
      .empty_o         (empty),
      .sponge_pending_o(sponge_pending),
      .parity_error_o  (board_parity_error),
      .count_error_o   (board_count_error)
  );

  cel_seq_issue #(
      .PATHS(PATHS)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (cmd_clear),
      .load_i            (issue),
      .word_i            (word),
      .job_i             (job),
      .const_i           (const_q),
      .cfg_i             (cfg_i),
      .round_i           (round_q),
      .pair_i            (pair),
      .cursor_i          (cursor),
      .seed_pk_i         (seed_pk_i),
      .shadow_all_i      (shadow_all_o),
      .sig_addr_i        (sig_addr),
      .free_o            (free),
      .parity_error_o    (cmd_parity_error),
      .address_error_o   (address_parity_error),
      .key_cmd_valid_o   (key_cmd_valid_o),
      .key_cmd_ready_i   (key_cmd_ready_i),
      .key_cmd_o         (key_cmd_o),
      .shake_cmd_valid_o (shake_cmd_valid_o),
      .shake_cmd_ready_i (shake_cmd_ready_i),
      .shake_cmd_o       (shake_cmd_o),
      .sample_cmd_valid_o(sample_cmd_valid_o),
      .sample_cmd_ready_i(sample_cmd_ready_i),
      .sample_cmd_o      (sample_cmd_o),
      .arith_cmd_valid_o (arith_cmd_valid_o),
      .arith_cmd_ready_i (arith_cmd_ready_i),
      .arith_cmd_o       (arith_cmd_o),
      .mat_cmd_valid_o   (mat_cmd_valid_o),
      .mat_cmd_ready_i   (mat_cmd_ready_i),
      .mat_cmd_o         (mat_cmd_o),
      .tree_cmd_valid_o  (tree_cmd_valid_o),
      .tree_cmd_ready_i  (tree_cmd_ready_i),
      .tree_cmd_o        (tree_cmd_o),
      .pack_cmd_valid_o  (pack_cmd_valid_o),
      .pack_cmd_ready_i  (pack_cmd_ready_i),
      .pack_cmd_o        (pack_cmd_o),
      .rd_cmd_valid_o    (rd_cmd_valid_o),
      .rd_cmd_ready_i    (rd_cmd_ready_i),
      .rd_cmd_o          (rd_cmd_o),
      .wr_cmd_valid_o    (wr_cmd_valid_o),
      .wr_cmd_ready_i    (wr_cmd_ready_i),
      .wr_cmd_o          (wr_cmd_o),
      .rng_req_valid_o   (rng_req_valid_o),
      .rng_req_ready_i   (rng_req_ready_i),
      .rng_req_o         (rng_req_o)
  );

  // ---------------------------------------------------------------------------
  // JOB ADMISSION
  // ---------------------------------------------------------------------------
  job_status_e               check_status_q;
  logic                      check_parity_error;
  pc_digits_t                entry_digits;
  logic        [UADDR_W-1:0] entry_addr;
  logic                      presign_parity_error;
  logic                      presign_repaired;
  logic                      flags_repaired;
  logic                      presign_park;

  // a stop or an illegal job state in the end cycle overrides the OK
  assign presign_park = in_run && advance && (word.kind == UOP_END) && (word.status == ST_OK) &&
      op_presign && !kill;
  assign slot_commit = in_run && advance && (word.kind == UOP_END) && (word.status == ST_OK) &&
      (op_keygen || op_import) && !kill;

  cel_seq_admit #(
      .KEY_SLOTS(KEY_SLOTS)
  ) u_admit (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .job_i                 (job),
      .cfg_i                 (cfg_i),
      .set_loaded_i          (set_loaded_i),
      .slot_info_i           (slot_info_i),
      .start_last_i          (start_last),
      .aborting_i            (in_abort),
      .status_i              (status_q),
      .lc_change_i           (lc_change_i),
      .fault_outside_i       (fault_outside),
      .job_bus_error_i       (job_bus_error_i),
      .park_i                (presign_park),
      .status_o              (check_status_q),
      .parity_error_o        (check_parity_error),
      .entry_o               (entry_digits),
      .entry_addr_o          (entry_addr),
      .scrub_set_o           (scrub_set),
      .presign_parity_error_o(presign_parity_error),
      .presign_repaired_o    (presign_repaired),
      .presign_valid_o       (presign_valid_o),
      .presign_slot_o        (presign_slot_o),
      .presign_set_o         (presign_set_o)
  );

  // ---------------------------------------------------------------------------
  // BRANCH CONDITIONS
  // ---------------------------------------------------------------------------
  logic condition;
  logic result_armed;
  logic result_illegal;

  cel_seq_cond #(
      .PATHS(PATHS)
  ) u_cond (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .executing_i   (executing),
      .issue_i       (issue),
      .unit_i        (word.unit),
      .op_i          (word.op),
      .cond_i        (word.cond),
      .negate_i      (word.negate),
      .mat_done_i    (done[UNIT_MAT]),
      .tree_done_i   (done[UNIT_TREE]),
      .pack_done_i   (done[UNIT_PACK]),
      .mat_tag_hit_i (mat_tag_hit_i),
      .tree_equal_i  (tree_equal_i),
      .tree_equal_n_i(tree_equal_n_i),
      .pack_invalid_i(pack_invalid_i),
      .pack_invalid_n_i(pack_invalid_n_i),
      .job_i         (job),
      .job_bad_i     (job_bad),
      .cfg_i         (cfg_i),
      .status_i      (status_q),
      .chall2_i      (chall2_i),
      .loop_i        (loop_q),
      .round_i       (round_q),
      .path_i        (word.path),
      .back_i        (word.prev && word.restart),
      .written_i     (written && !bus_stall_i),
      .tail_empty_i  (tail_empty),
      .condition_o   (condition),
      .armed_o       (result_armed),
      .illegal_o     (result_illegal)
  );

  // ---------------------------------------------------------------------------
  // FAULTS AND EVENTS
  // ---------------------------------------------------------------------------
  logic verify_reject;
  logic own_fault;
  logic any_fault;
  logic stop_fault;
  logic stop_bus;
  logic stop_abort;
  logic stop_entropy;

  logic exec_illegal;
  logic run_parity_error;
  logic count_parity_error;

  assign exec_illegal = pc_illegal || loop_illegal ||
      (!fetch && ((word.kind == UOP_TRAP) || (word.in_loop != (loop_q != LOOP_OFF))));
  assign run_parity_error = ((^round_q) != round_parity_q) || cursor_parity_error ||
      const_parity_error;

  // The cursor address steps hold a value only from the start of a job. The
  // revoke program takes its slot from the job copies, so they are checked
  // while its key word waits to issue.
  assign issue_parity_error = cmd_parity_error ||
      ((in_start || executing) && address_parity_error) ||
      (in_scrub && stepping && (word.kind == UOP_ISSUE) && (word.unit == UNIT_KEYS) &&
       job_parity_error);

  // From the cycle that takes a job until its status is decided. A fault at
  // any other time, also while a decided result waits for the job queue or
  // the units are aborted with no job, is a fault outside a job. An illegal job state of a held job, or a held
  // status that fails its check, ends that job with FAULT, so it counts as
  // running.
  assign running = (job_valid_i && job_ready_o) || in_start || in_run || (in_abort && held) ||
      in_clean || (state_illegal && held) || ((in_result || in_quiet) && status_illegal);

  // the only program end with FAULT inside a running job
  assign verify_reject = in_run && advance && (word.kind == UOP_END) && (word.status == ST_FAULT);

  // IDLE CORRECTION
  // Between jobs the command registers and the scoreboard are held at their
  // idle values and a job state one bit from JOB_IDLE goes back to it, so a
  // failed check there is counted as corrected rather than raised. The cycle
  // that takes a job already belongs to the job.
  logic [D3_W-1:0] idle_distance;
  logic state_near_idle;
  logic state_corrected;
  logic idle_corrected;
  logic corrected_q;

  assign between_jobs = (state_q == JOB_IDLE) && !(job_valid_i && job_ready_o);
  assign idle_distance = state_q ^ JOB_IDLE;
  assign state_near_idle = (idle_distance != '0) &&
      ((idle_distance & (idle_distance - 1'b1)) == '0);
  assign state_corrected = state_illegal && !held && state_near_idle;
  assign idle_corrected = between_jobs && (issue_parity_error || board_parity_error);

  // The sponge's and the trees' parity flags stay up until an abort. With no
  // job held they take the abort with no job, and they are masked until it
  // has cleared them.
  logic   repair_window;
  logic   repair_request;
  fault_t unit_fault;

  assign repair_window  = !held && (between_jobs || in_abort);
  assign repair_request = unit_repair_i && (state_q == JOB_IDLE);

  always_comb begin
    unit_fault = unit_fault_i;
    unit_fault.parity = unit_fault_i.parity || (unit_repair_i && !repair_window);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) corrected_q <= 1'b0;
    else
      corrected_q <= state_corrected || idle_corrected || presign_repaired || flags_repaired ||
          (unit_reset && !fault_outside);
  end

  assign corrected_o = corrected_q;

  cel_seq_fault u_fault (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .in_start_i            (in_start),
      .in_run_i              (in_run),
      .executing_i           (executing),
      .running_i             (running),
      .state_illegal_i       (state_illegal && !state_corrected),
      .exec_illegal_i        (exec_illegal),
      .count_error_i         (board_count_error),
      .status_illegal_i      (status_illegal),
      .result_illegal_i      (result_illegal),
      .board_parity_error_i  (board_parity_error && !between_jobs),
      .cmd_parity_error_i    (issue_parity_error && !between_jobs),
      .presign_parity_error_i(presign_parity_error),
      .run_parity_error_i    (run_parity_error),
      .check_parity_error_i  (check_parity_error),
      .job_parity_error_i    (job_parity_error),
      .count_parity_error_i  (count_parity_error),
      .progress_i            (advance || (state_d != state_q)),
      .dma_bus_wait_i        (dma_bus_wait_i),
      .rng_wait_i            (rng_wait_i),
      .verify_reject_i       (verify_reject),
      .unit_fault_i          (unit_fault),
      .key_fault_i           (key_fault_i),
      .lc_change_i           (lc_change_i),
      .rd_error_i            (rd_error_i),
      .wr_error_i            (wr_error_i),
      .abort_i               (abort_i),
      .rng_starved_i         (rng_starved_i),
      .bus_stall_i           (bus_stall_i),
      .own_fault_o           (own_fault),
      .any_fault_o           (any_fault),
      .stop_fault_o          (stop_fault),
      .stop_bus_o            (stop_bus),
      .stop_abort_o          (stop_abort),
      .stop_entropy_o        (stop_entropy),
      .fault_valid_o         (fault_valid_o),
      .fault_outside_o       (fault_outside),
      .zeroize_outside_o     (zeroize_outside_o),
      .fault_o               (fault_o)
  );

  // ---------------------------------------------------------------------------
  // SIGNATURE WRITE CURSOR
  // ---------------------------------------------------------------------------
  // Restarted for every job, so an upset does not outlive its job, and for the
  // clean-up, which an upset counter must not stop.
  logic restart;

  assign restart = (state_q == JOB_IDLE) || ((state_d == JOB_CLEAN) && !in_clean);

  cel_seq_cursor u_cursor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart),
      .step_i        (stepping && (word.kind == UOP_CURSOR)),
      .len_i         (word.len0),
      .restart_at_i  (word.restart),
      .job_const_i   (const_q),
      .cfg_i         (cfg_i),
      .start_i       (in_start),
      .write_issue_i (issue && (word.unit == UNIT_WRITE)),
      .cursor_o      (cursor),
      .moved_o       (cursor_moved),
      .tail_empty_o  (tail_empty),
      .written_o     (written),
      .parity_error_o(cursor_parity_error)
  );

  // ---------------------------------------------------------------------------
  // SEQUENCING
  // ---------------------------------------------------------------------------
  logic issue_word;
  logic [ROUND_W-1:0] pair_before_last;
  logic pair_only;
  logic beyond;

  // Round pairs: the last pair starts at (t - 1) rounded down to even, the
  // pair before it two rounds earlier, and a path-1 round past t - 1 is
  // skipped (odd t).
  if (PATHS > 1) begin : g_pair
    logic [ROUND_W-2:0] half;
    assign half = const_q.round_before_last[ROUND_W-1:1] -
        (ROUND_W - 1)'(!const_q.round_before_last[0]);
    assign pair_before_last = {half, 1'b0};
    assign pair_only = (const_q.round_before_last == '0);
    assign beyond = (round_q > const_q.round_before_last);
    assign pair = (loop_q == LOOP_PAIR_FIRST) || (loop_q == LOOP_PAIR_MID) ||
        (loop_q == LOOP_PAIR_LAST) || (loop_q == LOOP_PAIR_ONLY);
  end else begin : g_single
    assign pair_before_last = '0;
    assign pair_only = 1'b0;
    assign beyond = 1'b0;
    assign pair = 1'b0;
  end

  cel_seq_exec #(
      .PATHS(PATHS)
  ) u_exec (
      .executing_i        (stepping),
      .kind_i             (word.kind),
      .unit_i             (word.unit),
      .side_i             (word.side),
      .op_i               (word.op),
      .mask_i             (word.mask),
      .prev_i             (word.prev),
      .path_i             (word.path),
      .condition_i        (condition),
      .free_i             (free),
      .empty_i            (empty),
      .sponge_pending_i   (sponge_pending),
      .cursor_moved_i     (cursor_moved),
      .pc_load_i          (pc_load),
      .loop_i             (loop_q),
      .round_i            (round_q),
      .round_before_last_i(const_q.round_before_last),
      .pair_before_last_i (pair_before_last),
      .pair_only_i        (pair_only),
      .beyond_i           (beyond),
      .advance_o          (advance),
      .taken_o            (taken),
      .issue_o            (issue_word),
      .sponge_op_o        (sponge_op),
      .sponge_core_o      (sponge_core),
      .loop_o             (loop_d),
      .round_o            (round_d)
  );

  // a stop or an illegal job state wins over the micro-instruction of the same cycle
  assign issue = issue_word && !kill;

  // A job queue fault after a KEYGEN or IMPORT_PK committed its slot turns
  // its record to FAULT, so the slot is revoked as for a late bus error.
  cel_seq_state #(
      .PATHS(PATHS)
  ) u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .state_illegal_i (state_illegal),
      .job_valid_i     (job_valid_i),
      .result_ready_i  (result_ready_i),
      .scrub_set_i     (scrub_set),
      .slot_commit_i   (slot_commit),
      .job_bus_error_i (job_bus_error_i || record_fault_i),
      .slot_secret_i   (op_keygen || op_sign || op_presign),
      .check_status_i  (check_status_q),
      .entry_digits_i  (entry_digits),
      .entry_addr_i    (entry_addr),
      .end_i           (stepping && advance && (word.kind == UOP_END)),
      .end_status_i    (word.status),
      .any_fault_i     (any_fault),
      .own_fault_i     (own_fault),
      .lc_change_i     (lc_change_i),
      .stop_fault_i    (stop_fault),
      .stop_bus_i      (stop_bus),
      .stop_abort_i    (stop_abort),
      .stop_entropy_i  (stop_entropy),
      .wr_idle_i       (wr_idle_i),
      .fault_outside_i (fault_outside),
      .repair_i        (repair_request),
      .next_state_o    (state_d),
      .status_o        (status_q),
      .status_illegal_o(status_illegal),
      .scrub_o         (scrub),
      .revoke_o        (revoke),
      .held_o          (held),
      .unit_reset_o    (unit_reset),
      .start_last_o    (start_last),
      .pc_load_o       (pc_load),
      .pc_load_digits_o(pc_load_digits),
      .pc_load_addr_o  (pc_load_addr),
      .kill_o          (kill),
      .count_error_o   (count_parity_error),
      .repaired_o      (flags_repaired)
  );

  // Also held clear while idle, so an upset between jobs is reported as a fault
  // outside a job and does not carry into the next one.
  assign cmd_clear = (state_d == JOB_ABORT) || (state_q == JOB_IDLE);

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= JOB_IDLE;
      loop_q         <= LOOP_OFF;
      round_q        <= '0;
      round_parity_q <= 1'b0;
    end else begin
      state_q <= state_d;
      loop_q  <= loop_d;
      if (restart) begin
        round_q <= '0;
        round_parity_q <= 1'b0;
      end else begin
        round_q <= round_d;
        round_parity_q <= round_parity_q ^ (^(round_d ^ round_q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  logic [LEN_W-1:0] out_bytes;

  assign job_ready_o = (state_q == JOB_IDLE) && !scrub && !revoke && !unit_reset;
  assign result_valid_o = in_result && !status_illegal;
  always_comb begin
    out_bytes = '0;
    if (status_q == ST_OK && op_keygen) out_bytes = LEN_W'(cfg_i.pk_bytes);
    if (status_q == ST_OK && op_sign) out_bytes = cfg_i.sig_bytes;
  end

  assign result_o = '{status: status_q, out_bytes: out_bytes};
  assign job_set_o = job.set[SET_W-1:0];
  assign job_active_o = (state_q != JOB_IDLE) && !in_scrub && held;
  // with two paths also the quiet stop at the end of a program
  assign unit_abort_o = in_abort || in_quiet;
  assign idle_o = (state_q == JOB_IDLE);
  assign drop_syndrome_o = !idle_o && (op_sign || op_presign);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [1:0] jobs_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_open_q <= '0;
    end else begin
      jobs_open_q <= jobs_open_q + 2'(job_valid_i && job_ready_o) -
                     2'(result_valid_o && result_ready_i);
    end
  end

  `CEL_ASSERT(SeqOneJobAtATime, jobs_open_q <= 2'd1)
  `CEL_ASSERT(SeqOneResultPerJob, (result_valid_o && result_ready_i) |-> (jobs_open_q == 2'd1))
  `CEL_ASSERT(SeqAcceptOnlyIdle, (job_valid_i && job_ready_o) |-> (jobs_open_q == 2'd0))
  `CEL_ASSERT(SeqAbortFourCycles, $rose(unit_abort_o) |-> unit_abort_o [* 4])
  `CEL_ASSERT(
      SeqIdleNoCommand,
      idle_o |-> !(key_cmd_valid_o || (|shake_cmd_valid_o) || (|sample_cmd_valid_o) || arith_cmd_valid_o || mat_cmd_valid_o || tree_cmd_valid_o || pack_cmd_valid_o || rd_cmd_valid_o || wr_cmd_valid_o || rng_req_valid_o))
  `CEL_ASSERT(SeqScrubKeyZeroize,
              (in_scrub && issue && (word.unit == UNIT_KEYS)) |-> (word.op == 4'(KEY_ZEROIZE)))
  `CEL_ASSERT(SeqResultAfterEmpty,
              (in_run && ((state_d == JOB_RESULT) || (state_d == JOB_QUIET))) |-> (empty == '1))
  `CEL_ASSERT(SeqQuietFourCycles, $rose(in_quiet) |-> unit_abort_o [* 4])
  `CEL_ASSERT(SeqResultCommandAlone, result_armed |-> empty[word.unit])
  `CEL_ASSERT_HANDSHAKE(SeqResultHold, result_valid_o, result_ready_i, result_o, 1'b0)
  `CEL_ASSERT_KNOWN(SeqResultValidKnown, result_valid_o)
  `CEL_ASSERT_KNOWN(SeqAbortKnown, unit_abort_o)

  // SEED TREE EXPANSION ON BOTH CORES
  // Only core 0 is held back while a Sign-side TR_SEED_LEAVES is queued or running, although
  // the expansion also hashes on core 1. The program must leave core 1 alone until it ends.
  if (PATHS > 1) begin : g_expansion_check
    logic expansion_issue;
    logic expansion_q;

    assign expansion_issue = issue && (word.unit == UNIT_TREE) && (word.side == TSIDE_SIGN) &&
        (word.op == 4'(TR_SEED_LEAVES));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) expansion_q <= 1'b0;
      else if (in_start || in_abort) expansion_q <= 1'b0;
      else if (expansion_issue) expansion_q <= 1'b1;
      else if (!sponge_pending[0]) expansion_q <= 1'b0;
    end

    `CEL_ASSERT_DIS(SeqExpansionCore1Empty, expansion_issue |-> empty[UNIT_SHAKE1], unit_abort_o)
    `CEL_ASSERT_DIS(SeqExpansionNoCore1Command,
                    (expansion_q && sponge_pending[0]) |-> !shake_cmd_valid_o[PATHS-1],
                    unit_abort_o)
  end
`endif
endmodule
