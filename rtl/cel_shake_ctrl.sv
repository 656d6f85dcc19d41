// Command intake, sponge phase, permutation schedule and their parity checks for cel_shake.
module cel_shake_ctrl
  import cel_pkg::*;
  import cel_shake_pkg::*;
#(
    parameter int unsigned KECCAK_ROUNDS = KECCAK_ROUNDS_DEFAULT,
    parameter int unsigned CONTEXTS      = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            abort_i,
    // commands from cel_seq and cel_tree
    input  logic                            seq_cmd_valid_i,
    output logic                            seq_cmd_ready_o,
    input  shake_cmd_t                      seq_cmd_i,
    output logic                            seq_done_o,
    input  logic                            tree_cmd_valid_i,
    output logic                            tree_cmd_ready_o,
    input  shake_cmd_t                      tree_cmd_i,
    output logic                            tree_done_o,
    // command offered and taken
    output logic                            awake_o,
    output logic                            drop_o,
    output logic                            accept_o,
    output logic          [            1:0] new_ctx_o,
    output logic                            new_resume_o,
    input  logic                            new_resume_hit_i,
    input  logic                            new_rate256_i,       // of the context it resumes
    // running command
    output sponge_phase_e                   phase_o,
    output shake_cmd_t                      cmd_o,
    output logic                            lockstep_o,
    output logic                            load_o,
    output logic                            resume_hit_o,
    output logic                            wipe_o,
    // absorb events and buffer level
    input  logic                            beat_fire_i,
    input  logic                            beat_last_i,
    input  logic                            tail_fire_i,
    input  logic                            ff_fire_i,
    input  logic                            full_i,
    input  logic                            full_next_i,
    input  logic                            over_next_i,
    // squeeze events
    input  logic                            squeeze_can_load_i,
    input  logic                            squeeze_finish_i,
    input  logic                            squeeze_done_i,
    input  logic                            out_empty_i,
    // schedule
    output logic                            perm_o,
    output logic                            perm_start_o,
    output logic          [ROUND_IDX_W-1:0] cycle_o,
    output logic                            take_block_o,
    output logic                            take_final_o,
    output logic                            take_o,
    output logic                            save_o,
    output logic                            squeeze_start_o,
    output logic                            squeeze_load_o,
    // parity checks of the datapath submodules, and the collected fault
    input  logic                            absorb_error_i,
    input  logic                            squeeze_error_i,
    input  logic                            ctx_error_i,
    output logic                            parity_fault_o
);

  `include "cel_assert.svh"

  localparam int unsigned PERM_CYCLES = KECCAK_ROUNDS_TOTAL / KECCAK_ROUNDS;

  typedef struct packed {
    sponge_phase_e phase;
    logic          from_tree;
    logic          lockstep;
    logic          load;
    logic          resume_hit;
    logic          wipe;
    logic          done;
    logic          done_tree;
  } control_t;

  typedef struct packed {
    logic                     perm;
    logic [ROUND_IDX_W-1:0]   cycle;
    logic                     take_block;
    logic                     take_final;
    logic                     squeeze_pending;
    logic [SQUEEZE_LEN_W-1:0] squeeze_left;
  } schedule_t;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  sponge_phase_e                     phase_q;
  sponge_phase_e                     phase_d;
  control_t                          control_d;
  shake_cmd_t                        cmd_d;
  shake_cmd_t                        cmd_q;
  logic                              from_tree_q;
  logic                              lockstep_q;
  logic                              load_q;  // state takes zero or a context
  logic                              resume_hit_q;
  logic                              wipe_q;  // zero state and buffers
  logic                              done_q;
  logic                              done_tree_q;
  logic                              parity_fault_q;

  logic                              awake_q;
  logic                              drop;  // abort: every input taken and dropped
  logic                              accept;
  shake_cmd_t                        cmd_new;
  logic                              new_secret;
  logic                              finish;
  logic                              save;

  logic                              perm_q;
  logic                              perm_d;
  logic          [  ROUND_IDX_W-1:0] cycle_q;
  logic          [  ROUND_IDX_W-1:0] cycle_d;
  logic                              perm_start;
  logic                              take_block_q;
  logic                              take_final_q;
  logic                              take;
  logic                              take_block_next;
  logic                              take_final_next;

  logic          [SQUEEZE_LEN_W-1:0] squeeze_total;
  logic          [SQUEEZE_LEN_W-1:0] squeeze_left_q;
  logic          [SQUEEZE_LEN_W-1:0] squeeze_left_d;
  logic                              squeeze_pending_d;
  logic          [SQUEEZE_LEN_W-1:0] rate_bytes;
  logic                              squeeze_pending_q;
  logic                              squeeze_more;
  logic                              squeeze_start;
  logic                              squeeze_load;
  logic                              no_output;

  // ---------------------------------------------------------------------------
  // COMMAND PORTS
  // ---------------------------------------------------------------------------
  // Ports take nothing until the first clock edge after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  // A command waits until the previous output has left the queue, so done
  // pulses stay in command order.
  assign drop = awake_q && abort_i;
  assign tree_cmd_ready_o = drop || (awake_q && phase_q == PH_IDLE && out_empty_i);
  assign seq_cmd_ready_o = drop || (awake_q && phase_q == PH_IDLE && out_empty_i && !tree_cmd_valid_i);
  assign accept = awake_q && !abort_i && (phase_q == PH_IDLE) && out_empty_i
      && (tree_cmd_valid_i || seq_cmd_valid_i);
  assign cmd_new = tree_cmd_valid_i ? tree_cmd_i : seq_cmd_i;

  // seed_sk never enters the core without the shadow state
  assign new_secret = cmd_new.secret || (cmd_new.src == ABS_KEY_SECRET);

  assign seq_done_o = done_q && !done_tree_q && !abort_i;
  assign tree_done_o = done_q && done_tree_q && !abort_i;

  // ---------------------------------------------------------------------------
  // BLOCK SCHEDULE
  // ---------------------------------------------------------------------------
  // A block is taken in the cycle after the buffer and core are seen ready
  // from their next values. The decision is registered because it gates the
  // absorb XOR of both cores, far too wide a fan-out to follow a source valid
  // in the same cycle. In PH_FINAL a block that ends exactly on the rate is
  // the padded last block; only bytes past the rate need a plain block first.
  // The cycle after an accept never takes a block, and the next values seen
  // at the accept still count against the old command's rate.
  assign take_block_next = !abort_i && !finish && !accept && !perm_d && full_next_i
      && (phase_d inside {PH_ABSORB, PH_TAIL, PH_FINAL, PH_SAVE})
      && !(phase_d == PH_FINAL && !over_next_i);
  assign take_final_next = !abort_i && !finish && !accept && !perm_d && (phase_d == PH_FINAL) && !over_next_i;
  assign take = take_block_q || take_final_q;
  assign save = !perm_q && !load_q && (phase_q == PH_SAVE) && !full_i;

  assign rate_bytes = cmd_q.shake256 ? SQUEEZE_LEN_W'(RATE256_BYTES) : SQUEEZE_LEN_W'(RATE128_BYTES);
  assign squeeze_total = SQUEEZE_LEN_W'(cmd_q.len0) + SQUEEZE_LEN_W'(cmd_q.len1);
  assign no_output = (squeeze_total == '0);
  assign squeeze_start = take_final_q && !no_output;
  assign squeeze_load = (phase_q == PH_SQUEEZE) && !perm_q && squeeze_pending_q && squeeze_can_load_i;
  assign squeeze_more = (squeeze_left_q > rate_bytes);

  assign perm_start = take_block_q || squeeze_start || (squeeze_load && squeeze_more);
  assign finish = save || (take_final_q && no_output) || squeeze_finish_i;

  always_comb begin
    perm_d = perm_q && (cycle_q != ROUND_IDX_W'(PERM_CYCLES - 1));
    if (perm_start) perm_d = 1'b1;
    if (abort_i) perm_d = 1'b0;
  end

  always_comb begin
    cycle_d = (abort_i || !perm_d) ? '0 : cycle_q + 1'b1;
    squeeze_pending_d = squeeze_pending_q;
    squeeze_left_d = squeeze_left_q;
    if (abort_i) begin
      squeeze_pending_d = 1'b0;
      squeeze_left_d    = '0;
    end else if (squeeze_start) begin
      squeeze_pending_d = 1'b1;
      squeeze_left_d    = squeeze_total;
    end else if (squeeze_load) begin
      squeeze_pending_d = squeeze_more;
      squeeze_left_d    = squeeze_more ? squeeze_left_q - rate_bytes : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_q            <= 1'b0;
      cycle_q           <= '0;
      take_block_q      <= 1'b0;
      take_final_q      <= 1'b0;
      squeeze_pending_q <= 1'b0;
      squeeze_left_q    <= '0;
    end else begin
      perm_q            <= perm_d;
      cycle_q           <= cycle_d;
      take_block_q      <= take_block_next;
      take_final_q      <= take_final_next;
      squeeze_pending_q <= squeeze_pending_d;
      squeeze_left_q    <= squeeze_left_d;
    end
  end

  // ---------------------------------------------------------------------------
  // PHASE
  // ---------------------------------------------------------------------------
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PH_IDLE: begin
        if (accept) begin
          if (cmd_new.src != ABS_NONE) phase_d = PH_ABSORB;
          else if (cmd_new.suspend) phase_d = PH_SAVE;
          else phase_d = PH_TAIL;
        end
      end
      PH_ABSORB: begin
        if (ff_fire_i) phase_d = PH_FINAL;
        else if (beat_fire_i && beat_last_i) phase_d = cmd_q.suspend ? PH_SAVE : PH_TAIL;
      end
      PH_TAIL: if (tail_fire_i) phase_d = PH_FINAL;
      PH_FINAL: if (take_final_q) phase_d = no_output ? PH_IDLE : PH_SQUEEZE;
      PH_SQUEEZE: if (squeeze_finish_i) phase_d = PH_IDLE;
      PH_SAVE: if (save) phase_d = PH_IDLE;
      default: phase_d = PH_IDLE;
    endcase
  end

  always_comb begin
    cmd_d = cmd_q;
    control_d = '{
        phase: phase_q,
        from_tree: from_tree_q,
        lockstep: lockstep_q,
        load: accept,
        resume_hit: resume_hit_q,
        wipe: abort_i || finish,
        done: !abort_i && (save || (take_final_q && no_output) || squeeze_done_i),
        done_tree: from_tree_q
    };
    if (abort_i) begin
      control_d.phase    = PH_IDLE;
      control_d.lockstep = 1'b0;
    end else begin
      control_d.phase = phase_d;
      if (accept) begin
        cmd_d                = cmd_new;
        control_d.from_tree  = tree_cmd_valid_i;
        control_d.lockstep   = new_secret;
        control_d.resume_hit = new_resume_hit_i;
      end else if (finish) begin
        control_d.lockstep = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PH_IDLE;
      cmd_q        <= '0;
      from_tree_q  <= 1'b0;
      lockstep_q   <= 1'b0;
      load_q       <= 1'b0;
      resume_hit_q <= 1'b0;
      wipe_q       <= 1'b1;
      done_q       <= 1'b0;
      done_tree_q  <= 1'b0;
    end else begin
      phase_q      <= control_d.phase;
      cmd_q        <= cmd_d;
      from_tree_q  <= control_d.from_tree;
      lockstep_q   <= control_d.lockstep;
      load_q       <= control_d.load;
      resume_hit_q <= control_d.resume_hit;
      wipe_q       <= control_d.wipe;
      done_q       <= control_d.done;
      done_tree_q  <= control_d.done_tree;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL CHECKS
  // ---------------------------------------------------------------------------
  // The phase and schedule registers carry parity compared in every cycle.
  // Both cores share them, so the lockstep compare cannot see their upsets.
  // The command register is checked only while the phase holds a command: it
  // is written at every accept and read by nothing while the phase is idle.
  localparam control_t CONTROL_RESET = '{
      phase: PH_IDLE,
      from_tree: 1'b0,
      lockstep: 1'b0,
      load: 1'b0,
      resume_hit: 1'b0,
      wipe: 1'b1,
      done: 1'b0,
      done_tree: 1'b0
  };

  control_t control_q;
  schedule_t schedule_d;
  schedule_t schedule_q;
  logic control_error;
  logic schedule_error;
  logic cmd_error;

  assign control_q = '{
          phase: phase_q,
          from_tree: from_tree_q,
          lockstep: lockstep_q,
          load: load_q,
          resume_hit: resume_hit_q,
          wipe: wipe_q,
          done: done_q,
          done_tree: done_tree_q
      };
  assign schedule_d = '{
          perm: perm_d,
          cycle: cycle_d,
          take_block: take_block_next,
          take_final: take_final_next,
          squeeze_pending: squeeze_pending_d,
          squeeze_left: squeeze_left_d
      };
  assign schedule_q = '{
          perm: perm_q,
          cycle: cycle_q,
          take_block: take_block_q,
          take_final: take_final_q,
          squeeze_pending: squeeze_pending_q,
          squeeze_left: squeeze_left_q
      };

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH      ($bits(control_t)),
      .GROUP_W    (16),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (control_d),
      .q_i    (control_q),
      .check_i(awake_q),
      .error_o(control_error)
  );

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  ($bits(shake_cmd_t)),
      .GROUP_W(16)
  ) u_cmd_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (cmd_d),
      .q_i    (cmd_q),
      .check_i(awake_q && (phase_q != PH_IDLE)),
      .error_o(cmd_error)
  );

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  ($bits(schedule_t)),
      .GROUP_W(16)
  ) u_schedule_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (schedule_d),
      .q_i    (schedule_q),
      .check_i(awake_q),
      .error_o(schedule_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_fault_q <= 1'b0;
    else if (abort_i) parity_fault_q <= 1'b0;
    else if (control_error || cmd_error || schedule_error || absorb_error_i || squeeze_error_i ||
             ctx_error_i)
      parity_fault_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign awake_o         = awake_q;
  assign drop_o          = drop;
  assign accept_o        = accept;
  assign new_ctx_o       = cmd_new.ctx;
  assign new_resume_o    = cmd_new.resume;
  assign phase_o         = phase_q;
  assign cmd_o           = cmd_q;
  assign lockstep_o      = lockstep_q;
  assign load_o          = load_q;
  assign resume_hit_o    = resume_hit_q;
  assign wipe_o          = wipe_q;
  assign perm_o          = perm_q;
  assign perm_start_o    = perm_start;
  assign cycle_o         = cycle_q;
  assign take_block_o    = take_block_q;
  assign take_final_o    = take_final_q;
  assign take_o          = take;
  assign save_o          = save;
  assign squeeze_start_o = squeeze_start;
  assign squeeze_load_o  = squeeze_load;
  assign parity_fault_o  = parity_fault_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic done_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_owed_q <= 1'b0;
    else if (abort_i) done_owed_q <= 1'b0;
    else if (accept) done_owed_q <= 1'b1;
    else if (done_q) done_owed_q <= 1'b0;
  end

  `CEL_ASSERT_DIS(DoneOncePerCommand, done_q |-> done_owed_q, abort_i)
  `CEL_ASSERT_DIS(AcceptAfterDone, accept |-> (!done_owed_q || done_q), abort_i)
  `CEL_ASSERT(DoneExclusive, !(seq_done_o && tree_done_o))

  // handshakes
  `CEL_ASSERT_HANDSHAKE(SeqCmdHold, seq_cmd_valid_i, seq_cmd_ready_o, seq_cmd_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(TreeCmdHold, tree_cmd_valid_i, tree_cmd_ready_o, tree_cmd_i, abort_i)

  // commands
  `CEL_ASSERT(CmdContextRange,
              (accept && (cmd_new.resume || cmd_new.suspend)) |-> (32'(cmd_new.ctx) < CONTEXTS))
  `CEL_ASSERT(CmdFastForwardFresh,
              (accept && cmd_new.src == ABS_TREE_FF) |-> !cmd_new.resume && !cmd_new.suspend)
  `CEL_ASSERT(CmdSourceKnown, accept |-> (cmd_new.src inside {[ABS_NONE : ABS_KEY_PUBLIC]}))
  `CEL_ASSERT(
      CmdNoneHasNoBytes,
      accept |-> (cmd_new.dst0 != SQZ_NONE || cmd_new.len0 == '0) && (cmd_new.dst1 != SQZ_NONE || cmd_new.len1 == '0))
  `CEL_ASSERT(
      CmdDstKnown,
      accept |-> (cmd_new.dst0 inside {[SQZ_NONE : SQZ_DISCARD]}) && (cmd_new.dst1 inside {[SQZ_NONE : SQZ_DISCARD]}))
  `CEL_ASSERT(CmdResumeRate, (accept && new_resume_hit_i) |-> (new_rate256_i == cmd_new.shake256))

  // invariants
  `CEL_ASSERT_DIS(AcceptLeavesIdle, accept |=> (phase_q != PH_IDLE), abort_i)
  `CEL_ASSERT(PhaseLegal,
              phase_q inside {PH_IDLE, PH_ABSORB, PH_TAIL, PH_FINAL, PH_SQUEEZE, PH_SAVE})
  `CEL_ASSERT(PermCycleRange, perm_q |-> (32'(cycle_q) < PERM_CYCLES))
  `CEL_ASSERT_DIS(PermStartsAtZero, perm_start |-> !perm_q && (cycle_q == '0), abort_i)
  `CEL_ASSERT_DIS(TakeOnlyOnce, !(take_block_q && take_final_q), abort_i)
  `CEL_ASSERT_DIS(TakeSeesFullBlock, take_block_q |-> full_i && !perm_q, abort_i)
  `CEL_ASSERT_DIS(TakeSeesLastBlock, take_final_q |-> (phase_q == PH_FINAL) && !perm_q, abort_i)
  `CEL_ASSERT_DIS(LoadAfterWipe, !(load_q && wipe_q), abort_i)
  `CEL_ASSERT_DIS(SqueezeLeftWhileLoading, squeeze_load |-> (squeeze_left_q != '0), abort_i)
  `CEL_ASSERT(IdleQuiet, (phase_q == PH_IDLE) |-> !perm_q && !take)
  `CEL_ASSERT_KNOWN(DoneKnown, {seq_done_o, tree_done_o})
`endif
endmodule
