// Parameter-set table with its load sequence and generation counts.
module cel_csr_sets
  import cel_pkg::*;
  import cel_csr_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // staged fields and the PS_LOAD write
    input  set_desc_t                     stage_i,
    input  logic                          start_i,
    input  logic         [     SET_W-1:0] start_set_i,
    output logic                          busy_o,
    output load_result_e                  result_o,
    output logic                          finish_o,
    // engine state
    input  logic                          sweep_done_i,
    input  logic                          job_active_i,
    input  logic         [     SET_W-1:0] job_set_i,
    output set_cfg_t                      cfg_o,
    output logic         [PARAM_SETS-1:0] set_loaded_o,
    // g^x table build
    output logic                          load_valid_o,
    input  logic                          load_ready_i,
    output logic         [     SET_W-1:0] load_set_o,
    output set_desc_t                     load_desc_o,
    input  logic                          load_done_i,
    input  logic                          load_ok_i,
    // PS_SEL view
    input  logic         [     SET_W-1:0] info_set_i,
    output logic         [     GEN_W-1:0] info_gen_o,
    output logic         [     LEN_W-1:0] info_sig_bytes_o,
    output logic         [          15:0] info_pk_bytes_o,
    // a table copy repaired from the other
    output logic                          corrected_o
);
  `include "cel_assert.svh"

  // A job that sampled set_loaded_o just before the load masked the set
  // raises job_active_i within this many cycles, so SET_BUSY is decided
  // only after them.
  localparam int unsigned GUARD_CYCLES = 2;
  localparam int unsigned GUARD_W = $clog2(GUARD_CYCLES + 1);

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_GUARD,
    LD_CHECK,
    LD_DERIVE,
    LD_REQUEST,
    LD_BUILD
  } load_state_e;

  load_state_e state_q, state_d;
  logic [GUARD_W-1:0] guard_q, guard_d;
  logic [SET_W-1:0] set_q;
  set_desc_t desc_q;
  load_result_e result_q, result_d;
  logic finish_q, finish_d;

  (* keep *)
  set_cfg_t [PARAM_SETS-1:0] table_q;
  (* keep *)
  set_cfg_t [PARAM_SETS-1:0] table_copy_q;
  (* keep *)
  logic [PARAM_SETS-1:0] table_parity_q;
  (* keep *)
  logic [PARAM_SETS-1:0] table_copy_parity_q;
  set_cfg_t [PARAM_SETS-1:0] entries;
  set_cfg_t [PARAM_SETS-1:0] table_d;
  logic [PARAM_SETS-1:0] table_fixed;
  logic [PARAM_SETS-1:0] table_lost;
  logic corrected_q;
  logic [PARAM_SETS-1:0] loaded_q;
  logic [PARAM_SETS-1:0] mask;
  set_cfg_t cfg_q;
  set_cfg_t running_entry;
  logic running_loaded;

  logic derive_start;
  logic derive_busy;
  logic derive_done;
  logic derive_ok;
  set_cfg_t derive_cfg;
  logic table_write;
  set_cfg_t new_entry;
  logic build_end;

  // ---------------------------------------------------------------------------
  // DERIVED VALUES
  // ---------------------------------------------------------------------------
  cel_csr_derive u_derive (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (derive_start),
      .desc_i    (desc_q),
      .busy_o    (derive_busy),
      .done_o    (derive_done),
      .range_ok_o(derive_ok),
      .cfg_o     (derive_cfg)
  );

  // ---------------------------------------------------------------------------
  // LOAD SEQUENCE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    guard_d = guard_q;
    result_d = result_q;
    finish_d = 1'b0;
    derive_start = 1'b0;
    table_write = 1'b0;
    build_end = 1'b0;

    unique case (state_q)
      LD_IDLE: begin
        if (start_i) begin
          guard_d = GUARD_W'(GUARD_CYCLES);
          state_d = LD_GUARD;
        end
      end

      LD_GUARD: begin
        guard_d = guard_q - GUARD_W'(1);
        if (guard_q == GUARD_W'(1)) state_d = LD_CHECK;
      end

      LD_CHECK: begin
        if (!sweep_done_i) begin
          result_d = LOAD_NOT_READY;
          finish_d = 1'b1;
          state_d  = LD_IDLE;
        end else if (job_active_i && (job_set_i == set_q)) begin
          result_d = LOAD_SET_BUSY;
          finish_d = 1'b1;
          state_d  = LD_IDLE;
        end else begin
          derive_start = 1'b1;
          state_d = LD_DERIVE;
        end
      end

      LD_DERIVE: begin
        if (derive_done) begin
          if (derive_ok) begin
            table_write = 1'b1;
            state_d = LD_REQUEST;
          end else begin
            result_d = LOAD_RANGE;
            finish_d = 1'b1;
            state_d  = LD_IDLE;
          end
        end
      end

      LD_REQUEST: begin
        if (load_ready_i) state_d = LD_BUILD;
      end

      LD_BUILD: begin
        if (load_done_i) begin
          build_end = 1'b1;
          result_d  = load_ok_i ? LOAD_OK : LOAD_ORDER;
          finish_d  = 1'b1;
          state_d   = LD_IDLE;
        end
      end

      default: state_d = LD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LD_IDLE;
      guard_q <= '0;
      set_q <= '0;
      desc_q <= '0;
      result_q <= LOAD_OK;
      finish_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      guard_q  <= guard_d;
      result_q <= result_d;
      finish_q <= finish_d;
      if (state_q == LD_IDLE && start_i) begin
        set_q  <= start_set_i;
        desc_q <= stage_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  // Each entry is held twice with a parity bit on each copy. A copy that fails
  // its parity is rewritten from the other and counted as corrected. Copies
  // that cannot be resolved (both failing, or both passing while they differ)
  // clear the entry and take the set out of the loaded sets.
  for (genvar k = 0; k < PARAM_SETS; k++) begin : g_table_check
    logic first_bad;
    logic copy_bad;

    assign first_bad = (^table_q[k]) != table_parity_q[k];
    assign copy_bad = (^table_copy_q[k]) != table_copy_parity_q[k];
    assign table_lost[k] = (first_bad && copy_bad) ||
        (!first_bad && !copy_bad && (table_q[k] != table_copy_q[k]));
    assign entries[k] = table_lost[k] ? '0 : first_bad ? table_copy_q[k] : table_q[k];
    assign table_fixed[k] = !table_lost[k] && (first_bad || copy_bad);
  end

  // The entry is written before the table build, so a set that ends with
  // ORDER shows the sizes of its last descriptor.
  always_comb begin
    table_d = entries;
    if (table_write) table_d[set_q] = new_entry;
    if (build_end) table_d[set_q].gen = entries[set_q].gen + GEN_W'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q             <= '0;
      table_copy_q        <= '0;
      table_parity_q      <= '0;
      table_copy_parity_q <= '0;
      loaded_q            <= '0;
      corrected_q         <= 1'b0;
    end else begin
      if (table_write || build_end || (table_fixed != '0) || (table_lost != '0)) begin
        table_q      <= table_d;
        table_copy_q <= table_d;
        for (int unsigned k = 0; k < PARAM_SETS; k++) begin
          table_parity_q[k]      <= ^table_d[k];
          table_copy_parity_q[k] <= ^table_d[k];
        end
      end
      loaded_q <= loaded_q & ~table_lost;
      if (table_write) loaded_q[set_q] <= 1'b0;
      if (build_end) loaded_q[set_q] <= load_ok_i;
      corrected_q <= table_fixed != '0;
    end
  end

  always_comb begin
    new_entry = derive_cfg;
    new_entry.gen = entries[set_q].gen;
  end

  // a set under load reads as not loaded from the cycle after PS_LOAD
  always_comb begin
    mask = '0;
    if (state_q != LD_IDLE) mask[set_q] = 1'b1;
  end

  assign running_entry  = entries[job_set_i];
  assign running_loaded = set_loaded_o[job_set_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= running_entry;
    end
  end

  assign set_loaded_o = loaded_q & ~mask;
  assign cfg_o = cfg_q;
  assign busy_o = (state_q != LD_IDLE);
  assign result_o = result_q;
  assign finish_o = finish_q;

  assign load_valid_o = (state_q == LD_REQUEST);
  assign load_set_o = set_q;
  assign load_desc_o = desc_q;

  assign info_gen_o = entries[info_set_i].gen;
  assign info_sig_bytes_o = entries[info_set_i].sig_bytes;
  assign info_pk_bytes_o = entries[info_set_i].pk_bytes;
  assign corrected_o = corrected_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(SetsStartIdle, start_i |-> !busy_o)
  `CEL_ASSERT(SetsDoneOnlyInBuild, load_done_i |-> (state_q == LD_BUILD))
  `CEL_ASSERT(SetsDeriveIdleOutside, derive_busy |-> (state_q == LD_DERIVE))
  `CEL_ASSERT_HANDSHAKE(SetsLoadHold, load_valid_o, load_ready_i, {load_set_o, load_desc_o}, 1'b0)
  // a job that found its set loaded sees a stable entry to its end
  `CEL_ASSERT(SetsRunningSetStable, (job_active_i && $past(job_active_i) && $stable(job_set_i)
                                    && running_loaded && $past(running_loaded)) |-> $stable
                                    (running_entry))
endmodule
