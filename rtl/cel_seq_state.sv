// Next job state of the sequencer, with the coded status and the job flags.
module cel_seq_state
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  job_state_e                state_i,
    input  logic                      state_illegal_i,
    input  logic                      job_valid_i,
    input  logic                      result_ready_i,
    input  logic                      scrub_set_i,
    input  logic                      slot_commit_i,     // KEYGEN or IMPORT_PK ends with OK
    input  logic                      job_bus_error_i,
    input  logic                      slot_secret_i,     // KEYGEN, SIGN or PRESIGN
    input  job_status_e               check_status_i,
    input  pc_digits_t                entry_digits_i,
    input  logic        [UADDR_W-1:0] entry_addr_i,
    // program end
    input  logic                      end_i,
    input  job_status_e               end_status_i,
    // faults and stops
    input  logic                      any_fault_i,
    input  logic                      own_fault_i,
    input  logic                      lc_change_i,
    input  logic                      stop_fault_i,
    input  logic                      stop_bus_i,
    input  logic                      stop_abort_i,
    input  logic                      stop_entropy_i,
    input  logic                      wr_idle_i,
    input  logic                      fault_outside_i,
    input  logic                      repair_i,          // unit flag cleared by an idle abort
    output job_state_e                next_state_o,
    output job_status_e               status_o,
    output logic                      status_illegal_o,
    output logic                      scrub_o,
    output logic                      revoke_o,          // zeroize the last job's slot
    output logic                      held_o,            // a job is owed a result
    output logic                      unit_reset_o,      // the units are aborted with no job
    output logic                      start_last_o,
    output logic                      pc_load_o,
    output pc_digits_t                pc_load_digits_o,
    output logic        [UADDR_W-1:0] pc_load_addr_o,
    output logic                      kill_o,            // no command issues this cycle
    output logic                      count_error_o,     // start or abort count fails its parity
    output logic                      repaired_o         // a flag copy voted out and rewritten
);

  `include "cel_assert.svh"

  job_state_e             state_d;
  logic        [D3_W-1:0] status_code_q;  // status as a distance-three code
  job_status_e            status_q;
  job_status_e            status_d;
  logic                   status_illegal;
  logic        [     1:0] start_count_q;
  logic        [     1:0] start_count_d;
  (* keep *)
  logic                   start_parity_q;
  logic                   start_error;
  logic        [     1:0] abort_count_q;
  logic        [     1:0] abort_count_d;
  (* keep *)
  logic                   abort_parity_q;
  logic                   abort_error;
  logic                   cleaned_q;
  logic                   cleaned_d;
  logic                   reset_done_q;  // an abort with no job ended last cycle
  logic                   reset_done_d;
  logic                   unit_reset;
  // copies kept apart in synthesis
  (* keep *)
  logic        [     2:0] held_q;  // a job is owed a result, three copies
  logic                   held_d;
  logic                   held;
  (* keep *)
  logic        [     2:0] scrub_q;  // a scrub is due, three copies
  logic                   scrub;
  logic                   scrub_take;
  (* keep *)
  logic        [     2:0] committed_q;  // the held job wrote its slot, three copies
  logic                   committed_d;
  logic                   committed;
  (* keep *)
  logic        [     2:0] revoke_q;  // a revoke is due, three copies
  logic                   revoke;
  logic                   revoke_set;
  logic                   revoke_take;
  logic                   in_start;
  logic                   in_abort;
  logic                   in_scrub;
  logic                   in_quiet;

  assign held = (held_q[0] & held_q[1]) | (held_q[0] & held_q[2]) | (held_q[1] & held_q[2]);
  assign scrub = (scrub_q[0] & scrub_q[1]) | (scrub_q[0] & scrub_q[2]) | (scrub_q[1] & scrub_q[2]);
  assign committed = (committed_q[0] & committed_q[1]) | (committed_q[0] & committed_q[2]) |
      (committed_q[1] & committed_q[2]);
  assign revoke = (revoke_q[0] & revoke_q[1]) | (revoke_q[0] & revoke_q[2]) |
      (revoke_q[1] & revoke_q[2]);

  // every write sets all three copies, so copies that differ were upset
  assign repaired_o = (held_q != {3{held}}) || (scrub_q != {3{scrub}}) ||
      (committed_q != {3{committed}}) || (revoke_q != {3{revoke}});
  assign in_start = (state_i == JOB_START);
  assign in_abort = (state_i == JOB_ABORT);
  assign in_scrub = (state_i == JOB_SCRUB);
  assign in_quiet = (PATHS > 1) && (state_i == JOB_QUIET);

  // ---------------------------------------------------------------------------
  // START AND ABORT COUNTS
  // ---------------------------------------------------------------------------
  // Each count carries its parity, checked in its own state. A flagged abort
  // count starts the four abort cycles again, so an upset can shorten neither
  // the start checks nor the abort. Outside their states both counts rest at
  // zero, which also clears a flag.
  assign start_error = (^start_count_q) != start_parity_q;
  assign abort_error = (^abort_count_q) != abort_parity_q;

  always_comb begin
    start_count_d = '0;
    if (in_start) start_count_d = start_count_q + 1'b1;

    abort_count_d = '0;
    if (in_abort && abort_error) abort_count_d = '0;
    else if (in_abort && (abort_count_q != 2'd3)) abort_count_d = abort_count_q + 1'b1;
    else if (in_abort) abort_count_d = abort_count_q;
    // the quiet stop counts its four cycles the same way and wraps to zero as it ends
    if (in_quiet && !abort_error) abort_count_d = abort_count_q + 1'b1;
  end

  // an upset status reads as FAULT
  always_comb begin
    status_q = ST_FAULT;
    status_illegal = 1'b1;
    for (int unsigned i = 0; i < 9; i++) begin
      if (status_code_q == D3_CODE[i+1]) begin
        status_q = job_status_e'(i);
        status_illegal = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ABORT WITH NO JOB
  // ---------------------------------------------------------------------------
  // A unit's fault flags stay up until an abort, so a fault outside a job
  // aborts the units from idle before a scrub or a job starts. The first
  // idle cycle after that abort does not abort again, so a fault that an
  // abort cannot clear (the job queue's flag on the job it offers) is left
  // to the next job and never holds the engine in aborts. A parity flag of
  // the sponge or the trees raised between jobs takes the same abort, which
  // returns their control storage to its idle value, with no alarm.
  assign unit_reset   = (fault_outside_i || repair_i) && !reset_done_q;
  assign reset_done_d = in_abort && !held && (state_d == JOB_IDLE);

  // ---------------------------------------------------------------------------
  // LATE BUS ERROR OF A SLOT WRITE
  // ---------------------------------------------------------------------------
  // The job queue can end a job with BUS_ERROR after its program has ended,
  // until the first beat of its completion is handed over. A KEYGEN or
  // IMPORT_PK that committed its slot then has the slot zeroized by the
  // revoke program before the next job is taken. The committed flag lasts
  // from the program end until the next job starts or the job enters the
  // abort, whose FAULT or ABORTED the job queue keeps over a bus error.
  assign revoke_set   = committed && job_bus_error_i;
  assign revoke_take  = (state_i == JOB_IDLE) && !unit_reset && revoke;
  assign scrub_take   = (state_i == JOB_IDLE) && !unit_reset && !revoke && scrub;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_i;
    status_d = status_q;
    cleaned_d = cleaned_q;
    held_d = held;
    pc_load_o = 1'b0;
    pc_load_digits_o = entry_digits_i;
    pc_load_addr_o = entry_addr_i;
    kill_o = 1'b0;

    // With two paths a job's program ends in the quiet stop, which clears
    // both paths before the result is offered.
    if (end_i) begin
      state_d = in_scrub ? JOB_IDLE : ((PATHS > 1) && (state_i == JOB_RUN)) ? JOB_QUIET : JOB_RESULT;
      if (state_i == JOB_RUN) status_d = end_status_i;
    end

    unique case (state_i)
      JOB_IDLE: begin
        if (unit_reset) begin
          state_d = JOB_ABORT;
        end else if (revoke) begin
          state_d = JOB_SCRUB;
          pc_load_o = 1'b1;
          pc_load_digits_o = pc_digits(ENTRY_REVOKE);
          pc_load_addr_o = UADDR_W'(ENTRY_REVOKE);
        end else if (scrub) begin
          state_d = JOB_SCRUB;
          pc_load_o = 1'b1;
          pc_load_digits_o = pc_digits(ENTRY_SCRUB);
          pc_load_addr_o = UADDR_W'(ENTRY_SCRUB);
        end else if (job_valid_i) begin
          state_d = JOB_START;
          status_d = ST_OK;
          cleaned_d = 1'b0;
          held_d = 1'b1;
        end
      end
      JOB_START: begin
        if ((start_count_q == 2'd2) && !start_error) begin
          if (check_status_i == ST_OK) begin
            state_d   = JOB_RUN;
            pc_load_o = 1'b1;
          end else begin
            state_d  = JOB_RESULT;
            status_d = check_status_i;
          end
        end
      end
      JOB_ABORT: begin
        if (any_fault_i || lc_change_i) status_d = ST_FAULT;
        if ((abort_count_q == 2'd3) && !abort_error && wr_idle_i) begin
          // back to idle with no job held, and a bus error leaves nothing to
          // clear unless a key slot is being built
          if (!held) begin
            state_d = JOB_IDLE;
          end else if (cleaned_q || ((status_d == ST_BUS_ERROR) && !slot_secret_i)) begin
            state_d = JOB_RESULT;
          end else begin
            state_d = JOB_CLEAN;
            cleaned_d = 1'b1;
            pc_load_o = 1'b1;
            pc_load_digits_o = pc_digits(ENTRY_CLEAN);
            pc_load_addr_o = UADDR_W'(ENTRY_CLEAN);
          end
        end
      end
      JOB_CLEAN: begin
        // cleaning goes on after a unit fault and stops after an own fault
        if (any_fault_i || lc_change_i) status_d = ST_FAULT;
        if (own_fault_i) begin
          state_d = JOB_ABORT;
          kill_o  = 1'b1;
        end
      end
      // an own fault ends the scrub, and the fault is reported as one outside a job
      JOB_SCRUB: begin
        if (own_fault_i) begin
          state_d = JOB_IDLE;
          kill_o  = 1'b1;
        end
      end
      JOB_QUIET: begin
        // the status is decided, and JOB_RESULT checks it as it waits
        if (in_quiet && (abort_count_q == 2'd3) && !abort_error) state_d = JOB_RESULT;
      end
      JOB_RESULT: begin
        // A held status that fails its check is lost while the result waits,
        // so the result is not offered and the job ends with FAULT, which
        // also overwrites its output.
        if (status_illegal) begin
          state_d  = JOB_ABORT;
          status_d = ST_FAULT;
          kill_o   = 1'b1;
        end else if (result_ready_i) begin
          state_d = JOB_IDLE;
          held_d  = 1'b0;
        end
      end
      default: ;
    endcase

    // a stop wins over the micro-instruction of the same cycle
    if (stop_fault_i || stop_bus_i || stop_abort_i || stop_entropy_i) begin
      state_d = JOB_ABORT;
      kill_o  = 1'b1;
      if (stop_fault_i) status_d = ST_FAULT;
      else if (stop_bus_i) status_d = ST_BUS_ERROR;
      else if (stop_abort_i) status_d = ST_ABORTED;
      else status_d = ST_NO_ENTROPY;
    end

    // an illegal job state ends a held job with FAULT, else returns to idle
    if (state_illegal_i) begin
      kill_o = 1'b1;
      if (held) begin
        state_d  = JOB_ABORT;
        status_d = ST_FAULT;
      end else begin
        state_d = JOB_IDLE;
      end
    end
  end

  always_comb begin
    committed_d = committed;
    if (slot_commit_i) committed_d = 1'b1;
    if (revoke_set || (state_d == JOB_START) || (state_d == JOB_ABORT)) committed_d = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      scrub_q        <= '0;
      committed_q    <= '0;
      revoke_q       <= '0;
      status_code_q  <= D3_CODE[1];
      cleaned_q      <= 1'b0;
      reset_done_q   <= 1'b0;
      start_count_q  <= '0;
      start_parity_q <= 1'b0;
      abort_count_q  <= '0;
      abort_parity_q <= 1'b0;
    end else begin
      held_q <= {3{held_d}};
      if (scrub_set_i) scrub_q <= '1;
      else if (scrub_take) scrub_q <= '0;
      else scrub_q <= {3{scrub}};
      committed_q <= {3{committed_d}};
      if (revoke_set) revoke_q <= '1;
      else if (revoke_take) revoke_q <= '0;
      else revoke_q <= {3{revoke}};
      status_code_q <= D3_CODE[4'(status_d)+1'b1];
      cleaned_q <= cleaned_d;
      reset_done_q <= reset_done_d;
      start_count_q <= start_count_d;
      start_parity_q <= ^start_count_d;
      abort_count_q <= abort_count_d;
      abort_parity_q <= ^abort_count_d;
    end
  end

  assign next_state_o = state_d;
  assign status_o = status_q;
  assign status_illegal_o = held && status_illegal;
  assign scrub_o = scrub;
  assign revoke_o = revoke;
  assign held_o = held;
  assign unit_reset_o = (state_i == JOB_IDLE) && unit_reset;
  assign start_last_o = in_start && (start_count_q == 2'd2) && !start_error;
  assign count_error_o = (in_start && start_error) || ((in_abort || in_quiet) && abort_error);

  `CEL_ASSERT_KNOWN(SeqStatusCodeKnown, status_code_q)
  `CEL_ASSERT(SeqCommitOnlyOk, slot_commit_i |-> (status_d == ST_OK))
  `CEL_ASSERT(SeqRevokeFirst, revoke_take |=> (state_i == JOB_SCRUB))
endmodule
