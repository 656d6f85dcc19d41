// Microcoded job sequencer for KeyGen, Sign, Verify and the slot jobs.
module cel_seq
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // jobs from cel_jobq
    input  logic                            job_valid_i,
    output logic                            job_ready_o,
    input  job_t                            job_i,
    input  logic                            abort_i,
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
    // cel_shake
    output logic                            shake_cmd_valid_o,
    input  logic                            shake_cmd_ready_i,
    output shake_cmd_t                      shake_cmd_o,
    input  logic                            shake_done_i,
    output logic                            shadow_all_o,        // every sponge but the message hash
    // cel_sample
    output logic                            sample_cmd_valid_o,
    input  logic                            sample_cmd_ready_i,
    output sample_cmd_t                     sample_cmd_o,
    input  logic                            sample_done_i,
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
    // cel_pack
    output logic                            pack_cmd_valid_o,
    input  logic                            pack_cmd_ready_i,
    output pack_cmd_t                       pack_cmd_o,
    input  logic                            pack_done_i,
    input  logic                            pack_invalid_i,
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
    output logic                            fault_valid_o,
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
  loop_state_e                loop_q;
  loop_state_e                loop_d;
  logic                       pc_load;
  pc_digits_t                 pc_load_digits;
  logic        [CURSOR_W-1:0] cursor_q;
  logic        [CURSOR_W-1:0] cursor_d;
  logic                       cursor_parity_q;
  logic        [         1:0] cursor_moved_q;
  logic        [         1:0] tail_empty_q;  // cursor at sig_bytes, with a complement copy  // the issue stage sees an old cursor
  logic        [ ROUND_W-1:0] round_q;
  logic        [ ROUND_W-1:0] round_d;
  logic                       round_parity_q;
  logic        [         2:0] held_q;  // a job is owed a result, three copies
  logic                       held_d;
  job_t                       job_q;
  job_t                       job_copy_q;  // second copy, used when job_q fails its parity
  job_t                       job;
  job_const_t                 const_q;
  logic        [    D3_W-1:0] status_code_q;  // status as a distance-three code
  job_status_e                status_q;
  job_status_e                status_d;
  logic                       status_illegal;
  logic        [         1:0] start_count_q;
  logic        [         1:0] abort_count_q;
  logic                       cleaned_q;
  logic                       cleaned_d;
  logic        [         2:0] written_q;  // a signature write was issued, three copies
  logic                       written;
  logic        [        15:0] watchdog_q;
  fault_t                     fault_q;
  logic                       fault_valid_q;

  logic                       held;
  logic                       op_keygen;
  logic                       op_sign;
  logic                       op_presign;
  logic                       in_start;
  logic                       in_run;
  logic                       in_abort;
  logic                       in_clean;
  logic                       in_result;
  logic                       in_scrub;
  logic                       executing;
  logic        [         2:0] scrub_q;  // a scrub is due, three copies
  logic                       scrub;
  logic                       scrub_set;

  assign op_keygen = (job.opcode == 8'(OP_KEYGEN));
  assign op_sign = (job.opcode == 8'(OP_SIGN));
  assign op_presign = (job.opcode == 8'(OP_PRESIGN));
  assign shadow_all_o = op_keygen || op_sign || op_presign;
  assign held = (held_q[0] & held_q[1]) | (held_q[0] & held_q[2]) | (held_q[1] & held_q[2]);
  assign written = (written_q[0] & written_q[1]) | (written_q[0] & written_q[2]) |
      (written_q[1] & written_q[2]);
  assign in_start = (state_q == JOB_START);
  assign in_run = (state_q == JOB_RUN);
  assign in_abort = (state_q == JOB_ABORT);
  assign in_clean = (state_q == JOB_CLEAN);
  assign in_result = (state_q == JOB_RESULT);
  assign in_scrub = (state_q == JOB_SCRUB);
  assign executing = in_run || in_clean || in_scrub;
  assign scrub = (scrub_q[0] & scrub_q[1]) | (scrub_q[0] & scrub_q[2]) | (scrub_q[1] & scrub_q[2]);

  // an upset status reads as FAULT
  always_comb begin
    status_q = ST_FAULT;
    status_illegal = 1'b1;
    for (int unsigned i = 0; i < 8; i++) begin
      if (status_code_q == D3_CODE[i+1]) begin
        status_q = job_status_e'(i);
        status_illegal = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CODED STATE CHECKS
  // ---------------------------------------------------------------------------
  logic state_illegal;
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
  logic   [UADDR_W-1:0] uaddr;
  uword_t               word;
  logic                 advance;
  logic                 taken;

  cel_seq_pc u_pc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .taken_i      (taken),
      .target_i     (word.target),
      .target_addr_i(word.target_addr),
      .load_i       (pc_load),
      .load_digits_i(pc_load_digits),
      .uaddr_o      (uaddr),
      .illegal_o    (pc_illegal)
  );

  cel_seq_rom u_rom (
      .addr_i(uaddr),
      .word_o(word)
  );

  // ---------------------------------------------------------------------------
  // SCOREBOARD AND COMMAND ISSUE
  // ---------------------------------------------------------------------------
  unit_mask_t done;
  unit_mask_t empty;
  unit_mask_t free;
  logic       sponge_pending;
  logic       board_parity_error;
  logic       board_count_error;
  logic       cmd_parity_error;
  logic       issue_ok;
  logic       issue;
  logic       sponge_op;
  logic       cmd_clear;

  assign done = executing ? {rng_req_valid_o && rng_req_ready_i, wr_done_i, rd_done_i, pack_done_i,
                             tree_done_i, mat_done_i, arith_done_i, sample_done_i, shake_done_i,
                             key_done_i} : '0;

  // tree commands that issue sponge commands of their own
  assign sponge_op = (word.unit == UNIT_TREE) &&
      (((word.side == TSIDE_VERIFY) &&
        ((word.op == 4'(TR_ROUND_SEED)) || (word.op == 4'(TR_LEAF)) || (word.op == 4'(TR_ROOT)))) ||
       ((word.side == TSIDE_SIGN) &&
        ((word.op == 4'(TR_SEED_LEAVES)) || (word.op == 4'(TR_TREE_ROOT)))));

  logic unit_free;

  always_comb begin
    unit_free = 1'b0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (word.unit == unit_e'(u)) unit_free = free[u];
    end
  end

  // no sponge command while cel_tree holds one that issues its own
  assign issue_ok = unit_free && !((word.unit == UNIT_SHAKE) && sponge_pending) &&
      !((cursor_moved_q != '0) && ((word.unit == UNIT_READ) || (word.unit == UNIT_WRITE)));

  cel_seq_board u_board (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (in_start || in_abort),
      .issue_i         (issue),
      .issue_unit_i    (word.unit),
      .issue_sponge_i  (sponge_op),
      .done_i          (done),
      .empty_o         (empty),
      .sponge_pending_o(sponge_pending),
      .parity_error_o  (board_parity_error),
      .count_error_o   (board_count_error)
  );

  cel_seq_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (cmd_clear),
      .load_i            (issue),
      .word_i            (word),
      .job_i             (job),
      .const_i           (const_q),
      .cfg_i             (cfg_i),
      .round_i           (round_q),
      .cursor_i          (cursor_q),
      .seed_pk_i         (seed_pk_i),
      .shadow_all_i      (shadow_all_o),
      .sig_addr_i        (job_q.sig_addr),
      .free_o            (free),
      .parity_error_o    (cmd_parity_error),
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
  // JOB CHECKS AND CONSTANTS
  // ---------------------------------------------------------------------------
  job_status_e check_status;
  job_status_e check_status_q;  // taken on the last start cycle, inputs steady since the first
  logic        check_parity_q;
  pc_digits_t  entry_digits;
  logic        presign_match;

  cel_seq_check #(
      .KEY_SLOTS(KEY_SLOTS)
  ) u_check (
      .job_i          (job),
      .cfg_i          (cfg_i),
      .set_loaded_i   (set_loaded_i),
      .slot_info_i    (slot_info_i),
      .presign_match_i(presign_match),
      .status_o       (check_status),
      .entry_o        (entry_digits)
  );

  // ---------------------------------------------------------------------------
  // PRESIGN BINDING
  // ---------------------------------------------------------------------------
  logic presign_park;
  logic presign_discard;
  logic presign_start_discard;
  logic presign_parity_error;
  logic presign_dropped;

  // KEYGEN, PRESIGN and SIGN discard it whatever their outcome, so one
  // commitment never meets two challenges; so does ZEROIZE_SLOT of its slot.
  assign presign_start_discard = in_start && (start_count_q == 2'd2) &&
      ((job.opcode inside {8'(OP_KEYGEN), 8'(OP_SIGN), 8'(OP_PRESIGN)}) ||
       ((job.opcode == 8'(OP_ZEROIZE_SLOT)) && presign_valid_o &&
        (job.slot == 8'(presign_slot_o))));
  assign presign_discard = presign_start_discard || lc_change_i ||
      (in_abort && (status_q inside {ST_FAULT, ST_ABORTED}));
  // discards after which no job clears the parked working memory
  assign scrub_set = presign_dropped || (presign_valid_o && lc_change_i) ||
      (presign_start_discard && (job.opcode == 8'(OP_ZEROIZE_SLOT)));
  assign presign_park = in_run && advance && (word.kind == UOP_END) && (word.status == ST_OK) &&
      op_presign;

  cel_seq_presign u_presign (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .park_i        (presign_park && !presign_discard),
      .discard_i     (presign_discard),
      .slot_i        (job.slot[SLOT_W-1:0]),
      .set_i         (job.set[SET_W-1:0]),
      .gen_i         (cfg_i.gen),
      .set_loaded_i  (set_loaded_i),
      .match_o       (presign_match),
      .dropped_o     (presign_dropped),
      .parity_error_o(presign_parity_error),
      .valid_o       (presign_valid_o),
      .slot_o        (presign_slot_o),
      .set_o         (presign_set_o)
  );

  job_const_t const_d;
  logic       job_parity_q;
  logic       const_parity_q;
  logic       job_copy_parity_q;
  logic       job_copy_parity_error;
  logic       job_parity_error;
  logic       const_parity_error;

  // the carry into the high bits of the body address is selected late
  localparam int unsigned BODY_LOW_W = 12;

  always_comb begin
    logic [8:0] lambda_bytes;
    logic [BODY_LOW_W:0] body_low;
    logic [AXI_ADDR_W-BODY_LOW_W-1:0] body_high;
    lambda_bytes = 9'(cfg_i.lambda_bytes);
    const_d.lb2 = 8'(lambda_bytes << 1);
    const_d.lb3 = 8'(lambda_bytes + (lambda_bytes << 1));
    const_d.lb6 = 9'((lambda_bytes + (lambda_bytes << 1)) << 1);
    const_d.v_elems = 15'(cfg_i.desc.k) * 15'(cfg_i.n_minus_k);
    const_d.w_elems = 15'(cfg_i.desc.m) * 15'(cfg_i.n_minus_m);
    const_d.ds_round_base = DS_W'({cfg_i.desc.t, 1'b0}) - 1'b1;
    const_d.ds_c3t = DS_W'({cfg_i.desc.t, 1'b0}) + DS_W'(cfg_i.desc.t);
    const_d.round_before_last = ROUND_W'(cfg_i.desc.t - 2'd2);
    // from the first job copy, because its parity error stops the job before
    // the body is read
    body_low = (BODY_LOW_W + 1)'(job_q.sig_addr[BODY_LOW_W-1:0]) + (BODY_LOW_W + 1)'(const_d.lb6);
    body_high = job_q.sig_addr[AXI_ADDR_W-1:BODY_LOW_W];
    if (body_low[BODY_LOW_W]) body_high = body_high + 1'b1;
    const_d.sig_body_addr = {body_high, body_low[BODY_LOW_W-1:0]};
    // VERIFY starts only when sig_len equals sig_bytes, and verify after sign
    // reads back exactly sig_bytes
    const_d.sig_body_len = cfg_i.sig_bytes - LEN_W'(const_d.lb6);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q             <= '0;
      job_parity_q      <= 1'b0;
      job_copy_q        <= '0;
      job_copy_parity_q <= 1'b0;
      const_q           <= '0;
      const_parity_q    <= 1'b0;
    end else begin
      if (state_q == JOB_IDLE && job_valid_i) begin
        job_q             <= job_i;
        job_parity_q      <= ^job_i;
        job_copy_q        <= job_i;
        job_copy_parity_q <= ^job_i;
      end
      // The parity is taken from const_q one cycle behind it. The start lasts
      // three cycles on steady inputs, so both settle before the first check.
      if (in_start) begin
        const_q        <= const_d;
        const_parity_q <= ^const_q;
      end
    end
  end

  assign job_parity_error = (^job_q) != job_parity_q;
  assign job_copy_parity_error = (^job_copy_q) != job_copy_parity_q;

  // The copy takes over when job_q fails its parity, so the clean-up after
  // that fault still zeroizes the right slot and overwrites the right buffer.
  assign job = (job_parity_error && !job_copy_parity_error) ? job_copy_q : job_q;
  assign const_parity_error = (^const_q) != const_parity_q;

  // query results
  logic result_tag_hit;
  logic result_equal;
  logic result_invalid;
  logic result_armed;
  logic result_illegal;

  cel_seq_result u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .executing_i   (executing),
      .issue_i       (issue),
      .unit_i        (word.unit),
      .op_i          (word.op),
      .mat_done_i    (done[UNIT_MAT]),
      .tree_done_i   (done[UNIT_TREE]),
      .pack_done_i   (done[UNIT_PACK]),
      .mat_tag_hit_i (mat_tag_hit_i),
      .tree_equal_i  (tree_equal_i),
      .pack_invalid_i(pack_invalid_i),
      .tag_hit_o     (result_tag_hit),
      .equal_o       (result_equal),
      .invalid_o     (result_invalid),
      .armed_o       (result_armed),
      .illegal_o     (result_illegal)
  );

  // ---------------------------------------------------------------------------
  // BRANCH CONDITIONS
  // ---------------------------------------------------------------------------
  logic condition;

  always_comb begin
    unique case (word.cond)
      COND_TAG_HIT:      condition = result_tag_hit;
      COND_REVEALED:     condition = chall2_i[round_q];
      COND_EQUAL:        condition = result_equal;
      COND_INVALID:      condition = result_invalid;
      COND_VARIANT_G:    condition = (cfg_i.desc.variant == VARIANT_RSDPG);
      COND_MSG_EMPTY:    condition = (job.msg_len == '0);
      COND_FAULT:        condition = (status_q == ST_FAULT);
      COND_SLOT_SECRET:  condition = op_keygen || op_sign || op_presign;
      COND_WRITTEN:      condition = written;
      COND_FIRST_ROUND:  condition = (loop_q == LOOP_FIRST);
      COND_TAIL_EMPTY:   condition = tail_empty_q[0];
      COND_VERIFY_AFTER: condition = job.flags[JOB_FLAG_VERIFY_AFTER_SIGN];
      COND_BUS_ERROR:    condition = (status_q == ST_BUS_ERROR);
      COND_USE_PRESIGN:  condition = job.flags[JOB_FLAG_USE_PRESIGN];
      COND_JOB_BAD:      condition = job_parity_error && job_copy_parity_error;
      COND_PRESIGN:      condition = op_presign;
      COND_SIGNING:      condition = op_sign || op_presign;
      default:           condition = 1'b1;
    endcase
    condition = condition ^ word.negate;
  end

  // ---------------------------------------------------------------------------
  // FAULTS AND EVENTS
  // ---------------------------------------------------------------------------
  logic   exec_illegal;
  logic   own_illegal;
  logic   own_parity;
  logic   own_watchdog;
  logic   verify_reject;
  logic   own_fault;
  logic   any_fault;
  logic   stop_fault;
  logic   stop_bus;
  logic   stop_abort;
  fault_t fault_d;

  assign exec_illegal = executing &&
      (pc_illegal || loop_illegal || (word.kind == UOP_TRAP) ||
       (word.in_loop != (loop_q != LOOP_OFF)));
  assign own_illegal = state_illegal || exec_illegal || (executing && board_count_error) ||
                       (held && status_illegal) || result_illegal;
  assign own_parity = board_parity_error || cmd_parity_error ||
                      ((in_start || executing) && presign_parity_error) ||
                      (in_run && ((^round_q) != round_parity_q)) ||
                      (in_run && ((^cursor_q) != cursor_parity_q)) ||
                      (in_run && (tail_empty_q[0] == tail_empty_q[1])) ||
                      (in_start && ((^check_status_q) != check_parity_q)) ||
                      ((in_start || in_run) && (job_parity_error || job_copy_parity_error)) ||
                      (in_run && const_parity_error);
  assign own_watchdog = executing && (watchdog_q == '1);
  // the only program end with FAULT inside a running job
  assign verify_reject = in_run && advance && (word.kind == UOP_END) && (word.status == ST_FAULT);
  assign own_fault = own_illegal || own_parity || own_watchdog;
  assign any_fault = own_fault || (unit_fault_i != '0);

  assign stop_fault = (in_start || in_run) && (any_fault || lc_change_i);
  assign stop_bus = (in_start || in_run) && (rd_error_i || wr_error_i);
  assign stop_abort = (in_start || in_run) && abort_i;

  always_comb begin
    fault_d = unit_fault_i;
    fault_d.illegal_state = unit_fault_i.illegal_state || own_illegal;
    fault_d.parity = unit_fault_i.parity || own_parity;
    fault_d.watchdog = unit_fault_i.watchdog || own_watchdog;
    fault_d.verify_reject = verify_reject;
  end

  // cursor steps
  // The sums are registered a cycle ahead with their own parity, so the
  // micro-instruction only selects one; a cursor step waits a cycle after a
  // move. A flipped sum bit then shows as a cursor parity error.
  logic [CURSOR_W-1:0] cursor_lb3_q;
  logic [CURSOR_W-1:0] cursor_lb3_d;
  logic                cursor_lb3_parity_q;
  logic [CURSOR_W-1:0] cursor_resp_q;
  logic [CURSOR_W-1:0] cursor_resp_d;
  logic                cursor_resp_parity_q;
  logic [CURSOR_W-1:0] cursor_value;
  logic [CURSOR_W-1:0] cursor_step;
  logic                cursor_step_parity;
  logic                cursor_parity_d;

  assign cursor_lb3_d  = cursor_q + CURSOR_W'(const_q.lb3);
  assign cursor_resp_d = cursor_q + CURSOR_W'(cfg_i.resp_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_lb3_q         <= '0;
      cursor_lb3_parity_q  <= 1'b0;
      cursor_resp_q        <= '0;
      cursor_resp_parity_q <= 1'b0;
    end else begin
      cursor_lb3_q         <= cursor_lb3_d;
      cursor_lb3_parity_q  <= ^cursor_lb3_d;
      cursor_resp_q        <= cursor_resp_d;
      cursor_resp_parity_q <= ^cursor_resp_d;
    end
  end

  always_comb begin
    unique case (word.len0)
      VAL_LB3:        cursor_value = CURSOR_W'(const_q.lb3);
      VAL_LB6:        cursor_value = CURSOR_W'(const_q.lb6);
      VAL_RESP_BYTES: cursor_value = CURSOR_W'(cfg_i.resp_bytes);
      default:        cursor_value = '0;
    endcase
  end

  always_comb begin
    cursor_step = cursor_q;
    cursor_step_parity = cursor_parity_q;
    if (word.restart) begin
      cursor_step = cursor_value;
      cursor_step_parity = ^cursor_value;
    end else if (word.len0 == VAL_LB3) begin
      cursor_step = cursor_lb3_q;
      cursor_step_parity = cursor_lb3_parity_q;
    end else if (word.len0 == VAL_RESP_BYTES) begin
      cursor_step = cursor_resp_q;
      cursor_step_parity = cursor_resp_parity_q;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCING
  // ---------------------------------------------------------------------------
  logic loop_start;
  logic loop_next;

  always_comb begin
    state_d = state_q;
    status_d = status_q;
    cleaned_d = cleaned_q;
    held_d = held;
    pc_load = 1'b0;
    pc_load_digits = entry_digits;
    cursor_d = cursor_q;
    cursor_parity_d = cursor_parity_q;
    loop_d = loop_q;
    round_d = round_q;
    advance = 1'b0;
    taken = 1'b0;
    issue = 1'b0;
    loop_start = 1'b0;
    loop_next = 1'b0;

    // micro-instruction
    if (executing) begin
      unique case (word.kind)
        UOP_ISSUE: begin
          advance = issue_ok;
          issue   = issue_ok;
        end
        UOP_WAIT, UOP_END: advance = ((empty | ~word.mask) == '1);
        UOP_JUMP: begin
          advance = 1'b1;
          taken   = condition;
        end
        UOP_LOOP_START: begin
          advance = 1'b1;
          loop_start = 1'b1;
        end
        UOP_LOOP_NEXT: begin
          advance   = 1'b1;
          loop_next = 1'b1;
        end
        UOP_CURSOR: begin
          advance = !cursor_moved_q[0];
          if (!cursor_moved_q[0]) begin
            cursor_d = cursor_step;
            cursor_parity_d = cursor_step_parity;
          end
        end
        default: advance = 1'b0;
      endcase

      if (loop_start) begin
        round_d = '0;
        loop_d  = LOOP_FIRST;
      end

      if (loop_next) begin
        if (loop_q == LOOP_LAST) begin
          loop_d = LOOP_OFF;
        end else begin
          round_d = round_q + 1'b1;
          loop_d  = (round_q == const_q.round_before_last) ? LOOP_LAST : LOOP_MID;
          taken   = 1'b1;
        end
      end


      if (advance && (word.kind == UOP_END)) begin
        state_d = in_scrub ? JOB_IDLE : JOB_RESULT;
        if (in_run) status_d = word.status;
      end
    end

    // job state
    unique case (state_q)
      JOB_IDLE: begin
        if (scrub) begin
          state_d = JOB_SCRUB;
          pc_load = 1'b1;
          pc_load_digits = pc_digits(ENTRY_SCRUB);
          loop_d = LOOP_OFF;
        end else if (job_valid_i) begin
          state_d = JOB_START;
          status_d = ST_OK;
          cleaned_d = 1'b0;
          held_d = 1'b1;
        end
      end
      JOB_START: begin
        if (start_count_q == 2'd2) begin
          if (check_status_q == ST_OK) begin
            state_d = JOB_RUN;
            pc_load = 1'b1;
            loop_d  = LOOP_OFF;
          end else begin
            state_d  = JOB_RESULT;
            status_d = check_status_q;
          end
        end
      end
      JOB_ABORT: begin
        if (any_fault || lc_change_i) status_d = ST_FAULT;
        if ((abort_count_q == 2'd3) && wr_idle_i) begin
          // a bus error leaves nothing to clear unless a key slot is being built
          if (cleaned_q ||
              ((status_d == ST_BUS_ERROR) && !(op_keygen || op_sign || op_presign))) begin
            state_d = JOB_RESULT;
          end else begin
            state_d = JOB_CLEAN;
            cleaned_d = 1'b1;
            pc_load = 1'b1;
            pc_load_digits = pc_digits(ENTRY_CLEAN);
            loop_d = LOOP_OFF;
          end
        end
      end
      JOB_CLEAN: begin
        // cleaning goes on after a unit fault and stops after an own fault
        if (any_fault || lc_change_i) status_d = ST_FAULT;
        if (own_fault) state_d = JOB_ABORT;
      end
      // an own fault ends the scrub, and the fault is reported as one outside a job
      JOB_SCRUB: begin
        if (own_fault) state_d = JOB_IDLE;
      end
      JOB_RESULT: begin
        if (result_ready_i) begin
          state_d = JOB_IDLE;
          held_d  = 1'b0;
        end
      end
      default: ;
    endcase

    // a stop wins over the micro-instruction of the same cycle
    if (stop_fault || stop_bus || stop_abort) begin
      state_d = JOB_ABORT;
      issue   = 1'b0;
      if (stop_fault) status_d = ST_FAULT;
      else if (stop_bus) status_d = ST_BUS_ERROR;
      else status_d = ST_ABORTED;
    end

    // an illegal job state ends a held job with FAULT, else returns to idle
    if (state_illegal) begin
      issue = 1'b0;
      if (held) begin
        state_d  = JOB_ABORT;
        status_d = ST_FAULT;
      end else begin
        state_d = JOB_IDLE;
      end
    end
  end

  // Also held clear while idle, so an upset between jobs is reported as a fault
  // outside a job and does not carry into the next one.
  assign cmd_clear = (state_d == JOB_ABORT) || (state_q == JOB_IDLE);

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= JOB_IDLE;
      loop_q          <= LOOP_OFF;
      round_q         <= '0;
      round_parity_q  <= 1'b0;
      cursor_q        <= '0;
      cursor_parity_q <= 1'b0;
      cursor_moved_q  <= '0;
      tail_empty_q    <= 2'b10;
      check_status_q  <= ST_OK;
      check_parity_q  <= 1'b0;
      held_q          <= '0;
      written_q       <= '0;
      scrub_q         <= '0;
      status_code_q   <= D3_CODE[1];
      cleaned_q       <= 1'b0;
      start_count_q   <= '0;
      abort_count_q   <= '0;
      watchdog_q      <= '0;
    end else begin
      state_q <= state_d;
      loop_q  <= loop_d;
      // Restarted for every job, so an upset does not outlive its job, and
      // for the clean-up, which an upset counter must not stop.
      if ((state_q == JOB_IDLE) || ((state_d == JOB_CLEAN) && !in_clean)) begin
        round_q <= '0;
        round_parity_q <= 1'b0;
        cursor_q <= '0;
        cursor_parity_q <= 1'b0;
        cursor_moved_q <= {cursor_moved_q[0], cursor_q != '0};
        tail_empty_q <= (cfg_i.sig_bytes == '0) ? 2'b01 : 2'b10;
      end else begin
        round_q <= round_d;
        round_parity_q <= round_parity_q ^ (^(round_d ^ round_q));
        cursor_q <= cursor_d;
        cursor_parity_q <= cursor_parity_d;
        cursor_moved_q <= {cursor_moved_q[0], cursor_d != cursor_q};
        tail_empty_q <= (LEN_W'(cursor_d) == cfg_i.sig_bytes) ? 2'b01 : 2'b10;
      end
      check_status_q <= check_status;
      check_parity_q <= ^check_status;
      held_q <= {3{held_d}};
      if (scrub_set) scrub_q <= '1;
      else if (in_scrub) scrub_q <= '0;
      else scrub_q <= {3{scrub}};
      if (in_start) written_q <= '0;
      else if (issue && (word.unit == UNIT_WRITE)) written_q <= '1;
      else written_q <= {3{written}};
      status_code_q <= D3_CODE[4'(status_d)+1'b1];
      cleaned_q <= cleaned_d;
      start_count_q <= in_start ? start_count_q + 1'b1 : '0;
      abort_count_q  <= (in_abort && (abort_count_q != 2'd3)) ? abort_count_q + 1'b1 :
                        (in_abort ? abort_count_q : '0);
      // A slow bus or a TRNG that stops must not end the job, so the
      // watchdog holds while the DMA waits on the bus or random bytes are due.
      if (!executing || advance || (state_d != state_q)) watchdog_q <= '0;
      else if (!dma_bus_wait_i && !rng_wait_i) watchdog_q <= watchdog_q + 1'b1;
    end
  end



  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q       <= '0;
      fault_valid_q <= 1'b0;
    end else begin
      fault_q       <= fault_d;
      fault_valid_q <= (fault_d != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  logic [LEN_W-1:0] out_bytes;

  assign job_ready_o = (state_q == JOB_IDLE) && !scrub;
  assign result_valid_o = in_result;
  always_comb begin
    out_bytes = '0;
    if (status_q == ST_OK && op_keygen) out_bytes = LEN_W'(cfg_i.pk_bytes);
    if (status_q == ST_OK && op_sign) out_bytes = cfg_i.sig_bytes;
  end

  assign result_o = '{status: status_q, out_bytes: out_bytes};
  assign job_set_o = job.set[SET_W-1:0];
  assign job_active_o = (state_q != JOB_IDLE) && !in_scrub;
  assign unit_abort_o = in_abort;
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;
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
  `CEL_ASSERT(SeqConstSteady, (in_start && start_count_q == 2'd2) |-> (const_d == const_q))
  `CEL_ASSERT(SeqOneResultPerJob, (result_valid_o && result_ready_i) |-> (jobs_open_q == 2'd1))
  `CEL_ASSERT(SeqAcceptOnlyIdle, (job_valid_i && job_ready_o) |-> (jobs_open_q == 2'd0))
  `CEL_ASSERT(SeqAbortFourCycles, $rose(unit_abort_o) |-> unit_abort_o [* 4])
  `CEL_ASSERT(
      SeqIdleNoCommand,
      idle_o |-> !(key_cmd_valid_o || shake_cmd_valid_o || sample_cmd_valid_o || arith_cmd_valid_o || mat_cmd_valid_o || tree_cmd_valid_o || pack_cmd_valid_o || rd_cmd_valid_o || wr_cmd_valid_o || rng_req_valid_o))
  `CEL_ASSERT(SeqResultAfterEmpty, (in_run && (state_d == JOB_RESULT)) |-> (empty == '1))
  `CEL_ASSERT(SeqResultCommandAlone, result_armed |-> empty[word.unit])
  `CEL_ASSERT_HANDSHAKE(SeqResultHold, result_valid_o, result_ready_i, result_o, 1'b0)
  `CEL_ASSERT_KNOWN(SeqResultValidKnown, result_valid_o)
  `CEL_ASSERT_KNOWN(SeqAbortKnown, unit_abort_o)
`endif
endmodule
