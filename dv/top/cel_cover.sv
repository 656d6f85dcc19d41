// Functional cover points of the top level, sampled from the ports and the sequencer's job interface.
module cel_cover
  import cel_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    // APB
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic                  pready_i,
    input logic [APB_DATA_W-1:0] prdata_i,
    input logic                  pslverr_i,
    // AXI write address and data
    input logic [  AXI_ID_W-1:0] awid_i,
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic                  wlast_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    // AXI read
    input logic [  AXI_ID_W-1:0] arid_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic                  arvalid_i,
    input logic                  arready_i,
    input logic [  AXI_ID_W-1:0] rid_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  rvalid_i,
    input logic                  rready_i,
    // lifecycle and alarm
    input logic [      LC_W-1:0] lc_state_i,
    input logic                  alarm_i,
    // sequencer: job handshake, abort and commands, for the job phase
    input logic                  job_valid_i,
    input logic                  job_ready_i,
    input job_t                  job_i,
    input logic                  result_valid_i,
    input logic                  result_ready_i,
    input job_result_t           result_i,
    input logic                  unit_abort_i,
    input logic                  arith_valid_i,
    input logic                  arith_ready_i,
    input arith_cmd_t            arith_cmd_i,
    input logic                  sample_valid_i,
    input logic                  sample_ready_i,
    input sample_cmd_t           sample_cmd_i,
    input logic                  mat_valid_i,
    input logic                  mat_ready_i,
    input mat_cmd_t              mat_cmd_i,
    input logic                  tree_valid_i,
    input logic                  tree_ready_i,
    input tree_cmd_t             tree_cmd_i,
    input logic                  key_valid_i,
    input logic                  key_ready_i,
    input key_cmd_t              key_cmd_i,
    input logic                  rd_valid_i,
    input logic                  rd_ready_i,
    input dma_read_cmd_t         rd_cmd_i,
    input logic                  wr_valid_i,
    input logic                  wr_ready_i,
    input dma_write_cmd_t        wr_cmd_i,
    // sequencer: parked presign
    input logic                  presign_valid_i,
    input logic [    SET_W-1:0]  presign_set_i
);

  // ---------------------------------------------------------------------------
  // NAMES
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_START,       // start checks
    PH_EXPAND,      // key and matrix expansion
    PH_ROUNDS,      // seed tree and round loops
    PH_CHALLENGES,  // message digest, chall1 and chall2
    PH_OUTPUT,      // signature or public key writes
    PH_VERIFY       // verify after sign
  } phase_e;

  typedef enum logic [3:0] {
    DISCARD_KEYGEN,
    DISCARD_PRESIGN,
    DISCARD_SIGN,
    DISCARD_CONSUMED,  // SIGN with use presign
    DISCARD_FAULT,
    DISCARD_ABORT,
    DISCARD_ZEROIZE,
    DISCARD_LOAD,
    DISCARD_LIFECYCLE,
    DISCARD_OTHER
  } discard_e;

  localparam int unsigned RING_ENTRIES = 64;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned RECENT = 16;  // cycles an APB or lifecycle event stays the cause of a discard
  localparam int unsigned AFTER_JOB = 64;  // cycles after a result in which an alarm still belongs to the job
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_RING_PROD = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CPL_CONS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_CAUSE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_PS_MODE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_PS_LOAD = 12'h0C0;
  localparam int unsigned ALARM_BITS = 9;

  // ---------------------------------------------------------------------------
  // SAMPLED VALUES
  // ---------------------------------------------------------------------------
  logic [3:0] cv_kind;  // opcode, 7 for any other, 0 when the descriptor read failed
  logic [7:0] cv_status;
  logic cv_variant;
  logic cv_tree;
  logic [1:0] cv_lambda;
  logic [2:0] cv_offset;
  logic [2:0] cv_length;
  logic [3:0] cv_cause;
  phase_e cv_phase;
  logic [2:0] cv_ring_event;
  discard_e cv_discard;

  // job kind x completion status
  covergroup cg_job;
    cp_kind: coverpoint cv_kind {
      bins unreadable = {0};
      bins keygen = {1};
      bins sign = {2};
      bins presign = {3};
      bins verify = {4};
      bins import_pk = {5};
      bins zeroize_slot = {6};
      bins bad_opcode = {7};
    }
    cp_status: coverpoint cv_status {
      bins ok = {0};
      bins invalid = {1};
      bins fault = {2};
      bins aborted = {3};
      bins bus_error = {4};
      bins bad_job = {5};
      bins key_policy = {6};
      bins no_presign = {7};
    }
    kind_x_status: cross cp_kind, cp_status;
  endgroup

  // variant x tree shape x lambda of SIGN and VERIFY jobs that end OK
  covergroup cg_set;
    cp_variant: coverpoint cv_variant {bins rsdp = {0}; bins rsdp_g = {1};}
    cp_tree: coverpoint cv_tree {bins truncated = {0}; bins fast = {1};}
    cp_lambda: coverpoint cv_lambda {bins l128 = {0}; bins l192 = {1}; bins l256 = {2};}
    variant_x_tree_x_lambda: cross cp_variant, cp_tree, cp_lambda;
  endgroup

  // message buffers of SIGN and VERIFY jobs that end OK
  covergroup cg_message;
    cp_offset: coverpoint cv_offset {bins offset[] = {[0 : 7]};}
    cp_length: coverpoint cv_length {bins length[] = {[0 : 7]};}
    offset_x_length: cross cp_offset, cp_length;
  endgroup

  // signature buffers: SIGN OK (sig_bytes written) and VERIFY OK (sig_len read)
  covergroup cg_signature;
    cp_offset: coverpoint cv_offset {bins offset[] = {[0 : 7]};}
    cp_length: coverpoint cv_length {bins length[] = {[0 : 7]};}
    offset_x_length: cross cp_offset, cp_length;
  endgroup

  // ALARM_CAUSE bit x job phase, taken when firmware reads the cause
  covergroup cg_fault;
    cp_cause: coverpoint cv_cause {
      bins keccak = {0};
      bins sram_ded = {1};
      bins illegal_state = {2};
      bins budget = {3};
      bins watchdog = {4};
      bins parity = {5};
      bins lc_change = {6};
      bins lc_invalid = {7};
      bins verify_reject = {8};
    }
    cp_phase: coverpoint cv_phase {
      bins idle = {PH_IDLE};
      bins start_checks = {PH_START};
      bins expand = {PH_EXPAND};
      bins rounds = {PH_ROUNDS};
      bins challenges = {PH_CHALLENGES};
      bins output_writes = {PH_OUTPUT};
      bins verify_after_sign = {PH_VERIFY};
    }
    cause_x_phase: cross cp_cause, cp_phase;
  endgroup

  // job phase of every job that ends ABORTED
  covergroup cg_abort;
    cp_phase: coverpoint cv_phase {
      bins start_checks = {PH_START};
      bins expand = {PH_EXPAND};
      bins rounds = {PH_ROUNDS};
      bins challenges = {PH_CHALLENGES};
      bins output_writes = {PH_OUTPUT};
      bins verify_after_sign = {PH_VERIFY};
    }
  endgroup

  // ring events
  covergroup cg_ring;
    cp_event: coverpoint cv_ring_event {
      bins entry_wrap = {0};  // a completion past the last entry of the ring
      bins index_wrap = {1};  // a completion with the phase bit set
      bins ring_full = {2};  // a doorbell that leaves RING_SIZE jobs without completion
      bins cpl_ring_full = {3};  // RING_SIZE completions written and not consumed
    }
  endgroup

  // presign discard rules
  covergroup cg_presign;
    cp_rule: coverpoint cv_discard {
      bins keygen = {DISCARD_KEYGEN};
      bins presign = {DISCARD_PRESIGN};
      bins sign = {DISCARD_SIGN};
      bins consumed = {DISCARD_CONSUMED};
      bins fault = {DISCARD_FAULT};
      bins aborted = {DISCARD_ABORT};
      bins zeroize_slot = {DISCARD_ZEROIZE};
      bins set_load = {DISCARD_LOAD};
      bins lifecycle = {DISCARD_LIFECYCLE};
    }
  endgroup

  cg_job cg_job_i = new;
  cg_set cg_set_i = new;
  cg_message cg_message_i = new;
  cg_signature cg_signature_i = new;
  cg_fault cg_fault_i = new;
  cg_abort cg_abort_i = new;
  cg_ring cg_ring_i = new;
  cg_presign cg_presign_i = new;

  // ---------------------------------------------------------------------------
  // HARNESS STATE
  // ---------------------------------------------------------------------------
  // firmware's ring and set registers
  logic [AXI_ADDR_W-1:0] base_staged, ring_base;
  logic [6:0] size_staged, ring_size;
  logic [6:0] ring_prod, cpl_cons, cpl_written;
  logic [3:0] mode_staged;
  logic [3:0] set_mode[PARAM_SETS];
  int unsigned since_load[PARAM_SETS];
  int unsigned since_lc;
  logic [LC_W-1:0] lc_last;

  // descriptors as read on the bus, by ring entry
  logic [7:0] desc_op[RING_ENTRIES];
  logic [7:0] desc_flags[RING_ENTRIES];
  logic [7:0] desc_set[RING_ENTRIES];
  logic [2:0] desc_msg_offset[RING_ENTRIES];
  logic [31:0] desc_msg_len[RING_ENTRIES];
  logic [2:0] desc_sig_offset[RING_ENTRIES];
  logic [31:0] desc_sig_len[RING_ENTRIES];
  logic desc_bad[RING_ENTRIES];

  // ID 0 read bursts and write bursts in address order
  logic [AXI_ADDR_W-1:0] ar_addr[$];
  int unsigned r_beat;
  logic aw_is_cpl[$];
  int unsigned w_beat;
  logic [63:0] cpl_word0;

  // job phase
  phase_e phase;
  logic in_job, frozen, abort_written;
  logic [7:0] job_op, job_flags;
  logic [RING_IDX_W-1:0] job_index;
  phase_e final_phase[2**RING_IDX_W];  // phase each job ended in, by ring index
  logic presign_last;

  // alarm
  phase_e last_phase;
  logic last_stopped;  // the last job ended in FAULT or through unit_abort_o
  int unsigned since_end;
  phase_e alarm_phase;
  logic [ALARM_BITS-1:0] alarm_sampled;
  logic alarm_last;

  function automatic logic apb_done();
    return psel_i && penable_i && pready_i && !pslverr_i;
  endfunction

  function automatic logic [5:0] entry_of(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] rel;
    rel = addr - ring_base;
    return 6'(rel[AXI_ADDR_W-1:6] & AXI_ADDR_W'(ring_size - 7'd1));
  endfunction

  // ---------------------------------------------------------------------------
  // PHASE FROM THE SEQUENCER'S COMMANDS
  // ---------------------------------------------------------------------------
  function automatic phase_e next_phase();
    phase_e next;
    next = phase;
    if (phase == PH_VERIFY) begin
      if (wr_valid_i && wr_ready_i && !wr_cmd_i.zero) next = PH_OUTPUT;
    end else if (phase == PH_OUTPUT) begin
      if (mat_valid_i && mat_ready_i && mat_cmd_i.op == MAT_TAG_CLEAR && job_op == OP_SIGN &&
          job_flags[JOB_FLAG_VERIFY_AFTER_SIGN])
        next = PH_VERIFY;
    end else if (wr_valid_i && wr_ready_i && !wr_cmd_i.zero) begin
      next = PH_OUTPUT;
    end else if ((arith_valid_i && arith_ready_i && arith_cmd_i.op inside {AR_COMMIT, AR_RESPONSE,
                 AR_RESPONSE_STORED, AR_VERIFY_ZERO}) ||
                 (tree_valid_i && tree_ready_i && tree_cmd_i.op inside {TR_SEED_LEAVES, TR_ROUND_SEED, TR_LEAF})) begin
      next = PH_ROUNDS;
    end else if ((arith_valid_i && arith_ready_i && arith_cmd_i.op == AR_CHALL1_LOAD) ||
                 (sample_valid_i && sample_ready_i && sample_cmd_i.op inside {SMP_FP_STAR, SMP_CHALL2}) ||
                 (tree_valid_i && tree_ready_i && tree_cmd_i.op inside {TR_EMIT_CHALL1_IN, TR_REF_BUILD}) ||
                 (rd_valid_i && rd_ready_i && rd_cmd_i.dst == RDST_SHAKE)) begin
      next = PH_CHALLENGES;
    end else if ((mat_valid_i && mat_ready_i && mat_cmd_i.op inside {MAT_TAG_CHECK, MAT_EXPAND_V, MAT_EXPAND_W}) ||
                 (key_valid_i && key_ready_i && key_cmd_i.op inside {KEY_SELECT, KEY_READ_SK, KEY_STORE_SK}) ||
                 (arith_valid_i && arith_ready_i && arith_cmd_i.op == AR_KEYGEN_SYN)) begin
      next = PH_EXPAND;
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // SAMPLING
  // ---------------------------------------------------------------------------
  task automatic sample_completion(logic [63:0] word0, logic [31:0] out_bytes);
    logic [6:0] index;
    logic [5:0] entry;
    logic [7:0] op;
    index = word0[46:40];
    entry = 6'(index & (ring_size - 7'd1));
    op = desc_op[entry];
    cv_status = word0[39:32];
    cv_kind = desc_bad[entry] ? 4'd0 : (op >= 8'd1 && op <= 8'd6) ? op[3:0] : 4'd7;
    cg_job_i.sample();

    // sets, messages and signatures of jobs that ended OK
    if (cv_status == ST_OK && cv_kind inside {OP_SIGN, OP_VERIFY} && desc_set[entry] < PARAM_SETS) begin
      {cv_lambda, cv_tree, cv_variant} = set_mode[desc_set[entry][SET_W-1:0]];
      cg_set_i.sample();
      cv_offset = desc_msg_offset[entry];
      cv_length = desc_msg_len[entry][2:0];
      cg_message_i.sample();
      cv_offset = desc_sig_offset[entry];
      cv_length = cv_kind == OP_SIGN ? out_bytes[2:0] : desc_sig_len[entry][2:0];
      cg_signature_i.sample();
    end

    // aborts
    if (cv_status == ST_ABORTED) begin
      cv_phase = final_phase[index];
      cg_abort_i.sample();
    end

    // ring position
    if (index >= ring_size) begin
      cv_ring_event = 3'd0;
      cg_ring_i.sample();
    end
    if (index[6]) begin
      cv_ring_event = 3'd1;
      cg_ring_i.sample();
    end
  endtask

  function automatic discard_e discard_cause();
    for (int s = 0; s < PARAM_SETS; s++) if (since_load[s] < RECENT && SET_W'(s) == presign_set_i) return DISCARD_LOAD;
    if (since_lc < RECENT) return DISCARD_LIFECYCLE;
    if (frozen) return abort_written ? DISCARD_ABORT : DISCARD_FAULT;
    case (job_op)
      OP_KEYGEN: return DISCARD_KEYGEN;
      OP_PRESIGN: return DISCARD_PRESIGN;
      OP_SIGN: return job_flags[JOB_FLAG_USE_PRESIGN] ? DISCARD_CONSUMED : DISCARD_SIGN;
      OP_ZEROIZE_SLOT: return DISCARD_ZEROIZE;
      default: return DISCARD_OTHER;
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_addr.delete();
      aw_is_cpl.delete();
      r_beat <= 0;
      w_beat <= 0;
      phase <= PH_IDLE;
      in_job <= 1'b0;
      frozen <= 1'b0;
      abort_written <= 1'b0;
      presign_last <= 1'b0;
      alarm_last <= 1'b0;
      alarm_sampled <= '0;
      alarm_phase <= PH_IDLE;
      last_phase <= PH_IDLE;
      last_stopped <= 1'b0;
      since_end <= AFTER_JOB;
      ring_prod <= '0;
      cpl_cons <= '0;
      cpl_written <= '0;
      lc_last <= lc_state_i;
      since_lc <= RECENT;
      for (int s = 0; s < PARAM_SETS; s++) begin
        since_load[s] <= RECENT;
        set_mode[s] <= '0;
      end
    end else begin
      // LIFECYCLE
      lc_last <= lc_state_i;
      if (lc_state_i != lc_last) since_lc <= 0;
      else if (since_lc < RECENT) since_lc <= since_lc + 1;
      for (int s = 0; s < PARAM_SETS; s++) if (since_load[s] < RECENT) since_load[s] <= since_load[s] + 1;

      // APB WRITES AND ALARM READS
      if (apb_done() && pwrite_i) begin
        case ({paddr_i[APB_ADDR_W-1:2], 2'b00})
          REG_RING_BASE_LO: base_staged[31:0] <= {pwdata_i[31:6], 6'd0};
          REG_RING_BASE_HI: base_staged[AXI_ADDR_W-1:32] <= pwdata_i[7:0];
          REG_RING_SIZE: size_staged <= pwdata_i[6:0];
          REG_CTRL:
          if (pwdata_i[2]) begin
            ring_base <= base_staged;
            ring_size <= size_staged;
            ring_prod <= '0;
            cpl_cons <= '0;
            cpl_written <= '0;
          end
          REG_RING_PROD: begin
            ring_prod <= pwdata_i[6:0];
            if (7'(pwdata_i[6:0] - cpl_written) == ring_size && ring_size != 0) begin
              cv_ring_event = 3'd2;
              cg_ring_i.sample();
            end
          end
          REG_CPL_CONS: cpl_cons <= pwdata_i[6:0];
          REG_ABORT: if (in_job) abort_written <= 1'b1;
          REG_PS_MODE: mode_staged <= pwdata_i[3:0];
          REG_PS_LOAD: begin
            set_mode[pwdata_i[SET_W-1:0]] <= mode_staged;
            since_load[pwdata_i[SET_W-1:0]] <= 0;
          end
          default: ;
        endcase
      end
      if (apb_done() && !pwrite_i && {paddr_i[APB_ADDR_W-1:2], 2'b00} == REG_ALARM_CAUSE) begin
        for (int b = 0; b < ALARM_BITS; b++)
          if (prdata_i[b] && !alarm_sampled[b]) begin
            cv_cause = 4'(b);
            cv_phase = alarm_phase;
            cg_fault_i.sample();
            alarm_sampled[b] <= 1'b1;
          end
      end
      alarm_last <= alarm_i;
      if (!alarm_i) alarm_sampled <= '0;
      // a job stopped by a fault may raise its cause with its result, so the alarm can rise just after it
      if (alarm_i && !alarm_last)
        alarm_phase <= in_job ? phase :
            (since_end < AFTER_JOB && last_stopped && since_lc >= RECENT) ? last_phase : PH_IDLE;
      if (since_end < AFTER_JOB) since_end <= since_end + 1;

      // DESCRIPTOR READS
      if (arvalid_i && arready_i && arid_i == '0) ar_addr.push_back(araddr_i);
      if (rvalid_i && rready_i && rid_i == '0 && ar_addr.size() != 0) begin
        logic [AXI_ADDR_W-1:0] addr;
        logic [5:0] entry;
        addr  = ar_addr[0] + AXI_ADDR_W'(8 * r_beat);
        entry = entry_of(addr);
        case (addr[5:3])
          3'd0: begin
            desc_op[entry] <= rdata_i[7:0];
            desc_flags[entry] <= rdata_i[15:8];
            desc_set[entry] <= rdata_i[23:16];
            desc_bad[entry] <= rresp_i != 2'b00;
          end
          3'd1: desc_msg_offset[entry] <= rdata_i[2:0];
          3'd2: begin
            desc_msg_len[entry] <= rdata_i[31:0];
            desc_sig_len[entry] <= rdata_i[63:32];
          end
          3'd3: desc_sig_offset[entry] <= rdata_i[2:0];
          default: ;
        endcase
        if (rresp_i != 2'b00) desc_bad[entry] <= 1'b1;
        if (rlast_i) begin
          void'(ar_addr.pop_front());
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end

      // COMPLETION WRITES
      if (awvalid_i && awready_i) aw_is_cpl.push_back(awid_i == '0);
      if (wvalid_i && wready_i && aw_is_cpl.size() != 0) begin
        if (aw_is_cpl[0]) begin
          if (w_beat == 0) cpl_word0 <= wdata_i;
          else if (w_beat == 1) begin
            sample_completion(cpl_word0, wdata_i[31:0]);
            cpl_written <= cpl_written + 7'd1;
            if (7'(cpl_written + 7'd1 - cpl_cons) == ring_size) begin
              cv_ring_event = 3'd3;
              cg_ring_i.sample();
            end
          end
        end
        if (wlast_i) begin
          void'(aw_is_cpl.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // JOB PHASE
      if (job_valid_i && job_ready_i) begin
        in_job <= 1'b1;
        frozen <= 1'b0;
        abort_written <= 1'b0;
        phase <= PH_START;
        job_op <= job_i.opcode;
        job_flags <= job_i.flags;
        job_index <= job_i.ring_idx;
      end else if (in_job && result_valid_i && result_ready_i) begin
        in_job <= 1'b0;
        final_phase[job_index] <= phase;
        last_phase <= phase;
        last_stopped <= frozen || result_i.status == ST_FAULT;
        since_end <= 0;
      end else if (in_job && unit_abort_i) begin
        frozen <= 1'b1;
      end else if (in_job && !frozen) begin
        phase <= next_phase();
      end

      // PRESIGN DISCARDS
      presign_last <= presign_valid_i;
      if (presign_last && !presign_valid_i) begin
        cv_discard = discard_cause();
        cg_presign_i.sample();
      end
    end
  end

endmodule

bind cel_top_tb cel_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pready_i       (pready_o),
    .prdata_i       (prdata_o),
    .pslverr_i      (pslverr_o),
    .awid_i         (m_axi_awid_o),
    .awvalid_i      (m_axi_awvalid_o),
    .awready_i      (m_axi_awready_i),
    .wdata_i        (m_axi_wdata_o),
    .wlast_i        (m_axi_wlast_o),
    .wvalid_i       (m_axi_wvalid_o),
    .wready_i       (m_axi_wready_i),
    .arid_i         (m_axi_arid_o),
    .araddr_i       (m_axi_araddr_o),
    .arvalid_i      (m_axi_arvalid_o),
    .arready_i      (m_axi_arready_i),
    .rid_i          (m_axi_rid_i),
    .rdata_i        (m_axi_rdata_i),
    .rresp_i        (m_axi_rresp_i),
    .rlast_i        (m_axi_rlast_i),
    .rvalid_i       (m_axi_rvalid_i),
    .rready_i       (m_axi_rready_o),
    .lc_state_i     (lc_state_i),
    .alarm_i        (alarm_o),
    .job_valid_i    (u_dut.u_seq.job_valid_i),
    .job_ready_i    (u_dut.u_seq.job_ready_o),
    .job_i          (u_dut.u_seq.job_i),
    .result_valid_i (u_dut.u_seq.result_valid_o),
    .result_ready_i (u_dut.u_seq.result_ready_i),
    .result_i       (u_dut.u_seq.result_o),
    .unit_abort_i   (u_dut.u_seq.unit_abort_o),
    .arith_valid_i  (u_dut.u_seq.arith_cmd_valid_o),
    .arith_ready_i  (u_dut.u_seq.arith_cmd_ready_i),
    .arith_cmd_i    (u_dut.u_seq.arith_cmd_o),
    .sample_valid_i (u_dut.u_seq.sample_cmd_valid_o),
    .sample_ready_i (u_dut.u_seq.sample_cmd_ready_i),
    .sample_cmd_i   (u_dut.u_seq.sample_cmd_o),
    .mat_valid_i    (u_dut.u_seq.mat_cmd_valid_o),
    .mat_ready_i    (u_dut.u_seq.mat_cmd_ready_i),
    .mat_cmd_i      (u_dut.u_seq.mat_cmd_o),
    .tree_valid_i   (u_dut.u_seq.tree_cmd_valid_o),
    .tree_ready_i   (u_dut.u_seq.tree_cmd_ready_i),
    .tree_cmd_i     (u_dut.u_seq.tree_cmd_o),
    .key_valid_i    (u_dut.u_seq.key_cmd_valid_o),
    .key_ready_i    (u_dut.u_seq.key_cmd_ready_i),
    .key_cmd_i      (u_dut.u_seq.key_cmd_o),
    .rd_valid_i     (u_dut.u_seq.rd_cmd_valid_o),
    .rd_ready_i     (u_dut.u_seq.rd_cmd_ready_i),
    .rd_cmd_i       (u_dut.u_seq.rd_cmd_o),
    .wr_valid_i     (u_dut.u_seq.wr_cmd_valid_o),
    .wr_ready_i     (u_dut.u_seq.wr_cmd_ready_i),
    .wr_cmd_i       (u_dut.u_seq.wr_cmd_o),
    .presign_valid_i(u_dut.u_seq.presign_valid_o),
    .presign_set_i  (u_dut.u_seq.presign_set_o)
);
