// Proof harness of cel_jobq with abstract DMA clients, sequencer, descriptor memory and completion tracker.
module cel_jobq_formal
  import cel_pkg::*;
#(
    parameter int unsigned DESC_PREFETCH = 2,
    parameter int unsigned CPL_OUT_MAX = 12,  // completion writes the DMA holds unanswered
    parameter bit FAIR = 1'b0,  // DMA and write path always ready, for the progress checks
    // the record leaves the W channel two cycles after its last beat is taken
    parameter int unsigned PROGRESS_BOUND = 7,
    // a job that ends at once waits two cycles more for its record address
    parameter int unsigned PROGRESS_BOUND_AT_ONCE = 9,
    localparam int unsigned SLOTS = 4,  // ring sizes 2 and 4
    localparam int unsigned TAG_W = 4  // free tag bits per descriptor
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // firmware
    input  logic                                    enable_i,
    input  logic                                    ring_reset_req_i,
    input  logic        [AXI_ADDR_W-1:0]            ring_base_i,
    input  logic                                    size4_i,
    input  logic        [RING_IDX_W-1:0]            ring_prod_i,
    input  logic        [AXI_ADDR_W-1:0]            cpl_base_i,
    input  logic        [RING_IDX_W-1:0]            cpl_cons_i,
    input  logic                                    abort_valid_i,
    input  logic        [RING_IDX_W-1:0]            abort_idx_i,
    input  logic        [           7:0]            coal_count_i,
    input  logic        [          15:0]            coal_timer_i,
    // descriptor contents firmware may write into slots outside the posted window
    input  logic        [     SLOTS-1:0][TAG_W-1:0] new_tag_i,
    input  logic        [     SLOTS-1:0][      2:0] new_bad_i,
    input  logic        [     SLOTS-1:0]            new_err_i,
    // DMA clients
    input  logic                                    desc_cmd_ready_i,
    input  logic                                    desc_beat_i,
    input  logic        [          63:0]            desc_fill_i,
    input  logic                                    cpl_cmd_ready_i,
    input  logic                                    cpl_ready_i,
    input  logic                                    cpl_resp_i,
    input  logic                                    cpl_error_i,
    input  logic                                    wr_idle_i,
    input  logic                                    stray_i,
    // sequencer
    input  logic                                    job_ready_i,
    input  logic                                    result_offer_i,
    input  job_result_t                             result_i,
    // observed by the simulation testbench
    output logic        [RING_IDX_W-1:0]            ring_cons_o,
    output logic                                    ring_size4_o
);

  // ---------------------------------------------------------------------------
  // DESIGN UNDER PROOF
  // ---------------------------------------------------------------------------
  logic                            enable;
  logic                            ring_reset;
  logic           [           6:0] ring_size;
  logic           [RING_IDX_W-1:0] cpl_prod;
  logic                            cpl_irq;
  logic                            error_irq;
  logic                            stopped;
  logic                            idle;
  logic                            jobq_fault;
  logic                            jobq_corrected;
  logic                            jobq_record_fault;
  logic                            desc_cmd_valid;
  logic                            desc_cmd_ready;
  dma_read_cmd_t                   desc_cmd;
  logic                            desc_valid;
  logic                            desc_ready;
  bs_beat_t                        desc_beat;
  logic                            desc_done;
  logic                            desc_error;
  logic                            cpl_cmd_valid;
  logic                            cpl_cmd_ready;
  dma_write_cmd_t                  cpl_cmd;
  logic                            cpl_valid;
  logic                            cpl_ready;
  bs_beat_t                        cpl_beat;
  logic                            cpl_done;
  logic                            cpl_error;
  logic                            wr_idle;
  logic                            stray;
  logic                            job_valid;
  logic                            job_ready;
  job_t                            job;
  logic                            abort;
  logic                            result_valid;
  logic                            result_ready;
  logic                            cpl_w_idle;

  assign ring_size = size4_i ? 7'd4 : 7'd2;

  cel_jobq #(
      .DESC_PREFETCH(DESC_PREFETCH)
  ) u_jobq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .ring_reset_i    (ring_reset),
      .ring_base_i     (ring_base_i),
      .ring_size_i     (ring_size),
      .ring_prod_i     (ring_prod_i),
      .cpl_base_i      (cpl_base_i),
      .cpl_cons_i      (cpl_cons_i),
      .abort_valid_i   (abort_valid_i),
      .abort_idx_i     (abort_idx_i),
      .coal_count_i    (coal_count_i),
      .coal_timer_i    (coal_timer_i),
      .ring_cons_o     (ring_cons_o),
      .cpl_prod_o      (cpl_prod),
      .cpl_irq_o       (cpl_irq),
      .error_irq_o     (error_irq),
      .stopped_o       (stopped),
      .idle_o          (idle),
      .desc_cmd_valid_o(desc_cmd_valid),
      .desc_cmd_ready_i(desc_cmd_ready),
      .desc_cmd_o      (desc_cmd),
      .desc_valid_i    (desc_valid),
      .desc_ready_o    (desc_ready),
      .desc_i          (desc_beat),
      .desc_done_i     (desc_done),
      .desc_error_i    (desc_error),
      .cpl_cmd_valid_o (cpl_cmd_valid),
      .cpl_cmd_ready_i (cpl_cmd_ready),
      .cpl_cmd_o       (cpl_cmd),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl_beat),
      .cpl_done_i      (cpl_done),
      .cpl_error_i     (cpl_error),
      .cpl_w_idle_i    (cpl_w_idle),
      .w_error_i       (1'b0),
      .wr_idle_i       (wr_idle),
      .bus_error_i     (stray),
      .bus_stall_i     (1'b0),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .abort_o         (abort),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_i        (result_i),
      .fault_o         (jobq_fault),
      .corrected_o     (jobq_corrected),
      .record_fault_o  (jobq_record_fault)
  );

  // ---------------------------------------------------------------------------
  // FIRMWARE RULES
  // ---------------------------------------------------------------------------
  // RING_RESET is written only with the ring disabled and the queue idle.
  assign enable = FAIR ? 1'b1 : enable_i;
  assign ring_reset = ring_reset_req_i && idle && !enable && !FAIR;

  // ring configuration as sampled at the last ring reset
  logic [AXI_ADDR_W-1:6] base_q;
  logic [AXI_ADDR_W-1:0] cpl_base_q;
  logic [           1:0] mask_q;
  logic [RING_IDX_W-1:0] size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q     <= '0;
      cpl_base_q <= '0;
      mask_q     <= 2'd1;
    end else if (ring_reset) begin
      base_q     <= ring_base_i[AXI_ADDR_W-1:6];
      cpl_base_q <= {cpl_base_i[AXI_ADDR_W-1:4], 4'd0};
      mask_q     <= size4_i ? 2'd3 : 2'd1;
    end
  end

  assign size_q = RING_IDX_W'(mask_q) + 1'b1;
  assign ring_size4_o = mask_q[1];

  function automatic logic [1:0] slot_of(input logic [RING_IDX_W-1:0] idx);
    return idx[1:0] & mask_q;
  endfunction

  // The producer index moves forward by at most a ring's worth, and the ring
  // never holds more than RING_SIZE jobs.
  logic [RING_IDX_W-1:0] prod_q;
  logic                  reset_q;  // ring reset in the previous cycle
  logic                  prod_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q  <= '0;
      reset_q <= 1'b0;
    end else begin
      prod_q  <= ring_prod_i;
      reset_q <= ring_reset;
    end
  end

  assign prod_legal = ((ring_prod_i - ring_cons_o) <= size_q) &&
      (reset_q || ((ring_prod_i - prod_q) <= size_q));

  // ---------------------------------------------------------------------------
  // DESCRIPTOR MEMORY
  // ---------------------------------------------------------------------------
  // Each slot holds a tag, the address words whose bits 63:40 are set, and
  // whether reading the slot fails. A slot inside the posted window keeps its
  // contents. Any other slot may change every cycle.
  logic [SLOTS-1:0][TAG_W-1:0] mem_tag_q;
  logic [SLOTS-1:0][      2:0] mem_bad_q;
  logic [SLOTS-1:0]            mem_err_q;
  logic [SLOTS-1:0]            posted;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      posted[s] = RING_IDX_W'((2'(s) - ring_cons_o[1:0]) & mask_q) < (ring_prod_i - ring_cons_o);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (!posted[s]) begin
        mem_tag_q[s] <= new_tag_i[s];
        mem_bad_q[s] <= new_bad_i[s];
        mem_err_q[s] <= new_err_i[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR READ CLIENT
  // ---------------------------------------------------------------------------
  // Reads return in order, eight full beats each, done and error with the
  // last beat.
  localparam int unsigned RD_MAX = DESC_PREFETCH + 1;

  logic [RD_MAX-1:0][1:0] rd_slot_q;
  logic [       2:0]      rd_count_q;
  logic [       2:0]      rd_beat_q;
  logic                   rd_take;
  logic                   rd_pop;
  logic [       1:0]      head_slot;
  logic [       1:0]      rd_slot;

  assign desc_cmd_ready = (FAIR || desc_cmd_ready_i) && (rd_count_q < 3'(RD_MAX));
  assign rd_take = desc_cmd_valid && desc_cmd_ready;
  assign desc_valid = (FAIR || desc_beat_i) && (rd_count_q != '0);
  assign head_slot = rd_slot_q[0];
  assign rd_slot = 2'(desc_cmd.addr[AXI_ADDR_W-1:6] - base_q) & mask_q;
  assign desc_done = desc_valid && desc_ready && desc_beat.last;
  assign desc_error = desc_done && mem_err_q[head_slot];
  assign rd_pop = desc_done;

  always_comb begin
    desc_beat = '{data: desc_fill_i, nbytes: 4'd8, last: (rd_beat_q == 3'd7)};
    unique case (rd_beat_q)
      3'd0: desc_beat.data[63:32] = 32'(mem_tag_q[head_slot]);
      3'd1: desc_beat.data[63:40] = mem_bad_q[head_slot][0] ? 24'd1 : 24'd0;
      3'd3: desc_beat.data[63:40] = mem_bad_q[head_slot][1] ? 24'd1 : 24'd0;
      3'd4: desc_beat.data[63:40] = mem_bad_q[head_slot][2] ? 24'd1 : 24'd0;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
      rd_beat_q  <= '0;
    end else begin
      rd_count_q <= rd_count_q + 3'(rd_take) - 3'(rd_pop);
      if (desc_valid && desc_ready) rd_beat_q <= rd_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pop) begin
      for (int unsigned e = 0; e + 1 < RD_MAX; e++) rd_slot_q[e] <= rd_slot_q[e+1];
    end
    if (rd_take) rd_slot_q[rd_count_q-3'(rd_pop)] <= rd_slot;
  end

  // ---------------------------------------------------------------------------
  // COMPLETION WRITE CLIENT
  // ---------------------------------------------------------------------------
  // A response needs its command and both beats, and comes in order. The
  // newest record's beats leave the W channel in the cycle after its last
  // beat is taken, and it has no response before that. A free exit time left
  // the safety induction undecided after 15 minutes, so longer W waits are
  // left to simulation.
  logic [3:0] cmd_ahead_q;  // commands without a response
  logic [3:0] rec_ahead_q;  // whole records without a response
  logic       wbeat_q;
  logic       rec_in_w_q;  // the newest record has not left the W channel
  logic       cmd_take;
  logic       beat_take;

  assign cpl_cmd_ready = (FAIR || cpl_cmd_ready_i) && (cmd_ahead_q < 4'(CPL_OUT_MAX));
  assign cpl_ready = (FAIR || cpl_ready_i) && (rec_ahead_q < 4'(CPL_OUT_MAX));
  assign cmd_take = cpl_cmd_valid && cpl_cmd_ready;
  assign beat_take = cpl_valid && cpl_ready;
  assign cpl_done = (FAIR || cpl_resp_i) && (cmd_ahead_q != '0) && (rec_ahead_q > 4'(rec_in_w_q));
  assign cpl_w_idle = !rec_in_w_q;
  assign cpl_error = cpl_done && cpl_error_i;
  assign wr_idle = FAIR || wr_idle_i;

  // an R beat or B response that no data command took
  assign stray = !FAIR && stray_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ahead_q <= '0;
      rec_ahead_q <= '0;
      wbeat_q     <= 1'b0;
      rec_in_w_q  <= 1'b0;
    end else begin
      rec_in_w_q  <= beat_take && wbeat_q;
      cmd_ahead_q <= cmd_ahead_q + 4'(cmd_take) - 4'(cpl_done);
      rec_ahead_q <= rec_ahead_q + 4'(beat_take && wbeat_q) - 4'(cpl_done);
      if (beat_take) wbeat_q <= !wbeat_q;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic seq_busy_q;
  logic job_take;
  logic result_take;

  assign job_ready = FAIR || job_ready_i;
  assign job_take = job_valid && job_ready;
  assign result_valid = result_offer_i && seq_busy_q;
  assign result_take = result_valid && result_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seq_busy_q <= 1'b0;
    else if (job_take) seq_busy_q <= 1'b1;
    else if (result_take) seq_busy_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // JOB TRACKER
  // ---------------------------------------------------------------------------
  // A job starts when the head of the prefetch buffer is popped. The started
  // job is owed exactly one completion with the contents of its ring slot.
  typedef struct packed {
    logic                  valid;
    logic [RING_IDX_W-1:0] idx;
    logic [TAG_W-1:0]      tag;
    logic                  bad;        // an address word above 40 bits
    logic                  err;        // the descriptor read failed
    logic                  handed;     // taken by the sequencer
    logic                  result;     // result taken back
    job_status_e           status;
    logic [LEN_W-1:0]      out_bytes;
    logic                  idle;       // wr_idle seen since the result
    logic                  stray;      // stray response while the job ran
    logic                  cmd;        // completion command sent
    logic [1:0]            beats;      // completion beats sent
  } owed_t;

  logic  [RING_IDX_W-1:0] cons_prev_q;
  logic                   start_q;
  logic  [RING_IDX_W-1:0] cpl_next_q;
  logic  [RING_IDX_W-1:0] ok_count_q;
  logic                   failed_q;  // a completion write failed since the ring reset
  owed_t                  owed_q;
  owed_t                  cur;
  owed_t                  owed_d;
  logic                   start;
  logic  [           1:0] start_slot;
  logic                   self_cpl;
  logic                   cpl_due;
  logic                   written;
  logic  [          63:0] record0;
  logic  [          63:0] record1;
  logic  [AXI_ADDR_W-1:0] cpl_addr;

  assign start = u_jobq.can_start;
  assign start_slot = slot_of(ring_cons_o);
  assign cur = owed_q;
  assign self_cpl = cur.err || cur.bad;
  assign cpl_due = cur.valid && (self_cpl || (cur.handed && cur.result));
  // the queue issues a record once both its beats have left the W channel
  assign written = cur.cmd && (cur.beats == 2'd2) && cpl_w_idle;

  always_comb begin
    owed_d = cur;
    if (job_take) owed_d.handed = 1'b1;
    if (result_take) begin
      owed_d.result    = 1'b1;
      owed_d.status    = result_i.status;
      owed_d.out_bytes = result_i.out_bytes;
    end
    // a job that ends at once waits for its record address as well
    if (wr_idle && cpl_due && u_jobq.cpl_sum_done) owed_d.idle = 1'b1;
    if (stray && cur.valid && cur.beats == '0) owed_d.stray = 1'b1;
    if (cmd_take) owed_d.cmd = 1'b1;
    if (beat_take) owed_d.beats = cur.beats + 1'b1;
    if (written || ring_reset) owed_d = '0;
    if (start) begin
      owed_d        = '0;
      owed_d.valid  = 1'b1;
      owed_d.idx    = ring_cons_o;
      owed_d.tag    = mem_tag_q[start_slot];
      owed_d.bad    = |mem_bad_q[start_slot];
      owed_d.err    = mem_err_q[start_slot];
      owed_d.status = ST_OK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_prev_q <= '0;
      start_q     <= 1'b0;
      cpl_next_q  <= '0;
      ok_count_q  <= '0;
      failed_q    <= 1'b0;
      owed_q      <= '0;
    end else begin
      cons_prev_q <= ring_cons_o;
      start_q     <= start;
      owed_q      <= owed_d;
      if (ring_reset) begin
        cpl_next_q <= '0;
        ok_count_q <= '0;
        failed_q   <= 1'b0;
      end else begin
        if (cmd_take) cpl_next_q <= cpl_next_q + 1'b1;
        if (cpl_done && !cpl_error && !failed_q) ok_count_q <= ok_count_q + 1'b1;
        if (cpl_done && cpl_error) failed_q <= 1'b1;
      end
    end
  end

  // A stray response ends the job with BUS_ERROR, unless it faulted or was
  // aborted.
  job_status_e             base_status;
  job_status_e             cpl_status;
  logic        [     31:0] base_tag;
  logic        [LEN_W-1:0] base_bytes;
  logic                    overridden;

  always_comb begin
    base_status = cur.err ? ST_BUS_ERROR : cur.bad ? ST_BAD_JOB : cur.status;
    base_tag = cur.err ? 32'd0 : 32'(cur.tag);
    base_bytes = self_cpl ? '0 : cur.out_bytes;
    overridden = (cur.stray || (stray && cur.valid && cur.beats == '0)) &&
        (base_status != ST_FAULT) && (base_status != ST_ABORTED);
    cpl_status = overridden ? ST_BUS_ERROR : base_status;
    record0 = {8'd0, ~cpl_status, cur.idx[6], cur.idx, cpl_status, base_tag};
    record1 = {32'd0, overridden ? LEN_W'(0) : base_bytes};
  end

  assign cpl_addr = cpl_base_q + AXI_ADDR_W'({slot_of(cur.idx), 4'd0});

  // progress: cycles a due completion has waited to be written
  logic [3:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (!owed_d.valid || stopped) wait_q <= '0;
    else if (cpl_due && !written && wait_q != '1) wait_q <= wait_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // INDUCTION LEMMAS
  // ---------------------------------------------------------------------------
  // Invariants that tie the queue's own state to the models and the tracker.
  // They are proved with the properties and make them inductive.
  localparam int unsigned P = DESC_PREFETCH;
  localparam int unsigned PSLOT_W = $clog2(P);
  localparam logic [D3_W-1:0] JQ_IDLE = D3_CODE[1];
  localparam logic [D3_W-1:0] JQ_OFFER = D3_CODE[2];
  localparam logic [D3_W-1:0] JQ_RUN = D3_CODE[3];
  localparam logic [D3_W-1:0] JQ_CPL_WAIT = D3_CODE[4];
  localparam logic [D3_W-1:0] JQ_CPL_SEND = D3_CODE[5];

  logic [RING_IDX_W-1:0] fetch_idx;
  logic [RING_IDX_W-1:0] fill_idx;
  logic [RING_IDX_W-1:0] ahead;
  logic [RING_IDX_W-1:0] filled;
  logic [      D3_W-1:0] jq_state;
  logic                  lem_config;
  logic                  lem_no_stale;
  logic                  lem_reads;
  logic                  lem_window;
  logic                  lem_buffer_slots;
  logic                  lem_read_slots;
  logic                  lem_entries;
  logic                  lem_fsm;
  logic                  lem_counts;
  logic                  lem_cpl_client;
  logic                  lem_progress;
  logic                  lem_checks;
  logic                  lem_addr_steps;

  assign fetch_idx = u_jobq.u_fetch.count.fetch;
  assign fill_idx = u_jobq.u_fetch.count.fill;
  assign ahead = fetch_idx - ring_cons_o;
  assign filled = fill_idx - ring_cons_o;
  assign jq_state = u_jobq.state;

  assign lem_config = (mask_q == 2'd1 || mask_q == 2'd3) && (u_jobq.ring_mask == 6'(mask_q)) &&
      (u_jobq.ring_base == base_q) &&
      ({u_jobq.cpl_base, 4'd0} == cpl_base_q);

  assign lem_no_stale = !u_jobq.flags.stale && (u_jobq.cpl_count.stale == '0) &&
      (u_jobq.u_fetch.count.stale == '0) && !(u_jobq.u_fetch.count.req && u_jobq.u_fetch.count.req_stale);

  assign lem_reads = (u_jobq.u_fetch.count.out == rd_count_q) && (u_jobq.u_fetch.count.beat == rd_beat_q) &&
      (rd_count_q != '0 || rd_beat_q == '0);

  assign lem_window = (ahead <= RING_IDX_W'(P)) && (filled <= ahead) &&
      (ahead <= ring_prod_i - ring_cons_o) &&
      (fetch_idx - fill_idx == RING_IDX_W'(rd_count_q) + RING_IDX_W'(u_jobq.u_fetch.count.req));

  assign lem_buffer_slots = (32'(u_jobq.u_fetch.count.head_slot) == 32'(ring_cons_o) % P) &&
      (32'(u_jobq.u_fetch.count.fill_slot) == 32'(fill_idx) % P);

  always_comb begin
    lem_read_slots = !u_jobq.u_fetch.count.req ||
        (u_jobq.u_fetch.req_addr_q == {base_q + 34'(slot_of(fetch_idx - 1'b1)), 6'd0});
    for (int unsigned e = 0; e < RD_MAX; e++) begin
      if (3'(e) < rd_count_q && rd_slot_q[e] != slot_of(fill_idx + RING_IDX_W'(e))) begin
        lem_read_slots = 1'b0;
      end
    end
  end

  // parity groups of a prefetch entry that the beats so far have written
  function automatic logic [7:0] groups_written(input logic [2:0] beats);
    groups_written = '0;
    if (beats > 3'd0) groups_written = groups_written | 8'b0100_0001;
    if (beats > 3'd1) groups_written = groups_written | 8'b0000_0010;
    if (beats > 3'd2) groups_written = groups_written | 8'b0000_1100;
    if (beats > 3'd3) groups_written = groups_written | 8'b0001_0000;
    if (beats > 3'd4) groups_written = groups_written | 8'b0010_0000;
    if (beats > 3'd5) groups_written = groups_written | 8'b1000_0000;
  endfunction

  logic [7:0] entry_parity_bad[P];

  always_comb begin
    for (int unsigned e = 0; e < P; e++) begin
      entry_parity_bad[e] = u_jobq.u_fetch.entry_q[e].parity ^ {
        ^u_jobq.u_fetch.entry_q[e].desc.pk_len,
        ^u_jobq.u_fetch.entry_q[e].desc.tag,
        ^u_jobq.u_fetch.entry_q[e].desc.pk_addr,
        ^u_jobq.u_fetch.entry_q[e].desc.sig_addr,
        ^u_jobq.u_fetch.entry_q[e].desc.sig_len,
        ^u_jobq.u_fetch.entry_q[e].desc.msg_len,
        ^u_jobq.u_fetch.entry_q[e].desc.msg_addr,
        ^{
          u_jobq.u_fetch.entry_q[e].desc.opcode,
          u_jobq.u_fetch.entry_q[e].desc.flags,
          u_jobq.u_fetch.entry_q[e].desc.set,
          u_jobq.u_fetch.entry_q[e].desc.slot
        }
      };
    end
  end

  always_comb begin
    lem_entries = 1'b1;
    for (int unsigned k = 0; k < P; k++) begin
      automatic logic [RING_IDX_W-1:0] idx = ring_cons_o + RING_IDX_W'(k);
      automatic logic [1:0] slot = slot_of(idx);
      automatic int unsigned e = 32'(idx) % P;
      if (RING_IDX_W'(k) < filled) begin
        if (u_jobq.u_fetch.entry_q[e].desc.tag != 32'(mem_tag_q[slot]) ||
            u_jobq.u_fetch.entry_q[e].bus_error != mem_err_q[slot] ||
            u_jobq.u_fetch.entry_q[e].bad_addr != |mem_bad_q[slot] ||
            u_jobq.u_fetch.entry_q[e].bus_error_copy != mem_err_q[slot] ||
            (!mem_err_q[slot] && (u_jobq.u_fetch.entry_q[e].bad_addr_copy != |mem_bad_q[slot] ||
                                  entry_parity_bad[e] != '0))) begin
          lem_entries = 1'b0;
        end
      end else if (RING_IDX_W'(k) == filled && rd_count_q != '0 && rd_beat_q != '0) begin
        if (u_jobq.u_fetch.entry_q[e].desc.tag != 32'(mem_tag_q[slot]) ||
            u_jobq.u_fetch.entry_q[e].bus_error || u_jobq.u_fetch.entry_q[e].bus_error_copy ||
            u_jobq.u_fetch.entry_q[e].bad_addr_copy != u_jobq.u_fetch.entry_q[e].bad_addr ||
            (entry_parity_bad[e] & groups_written(
                rd_beat_q
            )) != '0 || u_jobq.u_fetch.entry_q[e].bad_addr !=
                ((rd_beat_q > 3'd1 && mem_bad_q[slot][0]) || (rd_beat_q > 3'd3 && mem_bad_q[slot][1]
                 ) || (rd_beat_q > 3'd4 && mem_bad_q[slot][2]))) begin
          lem_entries = 1'b0;
        end
      end
    end
  end

  always_comb begin
    lem_fsm = 1'b1;
    unique case (jq_state)
      JQ_IDLE: lem_fsm = !cur.valid || u_jobq.flags.stopped;
      JQ_OFFER:
      lem_fsm = cur.valid && !cur.handed && !self_cpl && !cur.result && !cur.idle && !cur.cmd &&
          cur.beats == '0 && job.ring_idx == cur.idx && job.tag == 32'(cur.tag);
      JQ_RUN:
      lem_fsm = cur.valid && cur.handed && !cur.result && !self_cpl && !cur.cmd &&
          cur.beats == '0 && !cur.idle;
      JQ_CPL_WAIT: lem_fsm = cpl_due && !cur.cmd && cur.beats == '0 && !cur.idle;
      JQ_CPL_SEND:
      lem_fsm = cpl_due && cur.idle && (cur.cmd == u_jobq.send.cmd_sent) &&
          (cur.beats == u_jobq.send.beats) && (cur.beats != 2'd2 || cur.cmd);
      default: lem_fsm = 1'b0;
    endcase
    if (cur.valid && (u_jobq.run_idx != cur.idx || ring_cons_o != cur.idx + 1'b1)) lem_fsm = 1'b0;
    if (cur.valid && (jq_state == JQ_CPL_WAIT || jq_state == JQ_CPL_SEND) &&
        (u_jobq.status_q != base_status || u_jobq.out_bytes_q != base_bytes)) begin
      lem_fsm = 1'b0;
    end
    if (cur.valid && jq_state != JQ_IDLE && u_jobq.job_bus_error_q != cur.stray) lem_fsm = 1'b0;
    if (cur.valid && jq_state == JQ_CPL_SEND && {u_jobq.cpl_addr, 4'd0} != cpl_addr) lem_fsm = 1'b0;
    if ((jq_state == JQ_CPL_SEND) ? (((u_jobq.send.settle != '0) != u_jobq.send.cmd_sent) ||
                                     (u_jobq.send.beats != '0 && u_jobq.send.settle != 2'd3)) :
        (u_jobq.send.settle != '0)) begin
      lem_fsm = 1'b0;
    end
    if (seq_busy_q != (cur.valid && cur.handed && !cur.result)) lem_fsm = 1'b0;
    if (rec_in_w_q && !(jq_state == JQ_CPL_SEND && cur.beats == 2'd2 && cur.cmd)) lem_fsm = 1'b0;
    if (rec_in_w_q && (rec_ahead_q == '0 || wbeat_q)) lem_fsm = 1'b0;
    if (seq_busy_q && jq_state != JQ_RUN) lem_fsm = 1'b0;
    if (cur.idle && !cpl_due) lem_fsm = 1'b0;
    if (!cur.valid && cur != '0) lem_fsm = 1'b0;
    if (jq_state != JQ_CPL_SEND && (u_jobq.send.cmd_sent || u_jobq.send.beats != '0))
      lem_fsm = 1'b0;
    if (jq_state != JQ_CPL_SEND && (cur.cmd || cur.beats != '0)) lem_fsm = 1'b0;
    if (cur.beats == 2'd3 || u_jobq.send.beats == 2'd3) lem_fsm = 1'b0;
    if (cur.valid && jq_state != JQ_IDLE && u_jobq.tag_q != (cur.err ? 32'd0 : 32'(cur.tag))) begin
      lem_fsm = 1'b0;
    end
  end

  assign lem_counts = (cpl_next_q == (cur.valid ? cur.idx + RING_IDX_W'(cur.cmd) : ring_cons_o)) &&
      (u_jobq.cpl_issued_q == (cur.valid ? cur.idx : ring_cons_o)) &&
      (cons_prev_q + RING_IDX_W'(start_q) == ring_cons_o || reset_q) &&
      (!reset_q || (ring_cons_o == '0 && !cur.valid));

  assign lem_cpl_client = (u_jobq.cpl_count.out == cmd_ahead_q) &&
      (cmd_ahead_q <= 4'(CPL_OUT_MAX)) && (rec_ahead_q <= 4'(CPL_OUT_MAX)) &&
      (rec_ahead_q + 4'(cur.cmd) == cmd_ahead_q + 4'(cur.beats == 2'd2)) &&
      (wbeat_q == (cur.beats == 2'd1)) && (u_jobq.flags.failed == failed_q);

  // The address steps of the queue and of the prefetch match the running job
  // and the next read once their inputs have settled.
  localparam int unsigned CPL_HIGH_LSB = 25;

  logic [                      6:0] cpl_low_exp;
  logic [                     15:0] cpl_mid_exp;
  logic [AXI_ADDR_W-1:CPL_HIGH_LSB] cpl_high_exp;

  assign cpl_low_exp  = {1'b0, cpl_base_q[9:4]} + 7'(slot_of(cur.idx));
  assign cpl_mid_exp  = {1'b0, cpl_base_q[CPL_HIGH_LSB-1:10]} + 16'(cpl_low_exp[6]);
  assign cpl_high_exp = cpl_base_q[AXI_ADDR_W-1:CPL_HIGH_LSB] + 15'(cpl_mid_exp[15]);

  always_comb begin
    lem_addr_steps = (u_jobq.cpl_sum_wait_q[0] == start_q) &&
        (u_jobq.cpl_low_copy_q == u_jobq.cpl_low_q) && (u_jobq.cpl_mid_copy_q == u_jobq.cpl_mid_q) &&
        (u_jobq.cpl_high_copy_q == u_jobq.cpl_high_q) &&
        (u_jobq.u_fetch.req_addr_copy_q == u_jobq.u_fetch.req_addr_q) &&
        (u_jobq.u_fetch.req_addr_parity_q == ^u_jobq.u_fetch.req_addr_q) &&
        (u_jobq.u_fetch.fetch_low_copy_q == u_jobq.u_fetch.fetch_low_q) &&
        (u_jobq.u_fetch.base_mid_next_copy_q == u_jobq.u_fetch.base_mid_next_q) &&
        (u_jobq.u_fetch.base_high_next_copy_q == u_jobq.u_fetch.base_high_next_q);
    if (cur.valid && jq_state != JQ_IDLE) begin
      if (u_jobq.cpl_low_q != cpl_low_exp) lem_addr_steps = 1'b0;
      if (!u_jobq.cpl_sum_wait_q[0] && u_jobq.cpl_mid_q != cpl_mid_exp) lem_addr_steps = 1'b0;
      if (u_jobq.cpl_sum_done && u_jobq.cpl_high_q != cpl_high_exp) lem_addr_steps = 1'b0;
    end
    if (u_jobq.u_fetch.count.moved == '0 && !u_jobq.u_fetch.count.req &&
        u_jobq.u_fetch.fetch_low_q != {1'b0, base_q[11:6]} + 7'(slot_of(
            fetch_idx
        ))) begin
      lem_addr_steps = 1'b0;
    end
    if (!u_jobq.u_fetch.count.moved[0] &&
        u_jobq.u_fetch.base_mid_next_q != {1'b0, base_q[25:12]} + 15'd1) begin
      lem_addr_steps = 1'b0;
    end
    if (u_jobq.u_fetch.count.moved == '0 &&
        u_jobq.u_fetch.base_high_next_q != base_q[AXI_ADDR_W-1:12] + 28'd1) begin
      lem_addr_steps = 1'b0;
    end
    if (cur.valid && !self_cpl && jq_state == JQ_CPL_WAIT && !u_jobq.cpl_sum_done) begin
      lem_addr_steps = 1'b0;
    end
    if (jq_state == JQ_RUN && u_jobq.cpl_sum_wait_q[0]) lem_addr_steps = 1'b0;
  end

  // with no upset every check of the queue passes and no fault is pending
  assign lem_checks = !u_jobq.check_error && !u_jobq.job_fault_q && !u_jobq.job_fault_copy_q &&
      !u_jobq.run_idx_error && !u_jobq.cpl_addr_error && !u_jobq.flags.skip && !u_jobq.send.w_failed;

  // with the environment always ready, the completion path runs without a stall
  logic [3:0] at_once_wait;

  assign at_once_wait = self_cpl ? 4'(PROGRESS_BOUND_AT_ONCE - PROGRESS_BOUND) : 4'd0;

  always_comb begin
    lem_progress = (cmd_ahead_q <= 4'd1) && (rec_ahead_q <= 4'd1);
    if (stopped) begin
      if (wait_q != '0) lem_progress = 1'b0;
    end else if (jq_state == JQ_CPL_SEND) begin
      if (wait_q != 4'd1 + at_once_wait + 4'(u_jobq.send.settle) + 4'(cur.beats) +
                    4'(cur.beats == 2'd2 && !rec_in_w_q))
        lem_progress = 1'b0;
    end else if (jq_state == JQ_CPL_WAIT && self_cpl) begin
      // cycles waited so far for the address steps
      if (u_jobq.cpl_sum_wait_q[0]) lem_progress = lem_progress && (wait_q == 4'd0);
      else if (u_jobq.cpl_sum_wait_q[1]) lem_progress = lem_progress && (wait_q == 4'd1);
      else lem_progress = lem_progress && (wait_q == 4'd2);
    end else if (wait_q != '0) begin
      lem_progress = 1'b0;
    end
    if (!FAIR) lem_progress = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Each check has a twin below: an immediate assertion for the proof and a
  // concurrent one for the simulator.
  logic chk_start_next;
  logic chk_start_alone;
  logic chk_read_ring;
  logic chk_read_posted;
  logic chk_reads_bounded;
  logic chk_offer_owed;
  logic chk_hand_over;
  logic chk_result_owed;
  logic chk_cpl_in_order;
  logic chk_cpl_owed;
  logic chk_cpl_after_idle;
  logic chk_cpl_addr;
  logic chk_beat_owed;
  logic chk_beat_record;
  logic chk_reset_clean;
  logic chk_prod_count;
  logic chk_cons_cleared;
  logic chk_abort_running;
  logic chk_progress;
  logic chk_no_fault;

  assign chk_start_next = reset_q || (ring_cons_o == cons_prev_q + RING_IDX_W'(start_q));
  assign chk_start_alone = !start || !owed_q.valid;
  assign chk_read_ring = !rd_take ||
      ((desc_cmd.addr[5:0] == '0) && (desc_cmd.len == LEN_W'(JOB_DESC_BYTES)) &&
       (RING_IDX_W'(desc_cmd.addr[AXI_ADDR_W-1:6] - base_q) < size_q));
  assign chk_read_posted = !rd_take || posted[rd_slot];
  assign chk_reads_bounded = rd_count_q <= 3'(DESC_PREFETCH);
  assign chk_offer_owed = !job_valid || (cur.valid && !cur.handed && !self_cpl);
  assign chk_hand_over = !job_take || ((job.ring_idx == cur.idx) && (job.tag == 32'(cur.tag)));
  assign chk_result_owed = !result_take || (cur.valid && cur.handed && !cur.result);
  assign chk_cpl_in_order = !cmd_take || (cur.idx == cpl_next_q);
  assign chk_cpl_owed = !cmd_take || (cpl_due && !cur.cmd);
  assign chk_cpl_after_idle = !(cmd_take || beat_take) || owed_q.idle;
  assign chk_cpl_addr = !cmd_take ||
      ((cpl_cmd.addr == cpl_addr) && (cpl_cmd.len == LEN_W'(CPL_BYTES)));
  assign chk_beat_owed = !beat_take || (cpl_due && cur.beats != 2'd2);
  assign chk_beat_record = !beat_take || ((cpl_beat.nbytes == 4'd8) &&
      ((cur.beats == 2'd0) ? (!cpl_beat.last && cpl_beat.data == record0) :
                             (cpl_beat.last && cpl_beat.data == record1)));
  assign chk_reset_clean = !ring_reset || !cur.valid || stopped;
  assign chk_prod_count = cpl_prod == ok_count_q;
  assign chk_cons_cleared = !reset_q || (ring_cons_o == '0);
  assign chk_abort_running = !abort ||
      (cur.valid && cur.handed && !cur.result && abort_idx_i == cur.idx);
  assign chk_progress = !FAIR ||
      (wait_q <= (self_cpl ? 4'(PROGRESS_BOUND_AT_ONCE) : 4'(PROGRESS_BOUND)));
  assign chk_no_fault = !jobq_fault;

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (rst_ni) assume (prod_legal);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      StartNext : assert (chk_start_next);
      StartAlone : assert (chk_start_alone);
      ReadRing : assert (chk_read_ring);
      ReadPosted : assert (chk_read_posted);
      ReadsBounded : assert (chk_reads_bounded);
      OfferOwed : assert (chk_offer_owed);
      HandOver : assert (chk_hand_over);
      ResultOwed : assert (chk_result_owed);
      CplInOrder : assert (chk_cpl_in_order);
      CplOwed : assert (chk_cpl_owed);
      CplAfterIdle : assert (chk_cpl_after_idle);
      CplAddr : assert (chk_cpl_addr);
      BeatOwed : assert (chk_beat_owed);
      BeatRecord : assert (chk_beat_record);
      ResetClean : assert (chk_reset_clean);
      ProdCount : assert (chk_prod_count);
      ConsCleared : assert (chk_cons_cleared);
      AbortRunning : assert (chk_abort_running);
      Progress : assert (chk_progress);
      NoFault : assert (chk_no_fault);
      LemConfig : assert (lem_config);
      LemNoStale : assert (lem_no_stale);
      LemReads : assert (lem_reads);
      LemWindow : assert (lem_window);
      LemBufferSlots : assert (lem_buffer_slots);
      LemReadSlots : assert (lem_read_slots);
      LemEntries : assert (lem_entries);
      LemFsm : assert (lem_fsm);
      LemCounts : assert (lem_counts);
      LemCplClient : assert (lem_cpl_client);
      LemProgress : assert (lem_progress);
      LemChecks : assert (lem_checks);
      LemAddrSteps : assert (lem_addr_steps);
    end
  end

  // reachability of the cases the properties speak about
  always @(posedge clk_i) begin
    if (rst_ni) begin
      CoverHanded : cover (written && cur.handed);
      CoverBusError : cover (written && cur.err);
      CoverBadJob : cover (written && cur.bad && !cur.err);
      CoverBackToBack : cover (written && cur.handed && cur.idx == 7'd1);
      CoverSize4 : cover (written && mask_q == 2'd3);
      CoverTwoAhead : cover (filled == 7'd2);
      CoverRewind : cover (u_jobq.u_fetch.rewind);
      CoverDropped : cover (ring_reset && cur.valid && stopped);
      CoverAbort : cover (abort);
      CoverStray : cover (written && cur.handed && overridden);
    end
  end
`else
  // concurrent twins for the simulator
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); StartNextSva :
  assert property (!$past(
      ring_reset
  ) |-> ring_cons_o == $past(
      ring_cons_o
  ) + RING_IDX_W'($past(
      start
  )));
  StartAloneSva :
  assert property (start |-> !owed_q.valid);
  ReadRingSva :
  assert property (rd_take |-> desc_cmd.addr[5:0] == '0 && desc_cmd.len == LEN_W'(JOB_DESC_BYTES) &&
                   RING_IDX_W'(desc_cmd.addr[AXI_ADDR_W-1:6] - base_q) < size_q);
  ReadPostedSva :
  assert property (rd_take |-> posted[rd_slot]);
  ReadsBoundedSva :
  assert property (rd_count_q <= 3'(DESC_PREFETCH));
  OfferOwedSva :
  assert property (job_valid |-> cur.valid && !cur.handed && !self_cpl);
  HandOverSva :
  assert property (job_take |-> job.ring_idx == cur.idx && job.tag == 32'(cur.tag));
  ResultOwedSva :
  assert property (result_take |-> cur.valid && cur.handed && !cur.result);
  CplInOrderSva :
  assert property (cmd_take |-> cur.idx == cpl_next_q);
  CplOwedSva :
  assert property (cmd_take |-> cpl_due && !cur.cmd);
  CplAfterIdleSva :
  assert property ((cmd_take || beat_take) |-> owed_q.idle);
  CplAddrSva :
  assert property (cmd_take |-> cpl_cmd.addr == cpl_addr && cpl_cmd.len == LEN_W'(CPL_BYTES));
  BeatOwedSva :
  assert property (beat_take |-> cpl_due && cur.beats != 2'd2);
  BeatRecordSva :
  assert property (beat_take |-> cpl_beat.nbytes == 4'd8 &&
                   (cur.beats == 2'd0 ? (!cpl_beat.last && cpl_beat.data == record0) :
                                        (cpl_beat.last && cpl_beat.data == record1)));
  ResetCleanSva :
  assert property (ring_reset |-> !cur.valid || stopped);
  ProdCountSva :
  assert property (cpl_prod == ok_count_q);
  ConsClearedSva :
  assert property (ring_reset |=> ring_cons_o == '0);
  AbortRunningSva :
  assert property (abort |-> cur.valid && cur.handed && !cur.result && abort_idx_i == cur.idx);
  NoFaultSva :
  assert property (!jobq_fault);
  if (FAIR) begin : g_progress
    ProgressSva :
    assert property (disable iff (!rst_ni || stopped)
                     (cpl_due && !self_cpl) |-> ##[0:PROGRESS_BOUND] written);
    ProgressAtOnceSva :
    assert property (disable iff (!rst_ni || stopped)
                     (cpl_due && self_cpl) |-> ##[0:PROGRESS_BOUND_AT_ONCE] written);
  end

  // the firmware rule on the producer index is the testbench's to keep
  ProdLegalSva :
  assert property (prod_legal);
`endif

endmodule
