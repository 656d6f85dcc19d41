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
    input  job_result_t                     result_i
);
  `include "cel_assert.svh"

  localparam int unsigned CPL_OUT_W = 4;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_OFFER,
    JOB_RUN,
    JOB_CPL_WAIT,
    JOB_CPL_SEND
  } job_state_e;

  // RING CONFIGURATION
  logic [AXI_ADDR_W-1:6] ring_base_q;
  logic [AXI_ADDR_W-1:0] cpl_base_q;
  logic [           5:0] ring_mask_q;
  logic [           5:0] size_mask;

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
      cpl_base_q  <= '0;
      ring_mask_q <= 6'd1;
    end else if (ring_reset_i) begin
      ring_base_q <= ring_base_i[AXI_ADDR_W-1:6];
      cpl_base_q  <= {cpl_base_i[AXI_ADDR_W-1:4], 4'd0};
      ring_mask_q <= size_mask;
    end
  end

  // PREFETCH
  logic                  head_valid;
  logic                  head_pop;
  job_t                  head_job;
  logic                  head_bad_addr;
  logic                  head_bus_error;
  logic                  fetch_idle;
  logic                  stopped_q;
  logic [RING_IDX_W-1:0] cons_q;

  cel_jobq_fetch #(
      .DESC_PREFETCH(DESC_PREFETCH)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .stopped_i       (stopped_q),
      .ring_reset_i    (ring_reset_i),
      .ring_base_i     (ring_base_q),
      .ring_mask_i     (ring_mask_q),
      .ring_prod_i     (ring_prod_i),
      .cons_i          (cons_q),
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
  logic        [RING_IDX_W-1:0] run_idx_q;
  logic        [          31:0] tag_q;
  job_status_e                  status_q;
  logic        [     LEN_W-1:0] out_bytes_q;
  logic                         cmd_sent_q;
  logic        [           1:0] beats_sent_q;
  logic        [RING_IDX_W-1:0] cpl_issued_q;
  logic        [RING_IDX_W-1:0] cpl_prod_q;
  logic        [ CPL_OUT_W-1:0] cpl_out_q;
  logic        [ CPL_OUT_W-1:0] cpl_out_d;
  logic        [ CPL_OUT_W-1:0] cpl_stale_q;
  logic                         entry_free;
  logic                         can_start;
  logic                         job_take;
  logic                         result_take;
  logic                         cmd_take;
  logic                         beat_take;
  logic                         issued;
  logic                         cpl_ok;
  logic                         job_running;
  logic                         job_bus_error_q;
  logic                         job_taken_q;  // cel_seq took the job that runs
  logic                         keep_status;
  job_status_e                  cpl_status;
  logic        [     LEN_W-1:0] cpl_out_bytes;

  assign entry_free = ((cons_q - cpl_cons_i) <= RING_IDX_W'(ring_mask_q));
  assign can_start = (state_q == JOB_IDLE) && head_valid && enable_i && !stopped_q &&
      entry_free && !ring_reset_i;
  assign head_pop = can_start;
  assign job_valid_o = (state_q == JOB_OFFER);
  assign job_take = job_valid_o && job_ready_i;
  assign result_ready_o = (state_q == JOB_RUN);
  assign result_take = result_valid_i && result_ready_o;
  assign cpl_cmd_valid_o = (state_q == JOB_CPL_SEND) && !cmd_sent_q;
  assign cpl_valid_o = (state_q == JOB_CPL_SEND) && (beats_sent_q != 2'd2);
  assign cmd_take = cpl_cmd_valid_o && cpl_cmd_ready_i;
  assign beat_take = cpl_valid_o && cpl_ready_i;
  assign issued = (state_q == JOB_CPL_SEND) && (cmd_sent_q || cmd_take) &&
      ((beats_sent_q == 2'd2) || (beats_sent_q == 2'd1 && beat_take));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_o <= '0;
    end else if (can_start) begin
      job_o <= head_job;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= JOB_IDLE;
      stale_q      <= 1'b0;
      cons_q       <= '0;
      run_idx_q    <= '0;
      tag_q        <= '0;
      status_q     <= ST_OK;
      out_bytes_q  <= '0;
      cmd_sent_q   <= 1'b0;
      beats_sent_q <= '0;
      cpl_issued_q <= '0;
    end else begin
      unique case (state_q)
        JOB_IDLE: begin
          if (can_start) begin
            cons_q      <= cons_q + 1'b1;
            run_idx_q   <= cons_q;
            stale_q     <= 1'b0;
            out_bytes_q <= '0;
            if (head_bus_error) begin
              tag_q    <= '0;
              status_q <= ST_BUS_ERROR;
              state_q  <= JOB_CPL_WAIT;
            end else if (head_bad_addr) begin
              tag_q    <= head_job.tag;
              status_q <= ST_BAD_JOB;
              state_q  <= JOB_CPL_WAIT;
            end else begin
              tag_q   <= head_job.tag;
              state_q <= JOB_OFFER;
            end
          end
        end
        JOB_OFFER: begin
          if (job_take) state_q <= JOB_RUN;
        end
        JOB_RUN: begin
          if (result_take) begin
            status_q    <= result_i.status;
            out_bytes_q <= result_i.out_bytes;
            state_q     <= (stale_q || stopped_q) ? JOB_IDLE : JOB_CPL_WAIT;
          end
        end
        JOB_CPL_WAIT: begin
          if (stale_q || stopped_q) state_q <= JOB_IDLE;
          else if (wr_idle_i) state_q <= JOB_CPL_SEND;
        end
        JOB_CPL_SEND: begin
          if (cmd_take) cmd_sent_q <= 1'b1;
          if (beat_take) beats_sent_q <= beats_sent_q + 1'b1;
          if (issued) begin
            state_q      <= JOB_IDLE;
            cmd_sent_q   <= 1'b0;
            beats_sent_q <= '0;
            if (!stale_q) cpl_issued_q <= cpl_issued_q + 1'b1;
          end
        end
        default: state_q <= JOB_IDLE;
      endcase

      // A ring reset lets a hand-over or completion write in progress finish
      // on its port, and drops the job's result.
      if (ring_reset_i) begin
        cons_q       <= '0;
        cpl_issued_q <= '0;
        stale_q      <= (state_q != JOB_IDLE);
        if (state_q == JOB_CPL_WAIT) state_q <= JOB_IDLE;
      end
    end
  end

  // STRAY RESPONSES
  // A stray response while a job runs ends that job with BUS_ERROR, unless
  // its result is already a fault or an abort. With no job of this ring
  // running it stops the ring.
  assign job_running = !stale_q &&
      ((state_q == JOB_OFFER) || (state_q == JOB_RUN) || (state_q == JOB_CPL_WAIT));
  assign keep_status = (status_q == ST_FAULT) || (status_q == ST_ABORTED);
  assign cpl_status = (job_bus_error_q && !keep_status) ? ST_BUS_ERROR : status_q;
  assign cpl_out_bytes = (job_bus_error_q && !keep_status) ? '0 : out_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_bus_error_q <= 1'b0;
    end else if (can_start) begin
      job_bus_error_q <= 1'b0;
    end else if (bus_error_i && job_running) begin
      job_bus_error_q <= 1'b1;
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

  // completion record, byte 8 k in beat k
  assign cpl_cmd_o = '{
          addr: cpl_base_q + AXI_ADDR_W'({run_idx_q[5:0] & ring_mask_q, 4'd0}),
          len: LEN_W'(CPL_BYTES),
          zero: 1'b0
      };

  always_comb begin
    cpl_o = '0;
    cpl_o.nbytes = 4'd8;
    if (beats_sent_q == 2'd0) begin
      cpl_o.data = {16'd0, run_idx_q[6], run_idx_q, cpl_status, tag_q};
    end else begin
      cpl_o.data = {32'd0, cpl_out_bytes};
      cpl_o.last = 1'b1;
    end
  end

  // ABORT
  assign abort_o = abort_valid_i && (state_q == JOB_RUN) && !stale_q && (abort_idx_i == run_idx_q);

  // COMPLETION RESPONSES
  // A completion counts once its write response is in. An error, or a stray
  // response with no job running, stops the ring until the next ring reset,
  // and the result of a job still running is then dropped.
  logic cpl_stale_done;
  logic error_irq_q;
  logic ring_bus_error;

  assign ring_bus_error = bus_error_i && !job_running;

  assign cpl_stale_done = cpl_done_i && (cpl_stale_q != '0);
  assign cpl_ok = cpl_done_i && !cpl_stale_done && !cpl_error_i;
  assign cpl_out_d = cpl_out_q + CPL_OUT_W'(cmd_take) - CPL_OUT_W'(cpl_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_out_q   <= '0;
      cpl_stale_q <= '0;
      cpl_prod_q  <= '0;
      stopped_q   <= 1'b0;
      error_irq_q <= 1'b0;
    end else begin
      cpl_out_q   <= cpl_out_d;
      error_irq_q <= 1'b0;
      if (ring_reset_i) begin
        cpl_stale_q <= cpl_out_d;
        cpl_prod_q  <= '0;
        stopped_q   <= 1'b0;
      end else begin
        if (cpl_stale_done) cpl_stale_q <= cpl_stale_q - 1'b1;
        else if (cmd_take && stale_q) cpl_stale_q <= cpl_stale_q + 1'b1;
        if (cpl_ok) cpl_prod_q <= cpl_prod_q + 1'b1;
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

  assign ring_cons_o = cons_q;
  assign cpl_prod_o  = cpl_prod_q;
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
  // Jobs start in ring order and each gets its completion before the next
  // one starts, so every started job has exactly one completion.
  `CEL_ASSERT(StartAfterCompletion, can_start |-> (cpl_issued_q == cons_q))
  `CEL_ASSERT(
      CompletionOfRunningJob,
      (state_q == JOB_CPL_SEND && !stale_q) |-> (cpl_issued_q == run_idx_q && cons_q == run_idx_q + 1'b1))
  `CEL_ASSERT(OneJobAtATime, (state_q != JOB_IDLE && !stale_q) |-> (cons_q - cpl_issued_q == 7'd1))
  `CEL_ASSERT(ProdBehindIssued, !stopped_q |-> ((cpl_issued_q - cpl_prod_q) <= 7'(cpl_out_q)))
  `CEL_ASSERT(EntryFreeAtStart, can_start |-> ((cons_q - cpl_cons_i) <= 7'(ring_mask_q)))
  `CEL_ASSERT(HandOverIndex, job_take |-> (job_o.ring_idx == run_idx_q))
  `CEL_ASSERT(CplOutRange, cpl_out_q != '1)
  `CEL_ASSERT_HANDSHAKE(JobHold, job_valid_o, job_ready_i, job_o, 1'b0)
  `CEL_ASSERT_HANDSHAKE(CplCmdHold, cpl_cmd_valid_o, cpl_cmd_ready_i, cpl_cmd_o, 1'b0)
  `CEL_ASSERT_HANDSHAKE(CplBeatHold, cpl_valid_o, cpl_ready_i, cpl_o, 1'b0)
  `CEL_ASSERT(StrayStopsIdleRing, ring_bus_error |=> stopped_q)
  `CEL_ASSERT(ResultOnlyWhenRunning, result_valid_i |-> (state_q == JOB_RUN))
endmodule
