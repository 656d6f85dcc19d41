// Job ring fetch and prefetch, in-order completion ring and interrupt coalescing.
module cel_jobq
  import cel_pkg::*;
#(
    parameter int unsigned DESC_PREFETCH = DESC_PREFETCH_DEFAULT
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // ring registers from cel_csr
    input  logic                            enable_i,
    input  logic                            ring_reset_i,
    input  logic           [AXI_ADDR_W-1:0] ring_base_i,
    input  logic           [           6:0] ring_size_i,
    input  logic           [RING_IDX_W-1:0] ring_prod_i,
    input  logic           [AXI_ADDR_W-1:0] cpl_base_i,
    input  logic           [RING_IDX_W-1:0] cpl_cons_i,
    input  logic                            abort_valid_i,
    input  logic           [RING_IDX_W-1:0] abort_idx_i,
    input  logic           [           7:0] coal_count_i,
    input  logic           [          15:0] coal_timer_i,
    output logic           [RING_IDX_W-1:0] ring_cons_o,
    output logic           [RING_IDX_W-1:0] cpl_prod_o,
    output logic                            cpl_irq_o,
    output logic                            error_irq_o,
    output logic                            stopped_o,
    output logic                            idle_o,
    // descriptor reads
    output logic                            desc_cmd_valid_o,
    input  logic                            desc_cmd_ready_i,
    output dma_read_cmd_t                   desc_cmd_o,
    input  logic                            desc_valid_i,
    output logic                            desc_ready_o,
    input  bs_beat_t                        desc_i,
    input  logic                            desc_done_i,
    input  logic                            desc_error_i,
    // completion writes
    output logic                            cpl_cmd_valid_o,
    input  logic                            cpl_cmd_ready_i,
    output dma_write_cmd_t                  cpl_cmd_o,
    output logic                            cpl_valid_o,
    input  logic                            cpl_ready_i,
    output bs_beat_t                        cpl_o,
    input  logic                            cpl_done_i,
    input  logic                            cpl_error_i,
    input  logic                            wr_idle_i,
    // an R beat or B response that no data command took
    input  logic                            bus_error_i,
    // the job taken by cel_seq is to end with BUS_ERROR
    output logic                            job_bus_error_o,
    // jobs to cel_seq
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output job_t                            job_o,
    output logic                            abort_o,
    input  logic                            result_valid_i,
    output logic                            result_ready_o,
    input  job_result_t                     result_i,
    // a check of the held job or of the ring pointers failed
    output logic                            fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned CPL_OUT_W = 4;
  // cycles from the completion command to its first beat
  localparam logic [1:0] CPL_SETTLE = 2'd3;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_OFFER,
    JOB_RUN,
    JOB_CPL_WAIT,
    JOB_CPL_SEND
  } job_state_e;

  // RING CONFIGURATION
  logic [AXI_ADDR_W-1:6] ring_base_q;
  logic [AXI_ADDR_W-1:4] cpl_base;
  logic [           5:0] ring_mask;
  logic [           5:0] size_mask;
  logic                  cpl_base_error;
  logic                  ring_mask_error;

  // RING_SIZE other than a power of two from 2 to 64 acts as the largest
  // legal size below it
  always_comb begin
    size_mask = 6'd1;
    for (int unsigned b = 2; b < 7; b++) begin
      if (ring_size_i[b]) size_mask = 6'((1 << b) - 1);
    end
    if (ring_size_i[6]) size_mask = 6'd63;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
    end else if (ring_reset_i) begin
      ring_base_q <= ring_base_i[AXI_ADDR_W-1:6];
    end
  end

  // The completion address is built from these, so they are kept as checked
  // copy pairs.
  cel_jobq_hold #(
      .WIDTH(AXI_ADDR_W - 4)
  ) u_cpl_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (ring_reset_i),
      .d_i    (cpl_base_i[AXI_ADDR_W-1:4]),
      .q_o    (cpl_base),
      .error_o(cpl_base_error)
  );

  cel_jobq_hold #(
      .WIDTH(6),
      .RESET(6'd1)
  ) u_ring_mask (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (ring_reset_i),
      .d_i    (size_mask),
      .q_o    (ring_mask),
      .error_o(ring_mask_error)
  );

  // PREFETCH
  logic                  head_valid;
  logic                  head_pop;
  job_t                  head_job;
  logic                  head_bad_addr;
  logic                  head_bus_error;
  logic                  fetch_idle;
  logic                  stopped_q;
  logic [RING_IDX_W-1:0] cons;

  cel_jobq_fetch #(
      .DESC_PREFETCH(DESC_PREFETCH)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .stopped_i       (stopped_q),
      .ring_reset_i    (ring_reset_i),
      .ring_base_i     (ring_base_q),
      .ring_mask_i     (ring_mask),
      .ring_prod_i     (ring_prod_i),
      .cons_i          (cons),
      .head_pop_i      (head_pop),
      .head_valid_o    (head_valid),
      .head_job_o      (head_job),
      .head_bad_addr_o (head_bad_addr),
      .head_bus_error_o(head_bus_error),
      .desc_cmd_valid_o(desc_cmd_valid_o),
      .desc_cmd_ready_i(desc_cmd_ready_i),
      .desc_cmd_o      (desc_cmd_o),
      .desc_valid_i    (desc_valid_i),
      .desc_ready_o    (desc_ready_o),
      .desc_i          (desc_i),
      .desc_done_i     (desc_done_i),
      .desc_error_i    (desc_error_i),
      .idle_o          (fetch_idle)
  );

  // JOB HAND-OVER AND COMPLETION
  job_state_e                   state_q;
  logic                         stale_q;
  logic        [RING_IDX_W-1:0] run_idx;
  logic                         cmd_sent_q;
  logic        [           1:0] beats_sent_q;
  logic        [           1:0] settle_q;
  logic        [RING_IDX_W-1:0] cpl_issued_q;
  logic        [RING_IDX_W-1:0] cpl_prod;
  logic        [ CPL_OUT_W-1:0] cpl_out_q;
  logic        [ CPL_OUT_W-1:0] cpl_out_d;
  logic        [ CPL_OUT_W-1:0] cpl_stale_q;
  logic                         entry_free;
  logic                         can_start;
  logic                         job_take;
  logic                         result_take;
  logic                         cmd_take;
  logic                         beat_take;
  logic                         first_beat_take;
  logic                         issued;
  logic                         cpl_ok;
  logic                         job_running;
  logic                         job_stray;
  logic                         job_bus_error;
  logic                         job_taken_q;  // cel_seq took the job that runs
  logic                         keep_status;
  logic                         stray_ends_job;
  job_status_e                  cpl_status;
  logic        [     LEN_W-1:0] cpl_out_bytes;
  logic        [          31:0] cpl_tag;
  logic                         cons_error;
  logic                         run_idx_error;
  logic                         cpl_prod_error;

  // fields of the record and their checks, kept apart in synthesis
  (* keep *)
  logic        [          31:0] tag_q;
  (* keep *)
  logic                         tag_parity_q;
  (* keep *)
  job_status_e                  status_q;
  (* keep *)
  logic                         status_parity_q;
  (* keep *)
  logic        [     LEN_W-1:0] out_bytes_q;
  (* keep *)
  logic                         out_bytes_parity_q;
  (* keep *)
  logic                         job_bus_error_q;
  (* keep *)
  logic                         job_bus_error_copy_q;

  assign entry_free = ((cons - cpl_cons_i) <= RING_IDX_W'(ring_mask));
  assign can_start = (state_q == JOB_IDLE) && head_valid && enable_i && !stopped_q &&
      entry_free && !ring_reset_i;
  assign head_pop = can_start;
  assign job_valid_o = (state_q == JOB_OFFER);
  assign job_take = job_valid_o && job_ready_i;
  assign result_ready_o = (state_q == JOB_RUN);
  assign result_take = result_valid_i && result_ready_o;
  assign cpl_cmd_valid_o = (state_q == JOB_CPL_SEND) && !cmd_sent_q;
  assign cpl_valid_o = (state_q == JOB_CPL_SEND) && (beats_sent_q != 2'd2) &&
      ((beats_sent_q != 2'd0) || (settle_q == CPL_SETTLE));
  assign cmd_take = cpl_cmd_valid_o && cpl_cmd_ready_i;
  assign beat_take = cpl_valid_o && cpl_ready_i;
  assign first_beat_take = beat_take && (beats_sent_q == 2'd0);
  assign issued = (state_q == JOB_CPL_SEND) && (cmd_sent_q || cmd_take) &&
      ((beats_sent_q == 2'd2) || (beats_sent_q == 2'd1 && beat_take));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_o <= '0;
    end else if (can_start) begin
      job_o <= head_job;
    end
  end

  // RING POINTERS
  // The ring index of the held job is copied from the consumer index, and
  // the completion slot comes from it, so both are checked copy pairs, and
  // so is CPL_PROD.
  cel_jobq_hold #(
      .WIDTH(RING_IDX_W)
  ) u_cons (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (can_start || ring_reset_i),
      .d_i    (ring_reset_i ? '0 : cons + 1'b1),
      .q_o    (cons),
      .error_o(cons_error)
  );

  cel_jobq_hold #(
      .WIDTH(RING_IDX_W)
  ) u_run_idx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (can_start),
      .d_i    (cons),
      .q_o    (run_idx),
      .error_o(run_idx_error)
  );

  // COMPLETION ADDRESS
  // The record address is summed in three registered steps from the checked
  // copies (bits 9:4 with the masked index, then the carry into bits 24:10,
  // then into bits 39:25), so no carry chain is longer than 15 bits and none
  // meets a parity tree. While no job is held the first step takes the
  // consumer index, which is the index of the next job to start. The sum is
  // held in u_cpl_addr in every cycle of JOB_CPL_WAIT, and a job that ends at
  // once waits there until the sum is its own.
  localparam int unsigned CPL_LOW_W = 6;
  localparam int unsigned CPL_MID_W = 15;
  localparam int unsigned CPL_HIGH_W = AXI_ADDR_W - 4 - CPL_LOW_W - CPL_MID_W;
  localparam int unsigned CPL_MID_LSB = 4 + CPL_LOW_W;
  localparam int unsigned CPL_HIGH_LSB = CPL_MID_LSB + CPL_MID_W;

  logic [   CPL_LOW_W:0] cpl_low_q;  // carry on top
  logic [   CPL_MID_W:0] cpl_mid_q;  // carry on top
  logic [CPL_HIGH_W-1:0] cpl_high_q;
  logic [ CPL_LOW_W-1:0] cpl_slot;
  logic [AXI_ADDR_W-1:4] cpl_sum;
  logic [           1:0] cpl_sum_wait_q;  // steps still to go
  logic                  cpl_sum_done;
  logic [AXI_ADDR_W-1:4] cpl_addr;
  logic                  cpl_addr_error;

  assign cpl_slot = ((state_q == JOB_IDLE) ? cons[CPL_LOW_W-1:0] : run_idx[CPL_LOW_W-1:0]) &
      ring_mask;
  assign cpl_sum_done = (cpl_sum_wait_q == '0);
  assign cpl_sum = {cpl_high_q, cpl_mid_q[CPL_MID_W-1:0], cpl_low_q[CPL_LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_low_q      <= '0;
      cpl_mid_q      <= '0;
      cpl_high_q     <= '0;
      cpl_sum_wait_q <= '0;
    end else begin
      cpl_low_q <= {1'b0, cpl_base[CPL_MID_LSB-1:4]} + {1'b0, cpl_slot};
      cpl_mid_q <= {1'b0, cpl_base[CPL_HIGH_LSB-1:CPL_MID_LSB]} +
          (CPL_MID_W + 1)'(cpl_low_q[CPL_LOW_W]);
      cpl_high_q <= cpl_base[AXI_ADDR_W-1:CPL_HIGH_LSB] + CPL_HIGH_W'(cpl_mid_q[CPL_MID_W]);
      cpl_sum_wait_q <= {cpl_sum_wait_q[0], can_start};
    end
  end

  cel_jobq_hold #(
      .WIDTH(AXI_ADDR_W - 4)
  ) u_cpl_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (state_q == JOB_CPL_WAIT),
      .d_i    (cpl_sum),
      .q_o    (cpl_addr),
      .error_o(cpl_addr_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= JOB_IDLE;
      stale_q            <= 1'b0;
      tag_q              <= '0;
      tag_parity_q       <= 1'b0;
      status_q           <= ST_OK;
      status_parity_q    <= 1'b0;
      out_bytes_q        <= '0;
      out_bytes_parity_q <= 1'b0;
      cmd_sent_q         <= 1'b0;
      beats_sent_q       <= '0;
      settle_q           <= '0;
      cpl_issued_q       <= '0;
    end else begin
      unique case (state_q)
        JOB_IDLE: begin
          if (can_start) begin
            stale_q            <= 1'b0;
            out_bytes_q        <= '0;
            out_bytes_parity_q <= 1'b0;
            if (head_bus_error) begin
              tag_q           <= '0;
              tag_parity_q    <= 1'b0;
              status_q        <= ST_BUS_ERROR;
              status_parity_q <= ^ST_BUS_ERROR;
              state_q         <= JOB_CPL_WAIT;
            end else if (head_bad_addr) begin
              tag_q           <= head_job.tag;
              tag_parity_q    <= ^head_job.tag;
              status_q        <= ST_BAD_JOB;
              status_parity_q <= ^ST_BAD_JOB;
              state_q         <= JOB_CPL_WAIT;
            end else begin
              tag_q           <= head_job.tag;
              tag_parity_q    <= ^head_job.tag;
              status_q        <= ST_OK;
              status_parity_q <= ^ST_OK;
              state_q         <= JOB_OFFER;
            end
          end
        end
        JOB_OFFER: begin
          if (job_take) state_q <= JOB_RUN;
        end
        JOB_RUN: begin
          if (result_take) begin
            status_q           <= result_i.status;
            status_parity_q    <= ^result_i.status;
            out_bytes_q        <= result_i.out_bytes;
            out_bytes_parity_q <= ^result_i.out_bytes;
            state_q            <= (stale_q || stopped_q) ? JOB_IDLE : JOB_CPL_WAIT;
          end
        end
        JOB_CPL_WAIT: begin
          if (stale_q || stopped_q) state_q <= JOB_IDLE;
          else if (wr_idle_i && cpl_sum_done) state_q <= JOB_CPL_SEND;
        end
        JOB_CPL_SEND: begin
          if (cmd_take) cmd_sent_q <= 1'b1;
          if ((cmd_take || cmd_sent_q) && settle_q != CPL_SETTLE) settle_q <= settle_q + 1'b1;
          if (beat_take) beats_sent_q <= beats_sent_q + 1'b1;
          if (issued) begin
            state_q      <= JOB_IDLE;
            cmd_sent_q   <= 1'b0;
            settle_q     <= '0;
            beats_sent_q <= '0;
            if (!stale_q) cpl_issued_q <= cpl_issued_q + 1'b1;
          end
        end
        default: state_q <= JOB_IDLE;
      endcase

      // A ring reset lets a hand-over or completion write in progress finish
      // on its port, and drops the job's result.
      if (ring_reset_i) begin
        cpl_issued_q <= '0;
        stale_q      <= (state_q != JOB_IDLE);
        if (state_q == JOB_CPL_WAIT) state_q <= JOB_IDLE;
      end
    end
  end

  // STRAY RESPONSES
  // A stray response ends the held job with BUS_ERROR, unless its result is
  // already a fault or an abort, until the first beat of its completion
  // record is handed over. That beat takes a stray of its own cycle
  // directly, so the record never reads OK with the bytes of a bus error.
  // After it, or with no job of this ring held, a stray stops the ring. A
  // stray reaches this point two cycles after it is on the bus, so the
  // first beat waits CPL_SETTLE cycles after the command is taken, and every
  // stray on the bus up to the cycle after the command still counts.
  assign job_running = !stale_q &&
      ((state_q == JOB_OFFER) || (state_q == JOB_RUN) || (state_q == JOB_CPL_WAIT) ||
       ((state_q == JOB_CPL_SEND) && (beats_sent_q == 2'd0)));
  assign job_stray = bus_error_i && job_running;
  assign job_bus_error = job_bus_error_q || job_stray;
  assign keep_status = (status_q == ST_FAULT) || (status_q == ST_ABORTED);
  assign stray_ends_job = job_bus_error && !keep_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_bus_error_q      <= 1'b0;
      job_bus_error_copy_q <= 1'b0;
    end else if (can_start) begin
      job_bus_error_q      <= 1'b0;
      job_bus_error_copy_q <= 1'b0;
    end else if (job_stray) begin
      job_bus_error_q      <= 1'b1;
      job_bus_error_copy_q <= 1'b1;
    end
  end

  // A job that ends before the hand-over (a failed descriptor read or a bad
  // address) never reaches cel_seq, which then still holds the previous job.
  // Its bus error is therefore not passed on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_taken_q <= 1'b0;
    end else if (can_start) begin
      job_taken_q <= 1'b0;
    end else if (job_take) begin
      job_taken_q <= 1'b1;
    end
  end

  assign job_bus_error_o = job_bus_error_q && job_taken_q;

  // CHECKS OF THE HELD JOB
  // The fields of the record are checked in every cycle from the start of
  // the job until its completion is issued, and a failed check makes the
  // record FAULT with zero output bytes. The copy pairs repair themselves in
  // the next cycle, so the fault is held in a flag until the job leaves. The
  // flag is itself a pair, and it counts as set when either copy is set.
  logic tag_bad;
  logic field_error;
  logic check_error;
  (* keep *)
  logic job_fault_q;
  (* keep *)
  logic job_fault_copy_q;
  logic job_fault;
  logic job_fault_d;
  logic job_fault_error;
  logic record_fault;
  logic fault_d;
  logic fault_q;

  assign tag_bad = (^tag_q) != tag_parity_q;
  assign field_error = (state_q != JOB_IDLE) &&
      (tag_bad || ((^status_q) != status_parity_q) || ((^out_bytes_q) != out_bytes_parity_q) ||
       (job_bus_error_q != job_bus_error_copy_q));
  assign job_fault = job_fault_q || job_fault_copy_q;
  assign job_fault_error = job_fault_q != job_fault_copy_q;
  assign check_error = field_error || cpl_base_error || ring_mask_error || cons_error ||
      run_idx_error || cpl_prod_error || cpl_addr_error || job_fault_error;
  assign record_fault = job_fault || check_error;
  assign job_fault_d = (state_q != JOB_IDLE) && record_fault;

  // A fault flagged while the job is offered stays on fault_o until the
  // hand-over, so cel_seq ends the job with FAULT as it takes it.
  assign fault_d = (check_error && !(job_fault_q && job_fault_copy_q)) ||
      (job_fault && state_q == JOB_OFFER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_fault_q      <= 1'b0;
      job_fault_copy_q <= 1'b0;
      fault_q          <= 1'b0;
    end else begin
      job_fault_q      <= job_fault_d;
      job_fault_copy_q <= job_fault_d;
      fault_q          <= fault_d;
    end
  end

  assign fault_o = fault_q;

  // A tag that fails its check is reported as zero, like the tag of a failed
  // descriptor read.
  assign cpl_tag = tag_bad ? '0 : tag_q;
  assign cpl_status = record_fault ? ST_FAULT : stray_ends_job ? ST_BUS_ERROR : status_q;
  assign cpl_out_bytes = (record_fault || stray_ends_job) ? '0 : out_bytes_q;

  // completion record, byte 8 k in beat k
  assign cpl_cmd_o = '{addr: {cpl_addr, 4'd0}, len: LEN_W'(CPL_BYTES), zero: 1'b0};

  always_comb begin
    cpl_o = '0;
    cpl_o.nbytes = 4'd8;
    if (beats_sent_q == 2'd0) begin
      cpl_o.data = {16'd0, run_idx[6], run_idx, cpl_status, cpl_tag};
    end else begin
      cpl_o.data = {32'd0, cpl_out_bytes};
      cpl_o.last = 1'b1;
    end
  end

  // ABORT
  assign abort_o = abort_valid_i && (state_q == JOB_RUN) && !stale_q && (abort_idx_i == run_idx);

  // COMPLETION RESPONSES
  // A completion counts once its write response is in. An error, or a stray
  // response with no job running, stops the ring until the next ring reset,
  // and the result of a job still running is then dropped.
  logic cpl_stale_done;
  logic cpl_failed_q;
  logic error_irq_q;
  logic ring_bus_error;

  assign ring_bus_error = bus_error_i && !job_running;

  assign cpl_stale_done = cpl_done_i && (cpl_stale_q != '0);
  assign cpl_ok = cpl_done_i && !cpl_stale_done && !cpl_error_i && !cpl_failed_q;
  assign cpl_out_d = cpl_out_q + CPL_OUT_W'(cmd_take) - CPL_OUT_W'(cpl_done_i);

  // Once a completion write has failed, a later one that was already issued
  // must not count until the ring reset, or CPL_PROD would pass the failed
  // record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_failed_q <= 1'b0;
    end else if (ring_reset_i) begin
      cpl_failed_q <= 1'b0;
    end else if (cpl_done_i && !cpl_stale_done && cpl_error_i) begin
      cpl_failed_q <= 1'b1;
    end
  end

  cel_jobq_hold #(
      .WIDTH(RING_IDX_W)
  ) u_cpl_prod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (ring_reset_i || cpl_ok),
      .d_i    (ring_reset_i ? '0 : cpl_prod + 1'b1),
      .q_o    (cpl_prod),
      .error_o(cpl_prod_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_out_q   <= '0;
      cpl_stale_q <= '0;
      stopped_q   <= 1'b0;
      error_irq_q <= 1'b0;
    end else begin
      cpl_out_q   <= cpl_out_d;
      error_irq_q <= 1'b0;
      if (ring_reset_i) begin
        cpl_stale_q <= cpl_out_d;
        stopped_q   <= 1'b0;
      end else begin
        if (cpl_stale_done) cpl_stale_q <= cpl_stale_q - 1'b1;
        else if (cmd_take && stale_q) cpl_stale_q <= cpl_stale_q + 1'b1;
        if (cpl_done_i && !cpl_stale_done && cpl_error_i) begin
          stopped_q   <= 1'b1;
          error_irq_q <= !stopped_q;
        end
      end
      // a stray response that meets a ring reset still stops the new ring
      if (ring_bus_error) begin
        stopped_q   <= 1'b1;
        error_irq_q <= !stopped_q || ring_reset_i;
      end
    end
  end

  assign ring_cons_o = cons;
  assign cpl_prod_o  = cpl_prod;
  assign stopped_o   = stopped_q;
  assign error_irq_o = error_irq_q;

  // INTERRUPT COALESCING
  logic [ 7:0] coal_q;
  logic [15:0] timer_q;
  logic        timing_q;
  logic        cpl_irq_q;
  logic [ 7:0] coal_next;
  logic        count_hit;
  logic        timer_hit;

  assign coal_next = coal_q + 8'(cpl_ok);
  assign count_hit = cpl_ok && (coal_next >= ((coal_count_i <= 8'd1) ? 8'd1 : coal_count_i));
  assign timer_hit = timing_q && (coal_timer_i != '0) && (timer_q + 1'b1 >= coal_timer_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coal_q    <= '0;
      timer_q   <= '0;
      timing_q  <= 1'b0;
      cpl_irq_q <= 1'b0;
    end else begin
      cpl_irq_q <= count_hit || timer_hit;
      if (ring_reset_i || count_hit || timer_hit) begin
        coal_q   <= '0;
        timer_q  <= '0;
        timing_q <= 1'b0;
      end else begin
        coal_q <= coal_next;
        if (timing_q) timer_q <= timer_q + 1'b1;
        else if (cpl_ok) timing_q <= (coal_timer_i != '0);
      end
    end
  end

  assign cpl_irq_o = cpl_irq_q;

  // IDLE
  assign idle_o = fetch_idle && (state_q == JOB_IDLE) && (cpl_out_q == '0) && (cpl_stale_q == '0);

  // ASSERTIONS
  logic [AXI_ADDR_W-1:4] cpl_addr_of_job;

  assign cpl_addr_of_job = cpl_base + (AXI_ADDR_W - 4)'(run_idx[5:0] & ring_mask);

  // Jobs start in ring order and each gets its completion before the next
  // one starts, so every started job has exactly one completion.
  `CEL_ASSERT(StartAfterCompletion, can_start |-> (cpl_issued_q == cons))
  `CEL_ASSERT(
      CompletionOfRunningJob,
      (state_q == JOB_CPL_SEND && !stale_q) |-> (cpl_issued_q == run_idx && cons == run_idx + 1'b1))
  `CEL_ASSERT(OneJobAtATime, (state_q != JOB_IDLE && !stale_q) |-> (cons - cpl_issued_q == 7'd1))
  `CEL_ASSERT(ProdBehindIssued, !stopped_q |-> ((cpl_issued_q - cpl_prod) <= 7'(cpl_out_q)))
  `CEL_ASSERT(EntryFreeAtStart, can_start |-> ((cons - cpl_cons_i) <= 7'(ring_mask)))
  `CEL_ASSERT(HandOverIndex, job_take |-> (job_o.ring_idx == run_idx))
  `CEL_ASSERT(CplSumOfRunningJob,
              (state_q != JOB_IDLE && cpl_sum_done && !stale_q) |-> (cpl_sum == cpl_addr_of_job))
  `CEL_ASSERT(
      CplAddrOfRunningJob,
      (state_q == JOB_CPL_SEND && !stale_q && !check_error) |-> (cpl_addr == cpl_addr_of_job))
  `CEL_ASSERT(CplOutRange, cpl_out_q != '1)
  `CEL_ASSERT_HANDSHAKE(JobHold, job_valid_o, job_ready_i, job_o, 1'b0)
  `CEL_ASSERT_HANDSHAKE(CplCmdHold, cpl_cmd_valid_o, cpl_cmd_ready_i, cpl_cmd_o, 1'b0)
  // a failed check or a stray of the job changes a waiting record beat
  `CEL_ASSERT_HANDSHAKE(CplBeatHold, cpl_valid_o, cpl_ready_i, cpl_o, check_error || job_stray)
  `CEL_ASSERT(StrayStopsIdleRing, ring_bus_error |=> stopped_q)
  `CEL_ASSERT(FirstBeatSettled, first_beat_take |-> (settle_q == CPL_SETTLE))
  `CEL_ASSERT(
      StrayRecordStatus,
      (first_beat_take && stray_ends_job && !record_fault) |-> (cpl_o.data[39:32] == ST_BUS_ERROR))
  `CEL_ASSERT(ResultOnlyWhenRunning, result_valid_i |-> (state_q == JOB_RUN))
  `CEL_ASSERT(FaultStaysWithJob,
              (job_fault && state_q != JOB_IDLE) |=> (job_fault || state_q == JOB_IDLE))
  `CEL_ASSERT(FaultRaised, (check_error && !job_fault) |=> fault_o)
  `CEL_ASSERT(FaultAtHandOver, (job_take && job_fault) |-> fault_o)
  `CEL_ASSERT(
      FaultRecordStatus,
      (beat_take && beats_sent_q == 2'd0 && record_fault) |-> (cpl_o.data[39:32] == ST_FAULT))
  `CEL_ASSERT(FaultRecordBytes,
              (beat_take && beats_sent_q == 2'd1 && record_fault) |-> (cpl_o.data[31:0] == '0))
endmodule
