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
    // every record beat has left the W channel
    input  logic                            cpl_w_idle_i,
    // a W beat failed its check in the DMA
    input  logic                            w_error_i,
    input  logic                            wr_idle_i,
    // an R beat or B response that no data command took
    input  logic                            bus_error_i,
    // the bus is stalled: the ring stops for good and no record is written
    input  logic                            bus_stall_i,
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
    output logic                            fault_o,
    // a pair or the state repaired itself while no job is held
    output logic                            corrected_o,
    // the held job's record is to read FAULT
    output logic                            record_fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned CPL_OUT_W = 4;
  // cycles from the completion command to its first beat
  localparam logic [1:0] CPL_SETTLE = 2'd3;
  localparam int unsigned JOB_STATES = 5;
  localparam int unsigned JOB_PARITY_W = 9;

  typedef enum logic [D3_W-1:0] {
    JOB_IDLE     = D3_CODE[1],
    JOB_OFFER    = D3_CODE[2],
    JOB_RUN      = D3_CODE[3],
    JOB_CPL_WAIT = D3_CODE[4],
    JOB_CPL_SEND = D3_CODE[5]
  } job_state_e;

  // progress of the completion write
  typedef struct packed {
    logic       first_tag_zero;  // the first beat went out with a zero tag
    logic       w_failed;     // a beat of the record failed its W check
    logic       cmd_sent;
    logic [1:0] beats;
    logic [1:0] settle;
    logic       first_fault;  // the first beat went out with FAULT
  } send_t;

  typedef struct packed {
    logic stale;    // a ring reset dropped the held job
    logic taken;    // cel_seq took the job that runs
    logic skip;     // the newest completion write is written again and does not count
    logic failed;   // a completion write failed
    logic stopped;
  } flags_t;

  typedef struct packed {
    logic [CPL_OUT_W-1:0] out;
    logic [CPL_OUT_W-1:0] stale;
  } cpl_count_t;

  // A state one bit away from a code word is read as that word, and the
  // register is written back with it.
  function automatic job_state_e state_of(input logic [D3_W-1:0] code);
    logic [D3_W-1:0] diff;
    state_of = JOB_IDLE;
    for (int unsigned i = 1; i <= JOB_STATES; i++) begin
      diff = code ^ D3_CODE[i];
      if ((diff & (diff - 1'b1)) == '0) state_of = job_state_e'(D3_CODE[i]);
    end
  endfunction

  function automatic logic [JOB_PARITY_W-1:0] job_parity(input job_t job);
    return {
      ^{job.opcode, job.flags, job.set, job.slot},
      ^job.tag,
      ^job.ring_idx,
      ^job.msg_addr,
      ^job.msg_len,
      ^job.sig_addr,
      ^job.sig_len,
      ^job.pk_addr,
      ^job.pk_len
    };
  endfunction

  // RING CONFIGURATION
  logic [AXI_ADDR_W-1:6] ring_base;
  logic [AXI_ADDR_W-1:4] cpl_base;
  logic [           5:0] ring_mask;
  logic [           5:0] size_mask;
  logic                  ring_base_error;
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

  // The descriptor and completion addresses are built from these, so they
  // are kept as checked copy pairs.
  cel_jobq_hold #(
      .WIDTH(AXI_ADDR_W - 6)
  ) u_ring_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (ring_reset_i),
      .d_i    (ring_base_i[AXI_ADDR_W-1:6]),
      .q_o    (ring_base),
      .error_o(ring_base_error)
  );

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
  logic                    head_valid;
  logic                    head_pop;
  job_t                    head_job;
  logic                    head_bad_addr;
  logic                    head_bus_error;
  logic                    head_parity_error;
  logic                    head_tag_error;
  logic                    fetch_error;
  logic                    fetch_repaired;
  logic                    fetch_idle;
  logic   [RING_IDX_W-1:0] cons;
  flags_t                  flags;

  cel_jobq_fetch #(
      .DESC_PREFETCH(DESC_PREFETCH)
  ) u_fetch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .stopped_i          (flags.stopped),
      .ring_reset_i       (ring_reset_i),
      .ring_base_i        (ring_base),
      .ring_mask_i        (ring_mask),
      .ring_prod_i        (ring_prod_i),
      .cons_i             (cons),
      .head_pop_i         (head_pop),
      .head_valid_o       (head_valid),
      .head_job_o         (head_job),
      .head_bad_addr_o    (head_bad_addr),
      .head_bus_error_o   (head_bus_error),
      .head_parity_error_o(head_parity_error),
      .head_tag_error_o   (head_tag_error),
      .desc_cmd_valid_o   (desc_cmd_valid_o),
      .desc_cmd_ready_i   (desc_cmd_ready_i),
      .desc_cmd_o         (desc_cmd_o),
      .desc_valid_i       (desc_valid_i),
      .desc_ready_o       (desc_ready_o),
      .desc_i             (desc_i),
      .desc_done_i        (desc_done_i),
      .desc_error_i       (desc_error_i),
      .error_o            (fetch_error),
      .repaired_o         (fetch_repaired),
      .idle_o             (fetch_idle)
  );

  // JOB HAND-OVER AND COMPLETION
  (* keep *)
  logic        [        D3_W-1:0] state_q;
  job_state_e                     state;
  job_state_e                     state_d;
  logic                           state_illegal;
  logic                           state_near;
  send_t                          send;
  send_t                          send_d;
  logic                           send_error;
  flags_t                         flags_d;
  logic                           flags_error;
  cpl_count_t                     cpl_count;
  cpl_count_t                     cpl_count_d;
  logic                           cpl_count_error;
  logic        [  RING_IDX_W-1:0] run_idx;
  logic        [  RING_IDX_W-1:0] cpl_issued_q;
  logic        [  RING_IDX_W-1:0] cpl_prod;
  logic                           entry_free;
  logic                           can_start;
  logic                           job_take;
  logic                           result_take;
  logic                           cmd_take;
  logic                           beat_take;
  logic                           first_beat_take;
  logic                           issued;
  logic                           rewrite;
  logic                           cpl_ok;
  logic                           cpl_stale_done;
  logic                           cpl_skip_done;
  logic                           cpl_failed_done;
  logic                           cpl_sum_match;
  logic                           job_running;
  logic                           job_stray;
  logic                           job_bus_error;
  logic                           keep_status;
  logic                           stray_ends_job;
  logic                           record_fault;
  logic                           tag_bad;
  job_status_e                    cpl_status;
  logic        [             7:0] cpl_status_n;
  logic        [       LEN_W-1:0] cpl_out_bytes;
  logic        [            31:0] cpl_tag;
  logic                           cons_error;
  logic                           run_idx_error;
  logic                           cpl_prod_error;

  // fields of the record and their checks, kept apart in synthesis
  (* keep *)
  logic        [            31:0] tag_q;
  (* keep *)
  logic                           tag_parity_q;
  (* keep *)
  job_status_e                    status_q;
  (* keep *)
  logic        [             7:0] status_n_q;  // complement
  (* keep *)
  logic        [       LEN_W-1:0] out_bytes_q;
  (* keep *)
  logic                           out_bytes_parity_q;
  (* keep *)
  logic                           job_bus_error_q;
  (* keep *)
  logic                           job_bus_error_copy_q;
  // parity of the offered job, groups as in job_parity
  (* keep *)
  logic        [JOB_PARITY_W-1:0] job_parity_q;

  assign state = state_of(state_q);

  cel_d3_check #(
      .STATES(JOB_STATES + 1)
  ) u_state_check (
      .state_i  (state_q),
      .illegal_o(state_illegal)
  );

  // one bit from a code, so state_of gives that code
  always_comb begin
    logic [D3_W-1:0] diff;
    state_near = 1'b0;
    for (int unsigned i = 1; i <= JOB_STATES; i++) begin
      diff = state_q ^ D3_CODE[i];
      if ((diff != '0) && ((diff & (diff - 1'b1)) == '0)) state_near = 1'b1;
    end
  end

  assign entry_free = ((cons - cpl_cons_i) <= RING_IDX_W'(ring_mask));
  assign can_start = (state == JOB_IDLE) && head_valid && enable_i && !flags.stopped &&
      entry_free && !ring_reset_i;
  assign head_pop = can_start;
  assign job_valid_o = (state == JOB_OFFER);
  assign job_take = job_valid_o && job_ready_i;
  assign result_ready_o = (state == JOB_RUN);
  assign result_take = result_valid_i && result_ready_o;
  assign cpl_cmd_valid_o = (state == JOB_CPL_SEND) && !send.cmd_sent;
  assign cpl_valid_o = (state == JOB_CPL_SEND) && (send.beats != 2'd2) &&
      ((send.beats != 2'd0) || (send.settle == CPL_SETTLE));
  assign cmd_take = cpl_cmd_valid_o && cpl_cmd_ready_i;
  assign beat_take = cpl_valid_o && cpl_ready_i;
  assign first_beat_take = beat_take && (send.beats == 2'd0);
  // A record is issued once both its beats have left the W channel, so a
  // beat that fails its W check is still written again.
  assign issued = (state == JOB_CPL_SEND) && send.cmd_sent && (send.beats == 2'd2) && cpl_w_idle_i;

  // The record is written again when a check fails after its first beat went
  // out without FAULT or with a tag that has since failed, because that beat
  // holds both, or when a beat went out with zero strobes. The write in
  // flight is then not counted.
  assign rewrite = issued && !flags.stale &&
      ((record_fault && !(send.first_fault && (send.first_tag_zero || !tag_bad))) ||
       send.w_failed || w_error_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_o        <= '0;
      job_parity_q <= '0;
    end else if (can_start) begin
      job_o        <= head_job;
      job_parity_q <= job_parity(head_job);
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
  // meets a parity tree. The steps are built twice and u_cpl_addr takes the
  // sum only while both agree, so an upset of a step register never moves
  // the record. While no job is held the first step takes the consumer
  // index, which is the index of the next job to start. The sum is held in
  // u_cpl_addr in every cycle of JOB_CPL_WAIT, and a job that ends at once
  // waits there until the sum is its own. The step count is kept twice, and
  // a step still to go in either copy is taken by both, so an upset there
  // can only make the wait longer.
  localparam int unsigned CPL_LOW_W = 6;
  localparam int unsigned CPL_MID_W = 15;
  localparam int unsigned CPL_HIGH_W = AXI_ADDR_W - 4 - CPL_LOW_W - CPL_MID_W;
  localparam int unsigned CPL_MID_LSB = 4 + CPL_LOW_W;
  localparam int unsigned CPL_HIGH_LSB = CPL_MID_LSB + CPL_MID_W;

  (* keep *)
  logic [   CPL_LOW_W:0] cpl_low_q;  // carry on top
  (* keep *)
  logic [   CPL_MID_W:0] cpl_mid_q;  // carry on top
  (* keep *)
  logic [CPL_HIGH_W-1:0] cpl_high_q;
  (* keep *)
  logic [   CPL_LOW_W:0] cpl_low_copy_q;
  (* keep *)
  logic [   CPL_MID_W:0] cpl_mid_copy_q;
  (* keep *)
  logic [CPL_HIGH_W-1:0] cpl_high_copy_q;
  (* keep *)
  logic [           1:0] cpl_sum_wait_q;  // steps still to go
  (* keep *)
  logic [           1:0] cpl_sum_wait_copy_q;
  logic [ CPL_LOW_W-1:0] cpl_slot;
  logic [AXI_ADDR_W-1:4] cpl_sum;
  logic [AXI_ADDR_W-1:4] cpl_sum_copy;
  logic                  cpl_sum_done;
  logic                  cpl_sum_wait_error;
  logic [AXI_ADDR_W-1:4] cpl_addr;
  logic                  cpl_addr_error;

  assign cpl_slot = ((state == JOB_IDLE) ? cons[CPL_LOW_W-1:0] : run_idx[CPL_LOW_W-1:0]) &
      ring_mask;
  assign cpl_sum_done = (cpl_sum_wait_q == '0) && (cpl_sum_wait_copy_q == '0);
  assign cpl_sum_wait_error = cpl_sum_wait_q != cpl_sum_wait_copy_q;
  assign cpl_sum = {cpl_high_q, cpl_mid_q[CPL_MID_W-1:0], cpl_low_q[CPL_LOW_W-1:0]};
  assign cpl_sum_copy = {
    cpl_high_copy_q, cpl_mid_copy_q[CPL_MID_W-1:0], cpl_low_copy_q[CPL_LOW_W-1:0]
  };
  assign cpl_sum_match = cpl_sum == cpl_sum_copy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_low_q           <= '0;
      cpl_mid_q           <= '0;
      cpl_high_q          <= '0;
      cpl_low_copy_q      <= '0;
      cpl_mid_copy_q      <= '0;
      cpl_high_copy_q     <= '0;
      cpl_sum_wait_q      <= '0;
      cpl_sum_wait_copy_q <= '0;
    end else begin
      cpl_low_q <= {1'b0, cpl_base[CPL_MID_LSB-1:4]} + {1'b0, cpl_slot};
      cpl_mid_q <= {1'b0, cpl_base[CPL_HIGH_LSB-1:CPL_MID_LSB]} +
          (CPL_MID_W + 1)'(cpl_low_q[CPL_LOW_W]);
      cpl_high_q <= cpl_base[AXI_ADDR_W-1:CPL_HIGH_LSB] + CPL_HIGH_W'(cpl_mid_q[CPL_MID_W]);
      cpl_low_copy_q <= {1'b0, cpl_base[CPL_MID_LSB-1:4]} + {1'b0, cpl_slot};
      cpl_mid_copy_q <= {1'b0, cpl_base[CPL_HIGH_LSB-1:CPL_MID_LSB]} +
          (CPL_MID_W + 1)'(cpl_low_copy_q[CPL_LOW_W]);
      cpl_high_copy_q <= cpl_base[AXI_ADDR_W-1:CPL_HIGH_LSB] +
          CPL_HIGH_W'(cpl_mid_copy_q[CPL_MID_W]);
      cpl_sum_wait_q <= {cpl_sum_wait_q[0] | cpl_sum_wait_copy_q[0], can_start};
      cpl_sum_wait_copy_q <= {cpl_sum_wait_q[0] | cpl_sum_wait_copy_q[0], can_start};
    end
  end

  cel_jobq_hold #(
      .WIDTH(AXI_ADDR_W - 4)
  ) u_cpl_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (state == JOB_CPL_WAIT),
      .d_i    (cpl_sum),
      .q_o    (cpl_addr),
      .error_o(cpl_addr_error)
  );

  // STATE AND FLAGS
  always_comb begin
    state_d = state;
    send_d  = send;
    flags_d = flags;
    unique case (state)
      JOB_IDLE: begin
        if (can_start) begin
          flags_d.stale = 1'b0;
          flags_d.taken = 1'b0;
          state_d = (head_parity_error || head_bus_error || head_bad_addr) ? JOB_CPL_WAIT :
              JOB_OFFER;
        end
      end
      JOB_OFFER: begin
        if (job_take) begin
          flags_d.taken = 1'b1;
          state_d = JOB_RUN;
        end
      end
      JOB_RUN: begin
        if (result_take) state_d = (flags.stale || flags.stopped) ? JOB_IDLE : JOB_CPL_WAIT;
      end
      JOB_CPL_WAIT: begin
        if (flags.stale || flags.stopped) begin
          state_d = JOB_IDLE;
        end else if (wr_idle_i && cpl_sum_done && cpl_sum_match && !flags.skip) begin
          state_d = JOB_CPL_SEND;
        end
      end
      JOB_CPL_SEND: begin
        if (cmd_take) send_d.cmd_sent = 1'b1;
        if ((cmd_take || send.cmd_sent) && send.settle != CPL_SETTLE) begin
          send_d.settle = send.settle + 1'b1;
        end
        if (beat_take) send_d.beats = send.beats + 1'b1;
        if (first_beat_take) send_d.first_fault = (cpl_status == ST_FAULT);
        if (first_beat_take) send_d.first_tag_zero = tag_bad;
        if (w_error_i) send_d.w_failed = 1'b1;
        if (issued) begin
          state_d = rewrite ? JOB_CPL_WAIT : JOB_IDLE;
          send_d  = '0;
        end
        // a record that a stalled bus cannot take is dropped
        if (bus_stall_i) begin
          state_d = JOB_IDLE;
          send_d  = '0;
        end
      end
      default: state_d = JOB_IDLE;
    endcase

    // A ring reset lets a hand-over or completion write in progress finish
    // on its port, and drops the job's result.
    if (ring_reset_i) begin
      flags_d.stale = (state != JOB_IDLE);
      if (state == JOB_CPL_WAIT) state_d = JOB_IDLE;
    end

    // completion responses
    if (ring_reset_i) begin
      flags_d.failed  = 1'b0;
      flags_d.stopped = 1'b0;
      flags_d.skip    = 1'b0;
    end else begin
      if (cpl_failed_done) begin
        flags_d.failed  = 1'b1;
        flags_d.stopped = 1'b1;
      end
      if (cpl_skip_done) flags_d.skip = 1'b0;
      if (rewrite) flags_d.skip = 1'b1;
    end
    // a stray response that meets a ring reset still stops the new ring
    if (bus_error_i && !job_running) flags_d.stopped = 1'b1;
    // a stall outlasts every ring reset
    if (bus_stall_i) flags_d.stopped = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JOB_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // The progress of the record, the flags and the completion counts are
  // written every cycle, and the checked pairs repair an upset as they go.
  cel_jobq_hold #(
      .WIDTH($bits(send_t))
  ) u_send (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (1'b1),
      .d_i    (send_d),
      .q_o    (send),
      .error_o(send_error)
  );

  cel_jobq_hold #(
      .WIDTH($bits(flags_t))
  ) u_flags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (1'b1),
      .d_i    (flags_d),
      .q_o    (flags),
      .error_o(flags_error)
  );

  // RECORD FIELDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q              <= '0;
      tag_parity_q       <= 1'b0;
      status_q           <= ST_OK;
      status_n_q         <= ~ST_OK;
      out_bytes_q        <= '0;
      out_bytes_parity_q <= 1'b0;
      cpl_issued_q       <= '0;
    end else begin
      if (can_start) begin
        out_bytes_q        <= '0;
        out_bytes_parity_q <= 1'b0;
        if (head_parity_error) begin
          tag_q        <= head_tag_error ? '0 : head_job.tag;
          tag_parity_q <= head_tag_error ? 1'b0 : ^head_job.tag;
          status_q     <= ST_FAULT;
          status_n_q   <= ~ST_FAULT;
        end else if (head_bus_error) begin
          tag_q        <= '0;
          tag_parity_q <= 1'b0;
          status_q     <= ST_BUS_ERROR;
          status_n_q   <= ~ST_BUS_ERROR;
        end else if (head_bad_addr) begin
          tag_q        <= head_job.tag;
          tag_parity_q <= ^head_job.tag;
          status_q     <= ST_BAD_JOB;
          status_n_q   <= ~ST_BAD_JOB;
        end else begin
          tag_q        <= head_job.tag;
          tag_parity_q <= ^head_job.tag;
          status_q     <= ST_OK;
          status_n_q   <= ~ST_OK;
        end
      end
      if (result_take) begin
        status_q           <= result_i.status;
        status_n_q         <= ~result_i.status;
        out_bytes_q        <= result_i.out_bytes;
        out_bytes_parity_q <= ^result_i.out_bytes;
      end
      if (issued && !rewrite && !flags.stale) cpl_issued_q <= cpl_issued_q + 1'b1;
      if (ring_reset_i) cpl_issued_q <= '0;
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
  assign job_running = !flags.stale &&
      ((state == JOB_OFFER) || (state == JOB_RUN) || (state == JOB_CPL_WAIT) ||
       ((state == JOB_CPL_SEND) && (send.beats == 2'd0)));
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
  assign job_bus_error_o = job_bus_error_q && flags.taken;

  // CHECKS OF THE HELD JOB
  // The fields of the record are checked in every cycle from the start of
  // the job until its completion is issued, and a failed check makes the
  // record FAULT with zero output bytes. The copy pairs repair themselves in
  // the next cycle, so the fault is held in a flag until the job leaves. The
  // flag is itself a pair, and it counts as set when either copy is set.
  // Storage that holds nothing is not checked: the record fields and the job's
  // ring index while no job is held, the offered job outside JOB_OFFER, the
  // record address outside JOB_CPL_SEND, the address steps outside
  // JOB_CPL_WAIT and a prefetched descriptor until the job is taken.
  logic field_error;
  logic control_error;
  logic sum_error;
  logic offer_error;
  logic take_error;
  logic held_check_error;
  logic check_error;
  (* keep *)
  logic job_fault_q;
  (* keep *)
  logic job_fault_copy_q;
  logic job_fault;
  logic job_fault_d;
  logic job_fault_error;
  logic fault_d;
  logic fault_q;
  logic coal_error;
  logic idle_repaired;
  logic idle_repair_error;
  logic corrected_q;

  assign tag_bad = (^tag_q) != tag_parity_q;
  assign field_error = (state != JOB_IDLE) &&
      (tag_bad || (status_q != ~status_n_q) || ((^out_bytes_q) != out_bytes_parity_q) ||
       (job_bus_error_q != job_bus_error_copy_q) || run_idx_error);
  assign control_error = ((state == JOB_CPL_SEND) && cpl_addr_error) || cpl_sum_wait_error || w_error_i ||
      state_illegal || send_error || flags_error || cpl_count_error || fetch_error;
  assign sum_error = (state == JOB_CPL_WAIT) && cpl_sum_done && !cpl_sum_match;
  assign offer_error = (state == JOB_OFFER) && (job_parity(job_o) != job_parity_q);
  assign take_error = can_start && head_parity_error;
  assign job_fault = job_fault_q || job_fault_copy_q;
  assign job_fault_error = job_fault_q != job_fault_copy_q;
  // IDLE REPAIR
  // With no job held the pairs and the state repair themselves and touch no
  // record, so a failed check there is counted as corrected. A state more
  // than one bit from every code, or any other check, is still a fault.
  assign idle_repair_error = (state_illegal && state_near) || cpl_sum_wait_error || send_error ||
      flags_error || cpl_count_error || fetch_repaired || ring_base_error || cpl_base_error ||
      ring_mask_error || cons_error || cpl_prod_error || job_fault_error;
  assign idle_repaired = (state == JOB_IDLE) && idle_repair_error &&
      !(state_illegal && !state_near) && !(fetch_error && !fetch_repaired) && !sum_error &&
      !offer_error && !field_error;

  assign held_check_error = field_error || control_error || sum_error || offer_error ||
      ring_base_error || cpl_base_error || ring_mask_error || cons_error || cpl_prod_error ||
      job_fault_error;
  assign check_error = (held_check_error && !idle_repaired) || take_error;
  // The record is sent only from JOB_CPL_SEND, so the check at the take stays off its path.
  assign record_fault = job_fault || held_check_error;
  assign job_fault_d = (state_d != JOB_IDLE) && (job_fault || check_error);

  // A fault flagged while the job is offered stays on fault_o until the
  // hand-over, so cel_seq ends the job with FAULT as it takes it.
  // The coalescing check touches no record, so it raises PARITY only.
  assign fault_d = (check_error && !(job_fault_q && job_fault_copy_q)) ||
      (job_fault && state == JOB_OFFER) || coal_error;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) corrected_q <= 1'b0;
    else corrected_q <= idle_repaired;
  end

  assign fault_o = fault_q;
  assign corrected_o = corrected_q;
  // only a job that reached cel_seq, as for the bus error above
  assign record_fault_o = job_fault && flags.taken && (state != JOB_IDLE) && (state != JOB_OFFER);

  // A tag that fails its check is reported as zero, like the tag of a failed
  // descriptor read.
  assign cpl_tag = tag_bad ? '0 : tag_q;
  assign cpl_status = record_fault ? ST_FAULT : stray_ends_job ? ST_BUS_ERROR : status_q;
  assign cpl_status_n = record_fault ? ~ST_FAULT : stray_ends_job ? ~ST_BUS_ERROR : status_n_q;
  assign cpl_out_bytes = (record_fault || stray_ends_job) ? '0 : out_bytes_q;

  // completion record, byte 8 k in beat k
  assign cpl_cmd_o = '{addr: {cpl_addr, 4'd0}, len: LEN_W'(CPL_BYTES), zero: 1'b0};

  always_comb begin
    cpl_o = '0;
    cpl_o.nbytes = 4'd8;
    if (send.beats == 2'd0) begin
      cpl_o.data = {8'd0, cpl_status_n, run_idx[6], run_idx, cpl_status, cpl_tag};
    end else begin
      cpl_o.data = {32'd0, cpl_out_bytes};
      cpl_o.last = 1'b1;
    end
  end

  // ABORT
  assign abort_o = abort_valid_i && (state == JOB_RUN) && !flags.stale && (abort_idx_i == run_idx);

  // COMPLETION RESPONSES
  // A completion counts once its write response is in. An error, or a stray
  // response with no job running, stops the ring until the next ring reset,
  // and the result of a job still running is then dropped. Once a completion
  // write has failed, a later one that was already issued must not count
  // until the ring reset, or CPL_PROD would pass the failed record. A record
  // written again is the newest write, and no other completion command is
  // issued before its first write's response is in.
  logic error_irq_q;
  logic ring_bus_error;

  assign ring_bus_error = bus_error_i && !job_running;
  assign cpl_stale_done = cpl_done_i && (cpl_count.stale != '0);
  assign cpl_skip_done = cpl_done_i && !cpl_stale_done && flags.skip &&
      (cpl_count.out == CPL_OUT_W'(1));
  assign cpl_failed_done = cpl_done_i && !cpl_stale_done && cpl_error_i;
  assign cpl_ok = cpl_done_i && !cpl_stale_done && !cpl_skip_done && !cpl_error_i && !flags.failed;

  always_comb begin
    cpl_count_d.out   = cpl_count.out + CPL_OUT_W'(cmd_take) - CPL_OUT_W'(cpl_done_i);
    cpl_count_d.stale = cpl_count.stale;
    if (ring_reset_i) begin
      cpl_count_d.stale = cpl_count_d.out;
    end else if (cpl_stale_done) begin
      cpl_count_d.stale = cpl_count.stale - 1'b1;
    end else if (cmd_take && flags.stale) begin
      cpl_count_d.stale = cpl_count.stale + 1'b1;
    end
  end

  cel_jobq_hold #(
      .WIDTH($bits(cpl_count_t))
  ) u_cpl_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (1'b1),
      .d_i    (cpl_count_d),
      .q_o    (cpl_count),
      .error_o(cpl_count_error)
  );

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
      error_irq_q <= 1'b0;
    end else begin
      error_irq_q <= (!ring_reset_i && cpl_failed_done && !flags.stopped) ||
          (ring_bus_error && (!flags.stopped || ring_reset_i)) || (bus_stall_i && !flags.stopped);
    end
  end

  assign ring_cons_o = cons;
  assign cpl_prod_o  = cpl_prod;
  assign stopped_o   = flags.stopped;
  assign error_irq_o = error_irq_q;

  // INTERRUPT COALESCING
  // The count, timer and timing flag carry parity checked in every cycle. A
  // mismatch raises the completion interrupt at once, so no completion
  // counted so far goes unsignalled, and clears the three registers.
  localparam int unsigned COAL_STATE_W = 8 + 16 + 1;

  logic [ 7:0] coal_q;
  logic [15:0] timer_q;
  logic        timing_q;
  logic        cpl_irq_q;
  logic [ 7:0] coal_d;
  logic [15:0] timer_d;
  logic        timing_d;
  logic [ 7:0] coal_next;
  logic        count_hit;
  logic        timer_hit;

  assign coal_next = coal_q + 8'(cpl_ok);
  assign count_hit = cpl_ok && (coal_next >= ((coal_count_i <= 8'd1) ? 8'd1 : coal_count_i));
  assign timer_hit = timing_q && (coal_timer_i != '0) && (timer_q + 1'b1 >= coal_timer_i);

  always_comb begin
    coal_d   = coal_next;
    timer_d  = timer_q;
    timing_d = timing_q;
    if (timing_q) timer_d = timer_q + 1'b1;
    else if (cpl_ok) timing_d = (coal_timer_i != '0);
    if (ring_reset_i || count_hit || timer_hit || coal_error) begin
      coal_d   = '0;
      timer_d  = '0;
      timing_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coal_q    <= '0;
      timer_q   <= '0;
      timing_q  <= 1'b0;
      cpl_irq_q <= 1'b0;
    end else begin
      cpl_irq_q <= count_hit || timer_hit || coal_error;
      coal_q    <= coal_d;
      timer_q   <= timer_d;
      timing_q  <= timing_d;
    end
  end

  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (COAL_STATE_W),
      .GROUP_W(COAL_STATE_W)
  ) u_coal_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    ({coal_d, timer_d, timing_d}),
      .q_i    ({coal_q, timer_q, timing_q}),
      .check_i(1'b1),
      .error_o(coal_error)
  );

  assign cpl_irq_o = cpl_irq_q;

  // IDLE
  // after a stall the fetch and completion writes still owed are abandoned
  assign idle_o = (state == JOB_IDLE) &&
      (bus_stall_i || (fetch_idle && (cpl_count.out == '0) && (cpl_count.stale == '0)));

  // ASSERTIONS
  logic [AXI_ADDR_W-1:4] cpl_addr_of_job;

  assign cpl_addr_of_job = cpl_base + (AXI_ADDR_W - 4)'(run_idx[5:0] & ring_mask);

  // Jobs start in ring order and each gets its completion before the next
  // one starts, so every started job has exactly one completion.
  `CEL_ASSERT(StartAfterCompletion, can_start |-> (cpl_issued_q == cons))
  `CEL_ASSERT(
      CompletionOfRunningJob,
      (state == JOB_CPL_SEND && !flags.stale) |-> (cpl_issued_q == run_idx && cons == run_idx + 1'b1))
  `CEL_ASSERT(OneJobAtATime, (state != JOB_IDLE && !flags.stale) |-> (cons - cpl_issued_q == 7'd1))
  `CEL_ASSERT(ProdBehindIssued, !flags.stopped |-> ((cpl_issued_q - cpl_prod) <= 7'(cpl_count.out)))
  `CEL_ASSERT(EntryFreeAtStart, can_start |-> ((cons - cpl_cons_i) <= 7'(ring_mask)))
  `CEL_ASSERT(HandOverIndex, job_take |-> (job_o.ring_idx == run_idx))
  `CEL_ASSERT(
      CplSumOfRunningJob,
      (state != JOB_IDLE && cpl_sum_done && cpl_sum_match && !flags.stale) |-> (cpl_sum == cpl_addr_of_job))
  `CEL_ASSERT(
      CplAddrOfRunningJob,
      (state == JOB_CPL_SEND && !flags.stale && !check_error) |-> (cpl_addr == cpl_addr_of_job))
  `CEL_ASSERT(CplOutRange, cpl_count.out != '1)
  `CEL_ASSERT(SkipIsNewest, flags.skip |-> (cpl_count.out != '0 || state == JOB_CPL_WAIT))
  `CEL_ASSERT_HANDSHAKE(JobHold, job_valid_o, job_ready_i, job_o, 1'b0)
  `CEL_ASSERT_HANDSHAKE(CplCmdHold, cpl_cmd_valid_o, cpl_cmd_ready_i, cpl_cmd_o, 1'b0)
  // a failed check or a stray of the job changes a waiting record beat
  `CEL_ASSERT_HANDSHAKE(CplBeatHold, cpl_valid_o, cpl_ready_i, cpl_o, check_error || job_stray)
  `CEL_ASSERT(StrayStopsIdleRing, ring_bus_error |=> flags.stopped)
  `CEL_ASSERT(FirstBeatSettled, first_beat_take |-> (send.settle == CPL_SETTLE))
  `CEL_ASSERT(
      StrayRecordStatus,
      (first_beat_take && stray_ends_job && !record_fault) |-> (cpl_o.data[39:32] == ST_BUS_ERROR))
  `CEL_ASSERT(ResultOnlyWhenRunning, result_valid_i |-> (state == JOB_RUN))
  `CEL_ASSERT(FaultStaysWithJob,
              (job_fault && state != JOB_IDLE && !issued) |=> (job_fault || state == JOB_IDLE))
  `CEL_ASSERT(FaultRaised, (check_error && !job_fault) |=> fault_o)
  `CEL_ASSERT(FaultAtHandOver, (job_take && job_fault) |-> fault_o)
  `CEL_ASSERT(RecordComplement,
              (cpl_valid_o && send.beats == 2'd0) |-> (cpl_o.data[55:48] == ~cpl_o.data[39:32]))
  `CEL_ASSERT(FaultRecordStatus,
              (first_beat_take && record_fault) |-> (cpl_o.data[39:32] == ST_FAULT))
  `CEL_ASSERT(FaultRecordBytes,
              (beat_take && send.beats == 2'd1 && record_fault) |-> (cpl_o.data[31:0] == '0))
  `CEL_ASSERT(
      FaultRecordWrittenAgain,
      (issued && record_fault && !send.first_fault && !flags.stale) |=> (state == JOB_CPL_WAIT && job_fault))
endmodule
