// APB register file, descriptor table, entropy buffer, alarm and counters.
module cel_csr
  import cel_pkg::*;
  import cel_csr_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned KECCAK_ROUNDS = KECCAK_ROUNDS_DEFAULT,
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT,
    parameter int unsigned DESC_PREFETCH = DESC_PREFETCH_DEFAULT,
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // APB4 subordinate
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic       [ APB_ADDR_W-1:0] paddr_i,
    input  logic       [ APB_DATA_W-1:0] pwdata_i,
    input  logic       [            3:0] pstrb_i,
    input  logic       [            2:0] pprot_i,
    output logic                         pready_o,
    output logic       [ APB_DATA_W-1:0] prdata_o,
    output logic                         pslverr_o,
    // TRNG words
    input  logic                         entropy_valid_i,
    output logic                         entropy_ready_o,
    input  logic       [           31:0] entropy_data_i,
    input  logic       [       LC_W-1:0] lc_state_i,
    output logic                         irq_o,
    output logic                         alarm_o,
    // parameter set of the running job
    input  logic       [      SET_W-1:0] job_set_i,
    input  logic                         job_active_i,
    output set_cfg_t                     cfg_o,
    output logic       [ PARAM_SETS-1:0] set_loaded_o,
    // descriptor load towards cel_arith
    output logic                         load_valid_o,
    input  logic                         load_ready_i,
    output logic       [      SET_W-1:0] load_set_o,
    output set_desc_t                    load_desc_o,
    input  logic                         load_done_i,
    input  logic                         load_ok_i,
    // random and test bytes for seeds and salt
    input  logic                         rng_req_valid_i,
    output logic                         rng_req_ready_o,
    input  rng_req_t                     rng_req_i,
    output logic                         rng_keys_valid_o,
    input  logic                         rng_keys_ready_i,
    output bs_beat_t                     rng_keys_o,
    output logic                         rng_tree_valid_o,
    input  logic                         rng_tree_ready_i,
    output bs_beat_t                     rng_tree_o,
    // ring registers towards cel_jobq
    output logic                         ring_enable_o,
    output logic                         ring_reset_o,
    output logic       [ AXI_ADDR_W-1:0] ring_base_o,
    output logic       [            6:0] ring_size_o,
    output logic       [ RING_IDX_W-1:0] ring_prod_o,
    output logic       [ AXI_ADDR_W-1:0] cpl_base_o,
    output logic       [ RING_IDX_W-1:0] cpl_cons_o,
    output logic                         abort_valid_o,
    output logic       [ RING_IDX_W-1:0] abort_idx_o,
    output logic       [            7:0] coal_count_o,
    output logic       [           15:0] coal_timer_o,
    input  logic       [ RING_IDX_W-1:0] ring_cons_i,
    input  logic       [ RING_IDX_W-1:0] cpl_prod_i,
    input  logic                         cpl_irq_i,
    input  logic                         error_irq_i,
    input  logic                         ring_stopped_i,
    // bus stall and the bursts it abandoned
    input  logic                         bus_stall_i,
    input  logic                         abandoned_i,
    output logic       [    BOUND_W-1:0] bus_bound_o,
    // no TRNG word for ENT_BOUND cycles while a job waits for one
    output logic                         rng_starved_o,
    output logic                         rng_fault_o,
    // status from the units
    input  logic                         engine_idle_i,
    input  logic                         sweep_done_i,
    input  fault_t                       fault_i,
    input  logic                         fault_valid_i,
    input  logic                         shake_busy_i,
    // one pulse per corrected word, any number in a cycle
    input  logic       [SEC_SOURCES-1:0] sec_i,
    // a key slot check failed outside a job
    input  logic                         slot_fault_i,
    // lifecycle change or key slot fault outside a job
    output logic                         lc_change_o,
    output logic                         zeroize_all_o,
    output logic                         quiesce_o,
    output logic                         test_mode_o,
    // key slots and the parked presign for SLOT_* and PRESIGN
    input  slot_info_t [  KEY_SLOTS-1:0] slot_info_i,
    input  logic                         presign_valid_i,
    input  logic       [     SLOT_W-1:0] presign_slot_i,
    input  logic       [      SET_W-1:0] presign_set_i
);
  `include "cel_assert.svh"

  localparam logic [31:0] HWCFG_VALUE = {
    9'b0, 2'(PATHS), 3'(PARAM_SETS), 4'(DESC_PREFETCH), 6'(KEY_SLOTS), 3'(KECCAK_ROUNDS), 5'(LANES)
  };

  // wait bounds
  logic [BOUND_W-1:0] ent_bound;
  logic               bus_bound_corrected;
  logic               ent_bound_corrected;

  // ---------------------------------------------------------------------------
  // APB FRONT END
  // ---------------------------------------------------------------------------
  // The setup phase is captured into flops and decoded in the access phase,
  // so the ports reach nothing but the capture enable. The response is
  // registered, so every access takes one wait state. An access phase whose
  // setup fell in reset is captured as well and answered a cycle later.
  logic live_q;
  logic req_valid_q;
  apb_req_t req_q;
  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;

  logic capture;
  logic access;
  logic [REG_IDX_W-1:0] index;
  logic [31:0] wdata;
  logic mapped;
  logic [31:0] rdata;
  logic error;
  logic wr;  // a write that takes effect

  assign capture = psel_i && !req_valid_q && !pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      req_valid_q <= capture;
      if (capture) begin
        req_q.write <= pwrite_i;
        req_q.index <= paddr_i[APB_ADDR_W-1:2];
        req_q.wdata <= pwdata_i;
        req_q.strb  <= pstrb_i;
      end
    end
  end

  assign access = req_valid_q;
  assign index  = req_q.index;
  assign wdata  = req_q.wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      live_q <= 1'b1;
      pready_q <= access;
      pslverr_q <= access && error;
      if (access) prdata_q <= (req_q.write || error) ? '0 : rdata;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // ---------------------------------------------------------------------------
  // REGISTER STATE
  // ---------------------------------------------------------------------------
  ctrl_t ctrl_q;
  logic ring_reset_q;
  logic [31:6] ring_base_lo_q;
  logic [7:0] ring_base_hi_q;
  logic [6:0] ring_size_q;
  logic [RING_IDX_W-1:0] ring_prod_q;
  logic [31:4] cpl_base_lo_q;
  logic [7:0] cpl_base_hi_q;
  logic [RING_IDX_W-1:0] cpl_cons_q;
  logic abort_valid_q;
  logic [RING_IDX_W-1:0] abort_idx_q;
  irq_t irq_status_q;
  irq_t irq_enable_q;
  logic [7:0] coal_count_q;
  logic [15:0] coal_timer_q;
  logic count_enable;
  logic [63:0] cycles;
  logic [63:0] shake_busy;
  logic [31:0] sec_count;
  alarm_cause_t alarm_cause_q;
  set_desc_t stage_q;
  logic [SET_W-1:0] ps_sel_q;
  logic [SLOT_W-1:0] slot_sel_q;

  logic [LC_W-1:0] lc_q;
  lc_class_e lc_class_q;
  lc_class_e lc_class_in;
  logic lc_event;
  logic lc_boot_invalid;
  logic lc_test;
  logic lc_change_q;
  logic zeroize_q;

  logic job_active_q;
  logic test_source_q;
  logic rng_flush;

  logic sets_busy;
  load_result_e sets_result;
  logic sets_finish;
  logic [GEN_W-1:0] info_gen;
  logic [LEN_W-1:0] info_sig_bytes;
  logic [15:0] info_pk_bytes;
  logic load_start;

  logic test_page;
  logic salt_page;
  logic test_write;

  assign test_page = (index[REG_IDX_W-1:4] == REG_TEST_SEED_PAGE) ||
                     (index[REG_IDX_W-1:4] == REG_TEST_SALT_PAGE);
  assign salt_page = (index[REG_IDX_W-1:4] == REG_TEST_SALT_PAGE);

  // ---------------------------------------------------------------------------
  // SLOT VIEW
  // ---------------------------------------------------------------------------
  logic [31:0] slot_valid;
  logic [31:0] slot_word;

  always_comb begin
    slot_valid = '0;
    for (int unsigned s = 0; s < KEY_SLOTS; s++) slot_valid[s] = slot_info_i[s].valid;
  end

  always_comb begin
    slot_info_t info;
    info = '0;
    if (32'(slot_sel_q) < KEY_SLOTS) info = slot_info_i[slot_sel_q];
    slot_word = {16'b0, info.gen, 2'b0, info.set, 1'b0, info.policy, info.valid};
  end

  // ---------------------------------------------------------------------------
  // READ MUX AND ERRORS
  // ---------------------------------------------------------------------------
  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    unique case (index)
      REG_ID: rdata = ID_VALUE;
      REG_HWCFG: rdata = HWCFG_VALUE;
      REG_CTRL: rdata = {28'b0, ctrl_q.test_seeds, 1'b0, ctrl_q.quiesce, ctrl_q.ring_en};
      REG_STATUS:
      rdata = {
        25'b0, abandoned_i, sets_busy, lc_test, job_active_i, ring_stopped_i, sweep_done_i, engine_idle_i
      };
      REG_RING_BASE_LO: rdata = {ring_base_lo_q, 6'b0};
      REG_RING_BASE_HI: rdata = {24'b0, ring_base_hi_q};
      REG_RING_SIZE: rdata = {25'b0, ring_size_q};
      REG_RING_PROD: rdata = {25'b0, ring_prod_q};
      REG_RING_CONS: rdata = {25'b0, ring_cons_i};
      REG_CPL_BASE_LO: rdata = {cpl_base_lo_q, 4'b0};
      REG_CPL_BASE_HI: rdata = {24'b0, cpl_base_hi_q};
      REG_CPL_PROD: rdata = {25'b0, cpl_prod_i};
      REG_CPL_CONS: rdata = {25'b0, cpl_cons_q};
      REG_ABORT: rdata = '0;
      // the running job is the last one started
      REG_RUNNING: rdata = {job_active_i, 24'b0, job_active_i ? ring_cons_i - 7'd1 : 7'd0};
      REG_IRQ_STATUS: rdata = {28'b0, irq_status_q};
      REG_IRQ_ENABLE: rdata = {28'b0, irq_enable_q};
      REG_COAL_COUNT: rdata = {24'b0, coal_count_q};
      REG_COAL_TIMER: rdata = {16'b0, coal_timer_q};
      REG_ALARM_CAUSE: rdata = 32'(alarm_cause_q);
      REG_LC_STATE: rdata = {24'b0, lc_q};
      REG_CORR_COUNT: rdata = sec_count;
      REG_CYCLES_LO: rdata = cycles[31:0];
      REG_CYCLES_HI: rdata = cycles[63:32];
      REG_SHAKE_BUSY_LO: rdata = shake_busy[31:0];
      REG_SHAKE_BUSY_HI: rdata = shake_busy[63:32];
      REG_CNT_CTRL: rdata = {31'b0, count_enable};
      REG_BUS_BOUND: rdata = 32'(bus_bound_o);
      REG_ENT_BOUND: rdata = 32'(ent_bound);
      REG_PS_MODE: rdata = {28'b0, stage_q.lambda, stage_q.tree, stage_q.variant};
      REG_PS_P: rdata = {22'b0, stage_q.p};
      REG_PS_Z: rdata = {22'b0, stage_q.z};
      REG_PS_G: rdata = {22'b0, stage_q.g};
      REG_PS_N: rdata = {23'b0, stage_q.n};
      REG_PS_K: rdata = {23'b0, stage_q.k};
      REG_PS_M: rdata = {23'b0, stage_q.m};
      REG_PS_T: rdata = {21'b0, stage_q.t};
      REG_PS_W: rdata = {21'b0, stage_q.w};
      REG_PS_BUDGET_V: rdata = {16'b0, stage_q.budget.mat_v};
      REG_PS_BUDGET_W: rdata = {16'b0, stage_q.budget.mat_w};
      REG_PS_BUDGET_E: rdata = {16'b0, stage_q.budget.err};
      REG_PS_BUDGET_EROUND: rdata = {16'b0, stage_q.budget.err_round};
      REG_PS_BUDGET_UROUND: rdata = {16'b0, stage_q.budget.u_round};
      REG_PS_BUDGET_C1: rdata = {16'b0, stage_q.budget.chall1};
      REG_PS_BUDGET_C2: rdata = {16'b0, stage_q.budget.chall2};
      REG_PS_LOAD: rdata = '0;
      REG_PS_STATUS: rdata = {12'b0, set_loaded_o, 4'b0, sets_result, 7'b0, sets_busy};
      REG_PS_SEL: rdata = {30'b0, ps_sel_q};
      REG_PS_GEN: rdata = {24'b0, info_gen};
      REG_PS_SIG_BYTES: rdata = info_sig_bytes;
      REG_PS_PK_BYTES: rdata = {16'b0, info_pk_bytes};
      REG_SLOT_VALID: rdata = slot_valid;
      REG_SLOT_SEL: rdata = {27'b0, slot_sel_q};
      REG_SLOT_INFO: rdata = slot_word;
      REG_PRESIGN: rdata = {24'b0, presign_set_i, presign_slot_i, presign_valid_i};
      default: begin
        mapped = test_page;
        rdata  = '0;
      end
    endcase
  end

  always_comb begin
    error = !mapped;
    if (req_q.write && req_q.strb != 4'hF) error = 1'b1;
    if (req_q.write && test_page && !lc_test) error = 1'b1;
    if (req_q.write && index == REG_PS_LOAD && sets_busy) error = 1'b1;
  end

  assign wr = access && req_q.write && !error;
  assign load_start = wr && (index == REG_PS_LOAD);
  assign test_write = wr && test_page;

  // ---------------------------------------------------------------------------
  // CONTROL AND RING REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      ring_reset_q <= 1'b0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= '0;
      ring_prod_q <= '0;
      cpl_base_lo_q <= '0;
      cpl_base_hi_q <= '0;
      cpl_cons_q <= '0;
      abort_valid_q <= 1'b0;
      abort_idx_q <= '0;
      irq_enable_q <= '0;
      coal_count_q <= '0;
      coal_timer_q <= '0;
      ps_sel_q <= '0;
      slot_sel_q <= '0;
    end else begin
      ring_reset_q  <= wr && (index == REG_CTRL) && wdata[2];
      abort_valid_q <= wr && (index == REG_ABORT);
      if (wr) begin
        unique case (index)
          REG_CTRL: begin
            ctrl_q.ring_en <= wdata[0];
            ctrl_q.quiesce <= wdata[1];
            ctrl_q.test_seeds <= wdata[3];
          end
          REG_RING_BASE_LO: ring_base_lo_q <= wdata[31:6];
          REG_RING_BASE_HI: ring_base_hi_q <= wdata[7:0];
          REG_RING_SIZE: ring_size_q <= wdata[6:0];
          REG_RING_PROD: ring_prod_q <= wdata[RING_IDX_W-1:0];
          REG_CPL_BASE_LO: cpl_base_lo_q <= wdata[31:4];
          REG_CPL_BASE_HI: cpl_base_hi_q <= wdata[7:0];
          REG_CPL_CONS: cpl_cons_q <= wdata[RING_IDX_W-1:0];
          REG_ABORT: abort_idx_q <= wdata[RING_IDX_W-1:0];
          REG_IRQ_ENABLE: irq_enable_q <= wdata[3:0];
          REG_COAL_COUNT: coal_count_q <= wdata[7:0];
          REG_COAL_TIMER: coal_timer_q <= wdata[15:0];
          REG_PS_SEL: ps_sel_q <= wdata[SET_W-1:0];
          REG_SLOT_SEL: slot_sel_q <= wdata[SLOT_W-1:0];
          default: ;
        endcase
      end
    end
  end

  assign ring_enable_o = ctrl_q.ring_en;
  assign quiesce_o = ctrl_q.quiesce;
  assign ring_reset_o = ring_reset_q;
  assign ring_base_o = {ring_base_hi_q, ring_base_lo_q, 6'b0};
  assign ring_size_o = ring_size_q;
  assign ring_prod_o = ring_prod_q;
  assign cpl_base_o = {cpl_base_hi_q, cpl_base_lo_q, 4'b0};
  assign cpl_cons_o = cpl_cons_q;
  assign abort_valid_o = abort_valid_q;
  assign abort_idx_o = abort_idx_q;
  assign coal_count_o = coal_count_q;
  assign coal_timer_o = coal_timer_q;

  // ---------------------------------------------------------------------------
  // STAGED PARAMETER SET
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (wr) begin
      unique case (index)
        REG_PS_MODE: begin
          stage_q.variant <= variant_e'(wdata[0]);
          stage_q.tree <= tree_shape_e'(wdata[1]);
          stage_q.lambda <= lambda_e'(wdata[3:2]);
        end
        REG_PS_P: stage_q.p <= wdata[ELEM_W-1:0];
        REG_PS_Z: stage_q.z <= wdata[ELEM_W-1:0];
        REG_PS_G: stage_q.g <= wdata[ELEM_W-1:0];
        REG_PS_N: stage_q.n <= wdata[N_W-1:0];
        REG_PS_K: stage_q.k <= wdata[N_W-1:0];
        REG_PS_M: stage_q.m <= wdata[N_W-1:0];
        REG_PS_T: stage_q.t <= wdata[T_W-1:0];
        REG_PS_W: stage_q.w <= wdata[T_W-1:0];
        REG_PS_BUDGET_V: stage_q.budget.mat_v <= wdata[BUDGET_W-1:0];
        REG_PS_BUDGET_W: stage_q.budget.mat_w <= wdata[BUDGET_W-1:0];
        REG_PS_BUDGET_E: stage_q.budget.err <= wdata[BUDGET_W-1:0];
        REG_PS_BUDGET_EROUND: stage_q.budget.err_round <= wdata[BUDGET_W-1:0];
        REG_PS_BUDGET_UROUND: stage_q.budget.u_round <= wdata[BUDGET_W-1:0];
        REG_PS_BUDGET_C1: stage_q.budget.chall1 <= wdata[BUDGET_W-1:0];
        REG_PS_BUDGET_C2: stage_q.budget.chall2 <= wdata[BUDGET_W-1:0];
        default: ;
      endcase
    end
  end

  logic sets_corrected;

  cel_csr_sets u_sets (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_i         (stage_q),
      .start_i         (load_start),
      .start_set_i     (wdata[SET_W-1:0]),
      .busy_o          (sets_busy),
      .result_o        (sets_result),
      .finish_o        (sets_finish),
      .sweep_done_i    (sweep_done_i),
      .job_active_i    (job_active_i),
      .job_set_i       (job_set_i),
      .cfg_o           (cfg_o),
      .set_loaded_o    (set_loaded_o),
      .load_valid_o    (load_valid_o),
      .load_ready_i    (load_ready_i),
      .load_set_o      (load_set_o),
      .load_desc_o     (load_desc_o),
      .load_done_i     (load_done_i),
      .load_ok_i       (load_ok_i),
      .info_set_i      (ps_sel_q),
      .info_gen_o      (info_gen),
      .info_sig_bytes_o(info_sig_bytes),
      .info_pk_bytes_o (info_pk_bytes),
      .corrected_o     (sets_corrected)
  );

  // ---------------------------------------------------------------------------
  // LIFECYCLE
  // ---------------------------------------------------------------------------
  // lc_state_i is registered before its decode. The first value seen after
  // reset is taken as the starting state: reset has already emptied the
  // slots, so only an invalid value raises the alarm.
  logic lc_live_q;  // lc_class_q holds a sampled value

  always_comb begin
    if (lc_q == LC_TEST) lc_class_in = LC_CLASS_TEST;
    else if (lc_q == LC_PROD) lc_class_in = LC_CLASS_PROD;
    else lc_class_in = LC_CLASS_INVALID;
  end

  assign lc_test = (lc_class_in == LC_CLASS_TEST);
  assign lc_event = lc_live_q && (lc_class_in != lc_class_q);
  assign lc_boot_invalid = live_q && !lc_live_q && (lc_class_in == LC_CLASS_INVALID);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_q <= LC_PROD;
      lc_live_q <= 1'b0;
      lc_class_q <= LC_CLASS_PROD;
      lc_change_q <= 1'b0;
      zeroize_q <= 1'b0;
    end else begin
      lc_q <= lc_state_i;
      lc_live_q <= live_q;
      lc_class_q <= lc_class_in;
      lc_change_q <= lc_event;
      zeroize_q <= lc_event || slot_fault_i;
    end
  end

  assign lc_change_o   = lc_change_q;
  assign zeroize_all_o = zeroize_q;

  // ---------------------------------------------------------------------------
  // SEED SOURCE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q  <= 1'b0;
      test_source_q <= 1'b0;
    end else begin
      job_active_q <= job_active_i;
      if (job_active_i && !job_active_q) test_source_q <= ctrl_q.test_seeds && lc_test;
    end
  end

  // leaving TEST drops the test source at once, the job is aborted anyway
  assign test_mode_o = test_source_q && lc_test;

  // no request is taken before the source of its job is latched
  assign rng_flush   = !(job_active_i && job_active_q);

  cel_csr_entropy u_entropy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_data_i (entropy_data_i),
      .test_write_i   (test_write),
      .test_salt_i    (salt_page),
      .test_index_i   (index[TEST_WORD_W-1:0]),
      .test_data_i    (wdata),
      .test_clear_i   (lc_event),
      .test_mode_i    (test_mode_o),
      .flush_i        (rng_flush),
      .req_valid_i    (rng_req_valid_i),
      .req_ready_o    (rng_req_ready_o),
      .req_i          (rng_req_i),
      .keys_valid_o   (rng_keys_valid_o),
      .keys_ready_i   (rng_keys_ready_i),
      .keys_o         (rng_keys_o),
      .tree_valid_o   (rng_tree_valid_o),
      .tree_ready_i   (rng_tree_ready_i),
      .tree_o         (rng_tree_o),
      .bound_i        (ent_bound),
      .starved_o      (rng_starved_o),
      .fault_o        (rng_fault_o)
  );

  // ---------------------------------------------------------------------------
  // WAIT BOUNDS
  // ---------------------------------------------------------------------------

  cel_csr_bound u_bus_bound (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (wr && (index == REG_BUS_BOUND)),
      .wdata_i    (wdata[BOUND_W-1:0]),
      .bound_o    (bus_bound_o),
      .corrected_o(bus_bound_corrected)
  );

  cel_csr_bound u_ent_bound (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (wr && (index == REG_ENT_BOUND)),
      .wdata_i    (wdata[BOUND_W-1:0]),
      .bound_o    (ent_bound),
      .corrected_o(ent_bound_corrected)
  );

  // ---------------------------------------------------------------------------
  // ALARM AND INTERRUPTS
  // ---------------------------------------------------------------------------
  alarm_cause_t cause_set;
  logic bus_stall_q;
  irq_t irq_set;
  alarm_cause_t alarm_clear;
  logic [3:0] irq_clear;

  always_comb begin
    cause_set = '0;
    if (fault_valid_i) begin
      cause_set.keccak = fault_i.keccak_mismatch;
      cause_set.sram_ded = fault_i.sram_ded;
      cause_set.illegal_state = fault_i.illegal_state;
      cause_set.budget = fault_i.budget;
      cause_set.watchdog = fault_i.watchdog;
      cause_set.parity = fault_i.parity;
      cause_set.lc_change = fault_i.lc_change;
      cause_set.verify_reject = fault_i.verify_reject;
    end
    if (lc_event) cause_set.lc_change = 1'b1;
    if (bus_stall_i && !bus_stall_q) cause_set.bus_stall = 1'b1;
    if ((lc_event || lc_boot_invalid) && lc_class_in == LC_CLASS_INVALID) begin
      cause_set.lc_invalid = 1'b1;
    end

    irq_set = '0;
    irq_set.cpl = cpl_irq_i;
    irq_set.ring_error = error_irq_i;
    irq_set.alarm = (cause_set != '0);
    irq_set.load_done = sets_finish;
  end

  assign alarm_clear = (wr && index == REG_ALARM_CAUSE) ? wdata[$bits(alarm_cause_t)-1:0] : '0;
  assign irq_clear   = (wr && index == REG_IRQ_STATUS) ? wdata[3:0] : 4'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_stall_q   <= 1'b0;
      alarm_cause_q <= '0;
      irq_status_q  <= '0;
    end else begin
      bus_stall_q   <= bus_stall_i;
      alarm_cause_q <= (alarm_cause_q & ~alarm_clear) | cause_set;
      irq_status_q  <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign alarm_o = (alarm_cause_q != '0);
  assign irq_o   = ((irq_status_q & irq_enable_q) != '0);

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  cel_csr_count u_count (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_write_i(wr && (index == REG_CNT_CTRL)),
      .enable_i      (wdata[0]),
      .clear_i       (wr && (index == REG_CNT_CTRL) && wdata[1]),
      .sec_write_i   (wr && (index == REG_CORR_COUNT)),
      .shake_busy_i  (shake_busy_i),
      .sec_i         ({bus_bound_corrected || ent_bound_corrected, sets_corrected, sec_i}),
      .enable_o      (count_enable),
      .cycles_o      (cycles),
      .shake_busy_o  (shake_busy),
      .sec_count_o   (sec_count)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `CEL_ASSERT(ApbSetupThenAccess, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `CEL_ASSERT(ApbAccessAfterSetup, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `CEL_ASSERT(ApbAccessHeld, (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable
                             (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable
                             (pstrb_i)))
  `CEL_ASSERT(ApbReadyOneCycle, pready_o |=> !pready_o)
  `CEL_ASSERT(ApbCaptureInSetup, (capture && live_q) |-> !penable_i)
  `CEL_ASSERT(ApbDecodeInAccess, req_valid_q |-> (psel_i && penable_i && !pready_o))
  `CEL_ASSERT(ApbRequestHeld, req_valid_q |-> (req_q == apb_req_t
                              '{write: pwrite_i, index: paddr_i[APB_ADDR_W-1:2],
                              wdata: pwdata_i, strb: pstrb_i}))
  `CEL_ASSERT(ApbReadyInAccess, pready_o |-> (psel_i && penable_i))
  `CEL_ASSERT(ApbErrorWithReady, pslverr_o |-> pready_o)
  `CEL_ASSERT(ResetNoReadyFirstCycle, !live_q |-> (!pready_o && !entropy_ready_o))
  `CEL_ASSERT(RngOnlyInJob, rng_req_valid_i |-> (job_active_i && job_active_q))
  `CEL_ASSERT(LoadStartOnlyIdle, load_start |-> !sets_busy)
  `CEL_ASSERT(ZeroizeOnLcChange, lc_change_o |-> zeroize_all_o)
  `CEL_ASSERT(AlarmFollowsCause, $rose(alarm_o) |-> irq_status_q.alarm)
  `CEL_ASSERT_KNOWN(KnownApbOut, {pready_o, pslverr_o})
  `CEL_ASSERT_KNOWN(KnownIrq, {irq_o, alarm_o, lc_change_o, zeroize_all_o})

`ifndef SYNTHESIS
  // checked without the reset disable, from the second clock edge in reset
  ApbNotReadyInReset :
  assert property (@(posedge clk_i) (!rst_ni && $past(!rst_ni)) |-> !pready_o)
  else $error("%m: pready_o high in reset");
`endif
endmodule
