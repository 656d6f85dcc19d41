// Unit testbench of cel_jobq with cel_dma, the AXI memory model and a behavioural sequencer.
module tb #(
    parameter int unsigned PREFETCH = 4
);
  import cel_pkg::*;
  import tb_axi_pkg::*;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // RING REGISTERS
  logic                  enable;
  logic                  ring_reset;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [           6:0] ring_size;
  logic [RING_IDX_W-1:0] ring_prod;
  logic [AXI_ADDR_W-1:0] cpl_base;
  logic [RING_IDX_W-1:0] cpl_cons;
  logic                  abort_valid;
  logic [RING_IDX_W-1:0] abort_idx;
  logic [           7:0] coal_count;
  logic [          15:0] coal_timer;
  logic [RING_IDX_W-1:0] ring_cons;
  logic [RING_IDX_W-1:0] cpl_prod;
  logic cpl_irq, error_irq, stopped, jobq_idle, jobq_fault, jobq_corrected, jobq_record_fault;

  // JOBQ TO DMA
  logic desc_cmd_valid, desc_cmd_ready, desc_valid, desc_ready, desc_done, desc_error;
  dma_read_cmd_t desc_cmd;
  bs_beat_t desc_beat;
  logic cpl_cmd_valid, cpl_cmd_ready, cpl_valid, cpl_ready, cpl_done, cpl_error, wr_idle;
  logic cpl_w_idle, w_error;
  dma_write_cmd_t cpl_cmd;
  bs_beat_t cpl_beat;

  // JOBQ TO SEQUENCER
  logic job_valid, job_ready, job_abort, result_valid, result_ready;
  job_t job;
  job_result_t result;

  // SEQUENCER DATA WRITES
  logic wr_cmd_valid, wr_cmd_ready, wr_valid, wr_ready, wr_done, wr_error, dma_idle;
  logic dma_bus_error;
  dma_write_cmd_t wr_cmd;
  bs_beat_t wr_beat;

  // AXI
  logic [3:0] awid, arid, bid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen, wstrb;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [63:0] wdata, rdata;

  cel_jobq #(
      .DESC_PREFETCH(PREFETCH)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .ring_reset_i    (ring_reset),
      .ring_base_i     (ring_base),
      .ring_size_i     (ring_size),
      .ring_prod_i     (ring_prod),
      .cpl_base_i      (cpl_base),
      .cpl_cons_i      (cpl_cons),
      .abort_valid_i   (abort_valid),
      .abort_idx_i     (abort_idx),
      .coal_count_i    (coal_count),
      .coal_timer_i    (coal_timer),
      .ring_cons_o     (ring_cons),
      .cpl_prod_o      (cpl_prod),
      .cpl_irq_o       (cpl_irq),
      .error_irq_o     (error_irq),
      .stopped_o       (stopped),
      .idle_o          (jobq_idle),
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
      .w_error_i       (w_error),
      .wr_idle_i       (wr_idle),
      .bus_error_i     (dma_bus_error),
      .bus_stall_i     (1'b0),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .abort_o         (job_abort),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_i        (result),
      .fault_o         (jobq_fault),
      .corrected_o     (jobq_corrected),
      .record_fault_o  (jobq_record_fault)
  );

  cel_dma u_dma (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .abort_i         (1'b0),
      .bus_bound_i     (BOUND_RESET),
      .desc_cmd_valid_i(desc_cmd_valid),
      .desc_cmd_ready_o(desc_cmd_ready),
      .desc_cmd_i      (desc_cmd),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_o          (desc_beat),
      .desc_done_o     (desc_done),
      .desc_error_o    (desc_error),
      .rd_cmd_valid_i  (1'b0),
      .rd_cmd_ready_o  (),
      .rd_cmd_i        ('0),
      .rd_shake_valid_o(),
      .rd_shake_ready_i(1'b1),
      .rd_shake_o      (),
      .rd_pack_valid_o (),
      .rd_pack_ready_i (1'b1),
      .rd_pack_o       (),
      .rd_done_o       (),
      .rd_error_o      (),
      .cpl_cmd_valid_i (cpl_cmd_valid),
      .cpl_cmd_ready_o (cpl_cmd_ready),
      .cpl_cmd_i       (cpl_cmd),
      .cpl_valid_i     (cpl_valid),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl_beat),
      .cpl_done_o      (cpl_done),
      .cpl_error_o     (cpl_error),
      .cpl_w_idle_o    (cpl_w_idle),
      .wr_cmd_valid_i  (wr_cmd_valid),
      .wr_cmd_ready_o  (wr_cmd_ready),
      .wr_cmd_i        (wr_cmd),
      .wr_valid_i      (wr_valid),
      .wr_ready_o      (wr_ready),
      .wr_i            (wr_beat),
      .wr_done_o       (wr_done),
      .wr_error_o      (wr_error),
      .wr_idle_o       (wr_idle),
      .idle_o          (dma_idle),
      .bus_wait_o      (),
      .bus_error_o     (dma_bus_error),
      .stall_o         (),
      .abandoned_o     (),
      .w_error_o       (w_error),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready)
  );

  tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  // FIRMWARE VIEW OF THE RING
  typedef enum int {
    KIND_NORMAL,
    KIND_BAD_ADDR,
    KIND_BUS_ERROR
  } kind_e;

  typedef struct {
    kind_e kind;
    logic [7:0] bytes[64];
    bit answered;
    bit stray;  // a stray response arrived while the job ran
    bit upset;  // a checked bit of the job queue flipped while its completion waited
    bit tag_upset;  // that bit was part of the tag or its parity
    bit desc_upset;  // a bit of its prefetched descriptor flipped, so it is never handed over
    job_status_e status;
    logic [31:0] out_bytes;
  } slot_t;

  slot_t                        ring             [128];  // by free-running index
  int unsigned                  errors;
  int unsigned                  completions;
  int unsigned                  handed;
  int unsigned                  irq_pulses;
  int unsigned                  expected_irqs;
  int unsigned                  aborts;
  int unsigned                  max_ahead;
  int unsigned                  error_irqs;
  logic        [RING_IDX_W-1:0] fw_prod;
  logic        [RING_IDX_W-1:0] fw_cpl_cons;
  int unsigned                  size;
  bit                           consume;
  bit                           check_coalescing;
  string                        test_name;

  function automatic void fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  function automatic logic [39:0] desc_addr(input logic [6:0] idx);
    return ring_base + 40'(64 * (idx % size));
  endfunction

  function automatic logic [39:0] cpl_addr(input logic [6:0] idx);
    return cpl_base + 40'(16 * (idx % size));
  endfunction

  function automatic logic [63:0] field(input logic [6:0] idx, input int offset, input int bytes);
    logic [63:0] v;
    v = '0;
    for (int k = 0; k < bytes; k++) v[8*k+:8] = ring[idx].bytes[offset+k];
    return v;
  endfunction

  // post one descriptor at the producer index
  task automatic post(input kind_e kind);
    logic [6:0] idx;
    idx = fw_prod;
    ring[idx].kind = kind;
    ring[idx].answered = 0;
    ring[idx].stray = 0;
    ring[idx].upset = 0;
    ring[idx].tag_upset = 0;
    ring[idx].desc_upset = 0;
    for (int k = 0; k < 64; k++) ring[idx].bytes[k] = 8'(rnd());
    ring[idx].bytes[0] = 8'(rnd_range(1, 6));
    // address bits 63:40 clear, or one byte of them set for a bad address
    for (int k = 13; k < 16; k++) ring[idx].bytes[k] = 0;
    for (int k = 29; k < 32; k++) ring[idx].bytes[k] = 0;
    for (int k = 37; k < 40; k++) ring[idx].bytes[k] = 0;
    if (kind == KIND_BAD_ADDR) begin
      int high[3] = '{13, 29, 37};
      ring[idx].bytes[high[rnd_range(0, 2)]+rnd_range(0, 2)] = 8'(rnd_range(1, 255));
    end
    for (int i = u_mem.err_ranges.size() - 1; i >= 0; i--) begin
      if (u_mem.err_ranges[i].lo >= desc_addr(
              idx
          ) && u_mem.err_ranges[i].lo < desc_addr(
              idx
          ) + 40'd64)
        u_mem.err_ranges.delete(i);
    end
    for (int k = 0; k < 64; k++) u_mem.mem[desc_addr(idx)+40'(k)] = ring[idx].bytes[k];
    if (kind == KIND_BUS_ERROR) begin
      u_mem.err_ranges.push_back('{lo: desc_addr(idx) + 40'(8 * rnd_range(0, 7)), hi: 0,
                                 resp: 2'b10});
      u_mem.err_ranges[$].hi = u_mem.err_ranges[$].lo + 40'd1;
    end
    fw_prod = fw_prod + 1'b1;
  endtask

  function automatic int unsigned ring_room();
    return size - 32'(7'(fw_prod - ring_cons));
  endfunction

  // SEQUENCER MODEL
  typedef enum int {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_WRITE,
    SEQ_RESULT
  } seq_state_e;

  seq_state_e         seq_state;
  logic        [ 6:0] seq_idx;
  logic        [ 6:0] next_hand;
  int unsigned        seq_left;
  bit                 seq_aborted;
  int unsigned        wr_bytes_left;
  logic        [39:0] scratch;
  int unsigned        seq_ready_pct;
  bit                 hold_ready;  // the sequencer takes no job

  task automatic check_job(input job_t j);
    logic [6:0] i;
    i = j.ring_idx;
    // descriptors that fail before hand-over are completed by the queue itself
    while (next_hand != fw_prod && (ring[next_hand].kind != KIND_NORMAL || ring[next_hand].desc_upset))
      next_hand = next_hand + 1'b1;
    if (i != next_hand) fail($sformatf("job %0d handed, expected %0d", i, next_hand));
    if (ring[i].kind != KIND_NORMAL)
      fail($sformatf("job %0d of kind %0d handed over", i, ring[i].kind));
    if (7'(i - cpl_cons) >= 7'(size))
      fail($sformatf("job %0d handed with completion entry busy", i));
    // a job flagged while offered is ended by the sequencer with FAULT
    if (ring[i].upset) return;
    if (j.opcode != field(
            i, 0, 1
        ) || j.flags != field(
            i, 1, 1
        ) || j.set != field(
            i, 2, 1
        ) || j.slot != field(
            i, 3, 1
        ) || j.tag != field(
            i, 4, 4
        ) || j.msg_addr != field(
            i, 8, 5
        ) || j.msg_len != field(
            i, 16, 4
        ) || j.sig_len != field(
            i, 20, 4
        ) || j.sig_addr != field(
            i, 24, 5
        ) || j.pk_addr != field(
            i, 32, 5
        ) || j.pk_len != field(
            i, 40, 4
        )) begin
      fail($sformatf("job %0d decoded wrongly", i));
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= SEQ_IDLE;
      job_ready <= 1'b0;
      result_valid <= 1'b0;
      wr_cmd_valid <= 1'b0;
      wr_valid <= 1'b0;
    end else begin
      if (job_abort) begin
        if (seq_state == SEQ_IDLE) fail("abort with no running job");
        seq_aborted = 1;
        aborts++;
      end
      case (seq_state)
        SEQ_IDLE: begin
          if (job_valid && job_ready) begin
            check_job(job);
            seq_idx   = job.ring_idx;
            next_hand = job.ring_idx + 1'b1;
            handed++;
            seq_left = chance(20) ? rnd_range(100, 600) : rnd_range(0, 60);
            seq_aborted = 0;
            seq_state <= SEQ_RUN;
            job_ready <= 1'b0;
          end else begin
            job_ready <= !hold_ready && chance(seq_ready_pct);
          end
        end
        SEQ_RUN: begin
          if (seq_left != 0 && !seq_aborted) begin
            seq_left--;
          end else if (!seq_aborted && chance(50)) begin
            wr_bytes_left = rnd_range(1, 400);
            wr_cmd <= '{addr: scratch + 40'(rnd_range(0, 7)), len: wr_bytes_left, zero: 1'b0};
            wr_cmd_valid <= 1'b1;
            seq_state <= SEQ_WRITE;
          end else begin
            seq_state <= SEQ_RESULT;
          end
        end
        SEQ_WRITE: begin
          if (wr_cmd_valid && wr_cmd_ready) wr_cmd_valid <= 1'b0;
          if (wr_valid && wr_ready) wr_bytes_left -= wr_beat.nbytes;
          if (wr_bytes_left == 0) begin
            wr_valid <= 1'b0;
            if (!wr_cmd_valid || wr_cmd_ready) seq_state <= SEQ_RESULT;
          end else if (!wr_valid || wr_ready) begin
            wr_valid <= chance(70);
            wr_beat <= '{
                data: {rnd(), rnd()},
                nbytes: (wr_bytes_left >= 8) ? 4'd8 : 4'(wr_bytes_left),
                last: (wr_bytes_left <= 8)
            };
          end
        end
        SEQ_RESULT: begin
          if (result_valid && result_ready) begin
            result_valid <= 1'b0;
            seq_state <= SEQ_IDLE;
          end else if (!result_valid) begin
            job_status_e st;
            logic [31:0] outb;
            st   = seq_aborted ? ST_ABORTED : job_status_e'(rnd_range(0, 7));
            outb = (st == ST_OK) ? 32'(rnd()) : 32'd0;
            result <= '{status: st, out_bytes: outb};
            ring[seq_idx].answered = 1;
            ring[seq_idx].status = st;
            ring[seq_idx].out_bytes = outb;
            result_valid <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // ORDERING OF COMPLETION WRITES
  // A completion write is issued only once every data write has its response.
  int unsigned data_cmds, data_dones;
  always @(posedge clk) begin
    if (!rst_n) begin
      data_cmds  = 0;
      data_dones = 0;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) data_cmds++;
      if (wr_done) data_dones++;
      if (cpl_cmd_valid && cpl_cmd_ready && data_cmds != data_dones)
        fail("completion write before the data responses");
    end
  end

  // FIRMWARE COMPLETION READER
  task automatic check_record(input logic [6:0] idx);
    logic [7:0] rec[16];
    logic [31:0] tag, outb;
    for (int k = 0; k < 16; k++) rec[k] = u_mem.read_byte(cpl_addr(idx) + 40'(k));
    tag  = {rec[3], rec[2], rec[1], rec[0]};
    outb = {rec[11], rec[10], rec[9], rec[8]};
    if (rec[5] != {idx[6], idx}) fail($sformatf("record %0d: index byte %h", idx, rec[5]));
    if (rec[7] != 0 || {rec[15], rec[14], rec[13], rec[12]} != 0)
      fail($sformatf("record %0d: reserved bytes set", idx));
    if (rec[6] != ~rec[4]) fail($sformatf("record %0d: status %h, complement %h", idx, rec[4], rec[6]));
    case (ring[idx].kind)
      KIND_BUS_ERROR: begin
        if (tag != 0 || rec[4] != ST_BUS_ERROR || outb != 0)
          fail($sformatf("record %0d: want BUS_ERROR, got tag %h status %0d", idx, tag, rec[4]));
      end
      KIND_BAD_ADDR: begin
        if (tag != field(idx, 4, 4) || rec[4] != ST_BAD_JOB || outb != 0)
          fail($sformatf("record %0d: want BAD_JOB, got tag %h status %0d", idx, tag, rec[4]));
      end
      default: begin
        job_status_e want_status;
        logic [31:0] want_bytes;
        logic [31:0] want_tag;
        want_status = ring[idx].status;
        want_bytes  = ring[idx].out_bytes;
        want_tag    = ring[idx].tag_upset ? 32'd0 : 32'(field(idx, 4, 4));
        if (ring[idx].stray && want_status != ST_FAULT && want_status != ST_ABORTED) begin
          want_status = ST_BUS_ERROR;
          want_bytes  = 0;
        end
        if (ring[idx].upset) begin
          want_status = ST_FAULT;
          want_bytes  = 0;
        end
        if (!ring[idx].answered) fail($sformatf("record %0d written before its result", idx));
        if (tag != want_tag || rec[4] != want_status || outb != want_bytes) begin
          fail($sformatf(
               "record %0d: tag %h status %0d bytes %0d, want %h %0d %0d",
               idx,
               tag,
               rec[4],
               outb,
               want_tag,
               want_status,
               want_bytes
               ));
        end
      end
    endcase
    completions++;
  endtask

  always @(posedge clk) begin
    if (rst_n && consume && fw_cpl_cons != cpl_prod) begin
      check_record(fw_cpl_cons);
      fw_cpl_cons = fw_cpl_cons + 1'b1;
      cpl_cons <= fw_cpl_cons;
    end
  end

  // INTERRUPT COALESCING REFERENCE
  int unsigned coal_seen;
  int unsigned coal_age;
  bit          coal_timing;
  bit          irq_due;
  always @(posedge clk) begin
    if (!rst_n || ring_reset) begin
      coal_seen = 0;
      coal_timing = 0;
      irq_due = 0;
    end else begin
      if (cpl_irq) irq_pulses++;
      if (7'(dut.u_fetch.count.fetch - ring_cons) > max_ahead)
        max_ahead = 7'(dut.u_fetch.count.fetch - ring_cons);
      if (error_irq) error_irqs++;
      if (check_coalescing && cpl_irq != irq_due)
        fail($sformatf("cpl_irq %0b, reference %0b", cpl_irq, irq_due));
      irq_due = 0;
      if (coal_timing) begin
        coal_age++;
        if (coal_timer != 0 && coal_age >= coal_timer) irq_due = 1;
      end
      if (cpl_done && !cpl_error) begin
        coal_seen++;
        if (coal_seen >= ((coal_count <= 1) ? 1 : coal_count)) irq_due = 1;
        else if (!coal_timing && coal_timer != 0) begin
          coal_timing = 1;
          coal_age = 0;
        end
      end
      if (irq_due) begin
        coal_seen   = 0;
        coal_timing = 0;
        expected_irqs++;
      end
    end
  end

  // ABORTS
  always @(posedge clk) begin
    if (rst_n) begin
      if (abort_valid && abort_idx == seq_idx && seq_state != SEQ_IDLE && !job_abort) begin
        fail("abort of the running job not passed on");
      end
      if (job_abort && !(abort_valid && abort_idx == seq_idx))
        fail("abort passed on for another index");
      abort_valid <= (rnd() % 400) == 0;
      abort_idx   <= chance(60) ? seq_idx : 7'(rnd());
    end else begin
      abort_valid <= 1'b0;
    end
  end

  // HELPERS
  task automatic ring_setup(input int unsigned entries);
    bit keep;
    keep = consume;
    consume = 0;
    size = entries;
    // inputs of the queue change after the edge, so no register races them
    ring_size <= 7'(entries);
    ring_base <= 40'h20_0000_0000 + 40'(rnd_range(0, 4096) * 64);
    cpl_base  <= 40'h30_0000_0000 + 40'(rnd_range(0, 4096) * 16);
    fw_prod = 0;
    fw_cpl_cons = 0;
    next_hand = 0;
    ring_prod <= 0;
    cpl_cons  <= 0;
    @(posedge clk);
    ring_reset <= 1'b1;
    @(posedge clk);
    ring_reset <= 1'b0;
    enable <= 1'b1;
    @(posedge clk);
    consume = keep;
  endtask

  task automatic doorbell();
    ring_prod <= fw_prod;
  endtask

  task automatic run_jobs(input int unsigned count, input int unsigned bad_pct);
    int unsigned posted;
    posted = 0;
    while (posted < count) begin
      int unsigned n;
      n = rnd_range(1, 6);
      for (int unsigned i = 0; i < n && posted < count && ring_room() > 0; i++) begin
        int unsigned r;
        r = rnd_range(0, 99);
        post(r < bad_pct ? KIND_BAD_ADDR : (r < 2 * bad_pct ? KIND_BUS_ERROR : KIND_NORMAL));
        posted++;
        // a doorbell sometimes lands while the previous descriptors are fetched
        if (chance(50)) doorbell();
      end
      doorbell();
      repeat (rnd_range(1, 80)) @(posedge clk);
    end
  endtask

  task automatic wait_all(input int unsigned limit = 400000);
    int unsigned n;
    n = 0;
    while (!(fw_cpl_cons == fw_prod && jobq_idle && dma_idle && u_mem.quiet())) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf(
             "stuck: prod %0d cons %0d cpl_prod %0d fw_cpl_cons %0d idle %0b",
             fw_prod,
             ring_cons,
             cpl_prod,
             fw_cpl_cons,
             jobq_idle
             ));
        $finish;
      end
    end
  endtask

  task automatic set_pressure();
    u_mem.rd_latency = rnd_range(2, 30);
    u_mem.wr_latency = rnd_range(1, 20);
    u_mem.ar_ready_pct = rnd_range(40, 100);
    u_mem.aw_ready_pct = rnd_range(40, 100);
    u_mem.w_ready_pct = rnd_range(40, 100);
    u_mem.r_valid_pct = rnd_range(40, 100);
    u_mem.b_valid_pct = rnd_range(40, 100);
    seq_ready_pct = rnd_range(20, 100);
  endtask

  // TESTS
  task automatic test_ring();
    int unsigned sizes[6] = '{2, 4, 8, 16, 32, 64};
    foreach (sizes[s]) begin
      set_pressure();
      ring_setup(sizes[s]);
      run_jobs(3 * sizes[s] + 10, 5);
      wait_all();
      u_mem.err_ranges.delete();
    end
    if (max_ahead != PREFETCH)
      fail($sformatf("prefetch reached %0d of %0d descriptors", max_ahead, PREFETCH));
  endtask

  // completion ring full: firmware stops reading completions for a while
  task automatic test_full();
    set_pressure();
    ring_setup(8);
    consume = 0;
    run_jobs(8, 0);
    repeat (3000) @(posedge clk);
    if (cpl_prod != 7'd8) fail($sformatf("%0d completions with a full ring", cpl_prod));
    for (int i = 0; i < 6; i++) post(KIND_NORMAL);
    doorbell();
    repeat (3000) @(posedge clk);
    if (ring_cons != 7'd8)
      fail($sformatf("ring_cons %0d while every completion entry is taken", ring_cons));
    if (cpl_prod != 7'd8) fail("completion written into an unread entry");
    consume = 1;
    wait_all();
  endtask

  task automatic test_coalescing();
    check_coalescing = 1;
    for (int round = 0; round < 4; round++) begin
      set_pressure();
      // round 2 counts past its 40 jobs, so every interrupt there is the timer's
      coal_count = (round == 2) ? 8'd255 : 8'(rnd_range(0, 6));
      coal_timer = (round % 2 == 0) ? 16'(rnd_range(20, 400)) : 16'd0;
      ring_setup(16);
      irq_pulses = 0;
      expected_irqs = 0;
      run_jobs(40, 5);
      wait_all();
      repeat (500) @(posedge clk);
      if (irq_pulses != expected_irqs || irq_pulses == 0)
        fail($sformatf("%0d interrupts, reference %0d", irq_pulses, expected_irqs));
      u_mem.err_ranges.delete();
    end
    check_coalescing = 0;
  endtask

  task automatic test_cpl_error();
    logic [39:0] bad;
    logic [ 6:0] cons_at_stop;
    set_pressure();
    ring_setup(16);
    bad = cpl_addr(7'd5);
    u_mem.err_ranges.push_back('{lo: bad + 40'd8, hi: bad + 40'd9, resp: 2'b10});
    run_jobs(12, 0);
    error_irqs = 0;
    while (!stopped) @(posedge clk);
    cons_at_stop = ring_cons;
    repeat (2000) @(posedge clk);
    if (cpl_prod != 7'd5)
      fail($sformatf("cpl_prod %0d after the failing completion write", cpl_prod));
    if (error_irqs != 1) fail($sformatf("%0d error interrupts", error_irqs));
    // jobs after the failing one may already have started, since a job may
    // start once the previous completion write is issued, but none after
    if (ring_cons < 7'd6 || ring_cons != cons_at_stop)
      fail($sformatf("ring_cons %0d after the ring stopped at %0d", ring_cons, cons_at_stop));
    if (desc_cmd_valid) fail("descriptor read requested after the ring stopped");
    // firmware clears RING_EN, waits for idle, resets the ring and posts again
    u_mem.err_ranges.delete();
    enable <= 1'b0;
    repeat (200) @(posedge clk);
    if (!jobq_idle) fail("not idle after the ring stopped and was disabled");
    ring_setup(16);
    if (stopped) fail("still stopped after ring reset");
    run_jobs(20, 5);
    wait_all();
  endtask

  task automatic test_quiesce();
    set_pressure();
    ring_setup(32);
    run_jobs(20, 0);
    enable <= 1'b0;
    while (!jobq_idle) @(posedge clk);
    if (fw_prod == ring_cons) fail("quiesce test ran out of jobs");
    repeat (200) @(posedge clk);
    if (!jobq_idle) fail("idle dropped while quiesced");
    enable <= 1'b1;
    wait_all();
  endtask

  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      set_pressure();
      ring_setup(16);
      run_jobs(10, 5);
      repeat (rnd_range(10, 300)) @(posedge clk);
      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      u_mem.err_ranges.delete();
      // the ring is set up in the first cycle after reset
      @(negedge clk);
      rst_n = 1'b1;
      ring_reset = 1'b1;
      enable = 1'b1;
      size = 8;
      ring_size = 7'd8;
      fw_prod = 0;
      fw_cpl_cons = 0;
      next_hand = 0;
      cpl_cons = 0;
      post(KIND_NORMAL);
      post(KIND_NORMAL);
      ring_prod = fw_prod;
      #1;
      if (desc_cmd_valid || arvalid || awvalid || job_valid)
        fail("activity in the first cycle after reset");
      @(posedge clk);
      ring_reset <= 1'b0;
      wait_all();
      run_jobs(10, 5);
      wait_all();
    end
  endtask

  // stray responses: with the ring idle they stop it, during a job they end the job with BUS_ERROR
  task automatic test_stray();
    int unsigned strays;
    int unsigned tries;
    logic [RING_IDX_W-1:0] cons_before;
    set_pressure();
    ring_setup(16);
    run_jobs(10, 5);
    wait_all();
    error_irqs = 0;
    u_mem.stray_r_id = 0;
    repeat (40) @(posedge clk);
    if (!stopped) fail("ring not stopped by an R beat with nothing outstanding");
    if (error_irqs != 1) fail($sformatf("%0d error interrupts after a stray R beat", error_irqs));
    if (u_mem.r_busy) fail("stray R beat not accepted");
    // a stopped ring fetches nothing
    cons_before = ring_cons;
    post(KIND_NORMAL);
    doorbell();
    repeat (500) @(posedge clk);
    if (ring_cons != cons_before) fail("job started on a stopped ring");
    if (desc_cmd_valid) fail("descriptor read requested on a stopped ring");
    // firmware resets the ring, which then works normally
    enable <= 1'b0;
    repeat (100) @(posedge clk);
    ring_setup(16);
    if (stopped) fail("still stopped after ring reset");
    run_jobs(20, 5);
    wait_all();
    if (cpl_prod == 0) fail("no completion after the ring reset");
    // strays while a job runs without data transfers
    strays = 0;
    tries  = 0;
    while (strays < 6 && tries < 200) begin
      bit injected;
      tries++;
      injected = 0;
      post(KIND_NORMAL);
      doorbell();
      while (!injected && fw_cpl_cons != fw_prod) begin
        @(posedge clk);
        if (seq_state == SEQ_RUN && seq_left > 30 && !seq_aborted && dma_idle) begin
          if (strays % 2 == 0) u_mem.stray_b_id = 0;
          else u_mem.stray_r_id = 0;
          ring[seq_idx].stray = 1;
          strays++;
          injected = 1;
        end
      end
      wait_all();
    end
    if (strays < 6) fail($sformatf("only %0d strays injected during jobs", strays));
    if (stopped) fail("ring stopped by a stray during a job");
    if (error_irqs != 1) fail($sformatf("%0d error interrupts", error_irqs));
    run_jobs(10, 5);
    wait_all();
    stray_while_cpl_waits();
  endtask

  // UPSETS
  // One bit of a checked register of the job queue is flipped while the
  // completion of a job waits (or, for the ring pointers, while the queue is
  // idle). The job must complete with FAULT and zero bytes in its own entry,
  // the fault output must pulse once, and the next jobs must complete as usual.
  int unsigned fault_pulses;
  int unsigned corrected_pulses;
  int unsigned offer_upsets;
  always @(posedge clk) begin
    if (rst_n && jobq_fault) fault_pulses++;
    if (rst_n && jobq_corrected) corrected_pulses++;
    // a job flagged while offered is handed over with the fault raised
    if (rst_n && job_valid && job_ready && ring[job.ring_idx].upset && !jobq_fault)
      fail($sformatf("job %0d flagged while offered, handed over without a fault", job.ring_idx));
  end

  typedef enum int {
    UP_TAG,
    UP_TAG_PARITY,
    UP_STATUS,
    UP_STATUS_COMPLEMENT,
    UP_BYTES,
    UP_BYTES_PARITY,
    UP_BUS_ERROR,
    UP_BUS_ERROR_COPY,
    UP_JOB_FAULT,
    UP_JOB_FAULT_COPY,
    UP_RUN_IDX,
    UP_RUN_IDX_PARITY,
    UP_RUN_IDX_COPY,
    UP_CONS,
    UP_CONS_PARITY,
    UP_CONS_COPY,
    UP_PROD,
    UP_PROD_PARITY,
    UP_PROD_COPY,
    UP_BASE,
    UP_BASE_PARITY,
    UP_BASE_COPY,
    UP_MASK,
    UP_MASK_PARITY,
    UP_MASK_COPY,
    UP_ADDR,
    UP_ADDR_PARITY,
    UP_ADDR_COPY,
    UP_STATE,
    UP_SEND,
    UP_SEND_COPY,
    UP_FLAGS,
    UP_FLAGS_PARITY,
    UP_CPL_COUNT,
    UP_CPL_COUNT_COPY,
    UP_FETCH_COUNT,
    UP_FETCH_COUNT_COPY,
    UP_RING_BASE_COPY,
    UP_SUM_WAIT_COPY,
    UP_SUM_LOW,
    UP_SUM_HIGH_COPY,
    UP_COUNT,
    UP_JOB
  } upset_e;

  localparam int unsigned FETCH_COUNT_W = 2 * RING_IDX_W + 2 * $clog2(
      PREFETCH
  ) + 3 + 2 * $clog2(
      PREFETCH + 1
  ) + 4;

  // flip one bit; the register keeps the value after the release like a real upset
  logic        [63:0] flip_value;
  job_status_e        flip_status;

  `define TB_FLIP(path, width, bit_index) \
    begin \
      flip_value = 64'(path ^ ((width)'(1) << ((bit_index) % (width)))); \
      force path = flip_value[(width)-1:0]; \
      #1 release path; \
    end

  task automatic flip(input upset_e which, input int unsigned b);
    $display("%0t: upset %s bit %0d", $time, which.name(), b);
    case (which)
      UP_TAG: `TB_FLIP(dut.tag_q, 32, b)
      UP_TAG_PARITY: `TB_FLIP(dut.tag_parity_q, 1, b)
      UP_STATUS: begin
        flip_status = job_status_e'(dut.status_q ^ (8'd1 << (b % 8)));
        force dut.status_q = flip_status;
        #1 release dut.status_q;
      end
      UP_STATUS_COMPLEMENT: `TB_FLIP(dut.status_n_q, 8, b)
      UP_BYTES: `TB_FLIP(dut.out_bytes_q, 32, b)
      UP_BYTES_PARITY: `TB_FLIP(dut.out_bytes_parity_q, 1, b)
      UP_BUS_ERROR: `TB_FLIP(dut.job_bus_error_q, 1, b)
      UP_BUS_ERROR_COPY: `TB_FLIP(dut.job_bus_error_copy_q, 1, b)
      UP_JOB_FAULT: `TB_FLIP(dut.job_fault_q, 1, b)
      UP_JOB_FAULT_COPY: `TB_FLIP(dut.job_fault_copy_q, 1, b)
      UP_RUN_IDX: `TB_FLIP(dut.u_run_idx.value_q, 7, b)
      UP_RUN_IDX_PARITY: `TB_FLIP(dut.u_run_idx.parity_q, 1, b)
      UP_RUN_IDX_COPY: `TB_FLIP(dut.u_run_idx.copy_q, 7, b)
      UP_CONS: `TB_FLIP(dut.u_cons.value_q, 7, b)
      UP_CONS_PARITY: `TB_FLIP(dut.u_cons.parity_q, 1, b)
      UP_CONS_COPY: `TB_FLIP(dut.u_cons.copy_q, 7, b)
      UP_PROD: `TB_FLIP(dut.u_cpl_prod.value_q, 7, b)
      UP_PROD_PARITY: `TB_FLIP(dut.u_cpl_prod.parity_q, 1, b)
      UP_PROD_COPY: `TB_FLIP(dut.u_cpl_prod.copy_q, 7, b)
      UP_BASE: `TB_FLIP(dut.u_cpl_base.value_q, 36, b)
      UP_BASE_PARITY: `TB_FLIP(dut.u_cpl_base.parity_q, 1, b)
      UP_BASE_COPY: `TB_FLIP(dut.u_cpl_base.copy_q, 36, b)
      UP_MASK: `TB_FLIP(dut.u_ring_mask.value_q, 6, b)
      UP_MASK_PARITY: `TB_FLIP(dut.u_ring_mask.parity_q, 1, b)
      UP_MASK_COPY: `TB_FLIP(dut.u_ring_mask.copy_q, 6, b)
      UP_ADDR: `TB_FLIP(dut.u_cpl_addr.value_q, 36, b)
      UP_ADDR_PARITY: `TB_FLIP(dut.u_cpl_addr.parity_q, 1, b)
      UP_ADDR_COPY: `TB_FLIP(dut.u_cpl_addr.copy_q, 36, b)
      UP_JOB: `TB_FLIP(dut.job_o.msg_addr, 40, b)
      UP_STATE: `TB_FLIP(dut.state_q, 7, b)
      UP_SEND: `TB_FLIP(dut.u_send.value_q, 8, b)
      UP_SEND_COPY: `TB_FLIP(dut.u_send.copy_q, 8, b)
      UP_FLAGS: `TB_FLIP(dut.u_flags.value_q, 5, b)
      UP_FLAGS_PARITY: `TB_FLIP(dut.u_flags.parity_q, 1, b)
      UP_CPL_COUNT: `TB_FLIP(dut.u_cpl_count.value_q, 8, b)
      UP_CPL_COUNT_COPY: `TB_FLIP(dut.u_cpl_count.copy_q, 8, b)
      UP_FETCH_COUNT: `TB_FLIP(dut.u_fetch.u_count.value_q, FETCH_COUNT_W, b)
      UP_FETCH_COUNT_COPY: `TB_FLIP(dut.u_fetch.u_count.copy_q, FETCH_COUNT_W, b)
      UP_RING_BASE_COPY: `TB_FLIP(dut.u_ring_base.copy_q, 34, b)
      UP_SUM_WAIT_COPY: `TB_FLIP(dut.cpl_sum_wait_copy_q, 2, b)
      // a sum bit, not the carry, which the sum only takes a cycle later
      UP_SUM_LOW: begin
        flip_value = 64'(dut.cpl_low_q ^ (7'd1 << (b % 6)));
        force dut.cpl_low_q = flip_value[6:0];
        #1 release dut.cpl_low_q;
      end
      UP_SUM_HIGH_COPY: `TB_FLIP(dut.cpl_high_copy_q, 15, b)
      default: fail("unknown upset");
    endcase
  endtask

  // states of the queue's coded state register
  localparam logic [D3_W-1:0] JQ_IDLE = D3_CODE[1];
  localparam logic [D3_W-1:0] JQ_OFFER = D3_CODE[2];
  localparam logic [D3_W-1:0] JQ_CPL_WAIT = D3_CODE[4];
  localparam logic [D3_W-1:0] JQ_CPL_SEND = D3_CODE[5];

  typedef enum int {
    AT_WAIT,     // the first cycle in which the completion waits
    AT_COMMAND,  // the completion command is offered and not yet taken
    AT_BETWEEN   // the first record beat is taken and the last is not
  } moment_e;

  function automatic bit at_moment(input moment_e moment);
    if (dut.flags.stale) return 0;
    case (moment)
      AT_WAIT:
      return dut.state == JQ_CPL_WAIT || (dut.state == JQ_CPL_SEND && dut.send.beats == 2'd0);
      AT_COMMAND: return dut.state == JQ_CPL_SEND && !dut.send.cmd_sent;
      default: return dut.state == JQ_CPL_SEND && dut.send.beats == 2'd1;
    endcase
  endfunction

  // Storage that holds nothing is not checked: the record address outside
  // JOB_CPL_SEND and the address steps outside JOB_CPL_WAIT.
  function automatic bit checked_at(input upset_e which, input moment_e moment);
    if (which inside {UP_ADDR, UP_ADDR_PARITY, UP_ADDR_COPY}) return moment != AT_WAIT;
    if (which inside {UP_SUM_LOW, UP_SUM_HIGH_COPY}) return moment == AT_WAIT;
    return 1;
  endfunction

  // Strays around the hand-over of a completion record, injected 0 to 5
  // cycles after the record's command is taken. One that reaches the queue
  // up to the cycle the first record beat is handed to the DMA ends the job
  // with BUS_ERROR and zero bytes, a later one stops the ring and leaves the
  // record as it was. A stray on the bus by the cycle after the command must
  // count for the job.
  task automatic stray_while_cpl_waits();
    int unsigned held;
    int unsigned late;
    int unsigned n;
    int unsigned delay;
    logic [6:0] idx;
    bit counts;
    held = 0;
    late = 0;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.r_valid_pct = 100;
    for (int k = 0; k < 18; k++) begin
      delay = k % 6;
      error_irqs = 0;
      idx = 7'(fw_prod);
      post(KIND_NORMAL);
      doorbell();
      n = 0;
      @(negedge clk);
      while (!(dut.cmd_take && !dut.flags.stale) && n < 100000) begin
        @(negedge clk);
        n++;
      end
      if (n >= 100000) begin
        fail("no completion command taken");
        return;
      end
      repeat (delay) @(negedge clk);
      u_mem.stray_r_id = 1;
      n = 0;
      while (!dut.bus_error_i && n < 200) begin
        @(negedge clk);
        n++;
      end
      if (n >= 200) begin
        fail("stray R beat never reached the queue");
        return;
      end
      counts = dut.job_running;
      ring[idx].stray = counts;
      if (counts) held++;
      else late++;
      // injected in the command's cycle, the beat is on the bus in the next
      if (delay == 0 && !counts)
        fail($sformatf(
             "job %0d: stray %0d cycles after the record command did not count", idx, delay));
      repeat (60) @(posedge clk);
      if (counts) begin
        if (stopped)
          fail($sformatf("job %0d: ring stopped by a stray before its first record beat", idx));
        wait_all();
      end else begin
        if (!stopped || error_irqs != 1)
          fail($sformatf(
               "job %0d: late stray, stopped %0b, %0d error interrupts", idx, stopped, error_irqs));
        wait_all();
        enable <= 1'b0;
        repeat (100) @(posedge clk);
        ring_setup(16);
      end
    end
    if (late == 0) fail("no stray reached the queue after a first record beat");
    $display("strays around a record hand-over: %0d counted for the job, %0d stopped the ring",
             held, late);
  endtask

  task automatic upset_held(input upset_e which, input int unsigned b, input moment_e moment);
    int unsigned n;
    int unsigned pulses_before;
    logic [6:0] idx;
    for (int i = 0; i < 3; i++) post(KIND_NORMAL);
    doorbell();
    n = 0;
    @(negedge clk);
    while (!at_moment(
        moment
    )) begin
      @(negedge clk);
      n++;
      if (n > 100000) begin
        fail($sformatf("no completion waited for upset %s at %s", which.name(), moment.name()));
        return;
      end
    end
    idx = dut.run_idx;
    ring[idx].upset = 1;
    ring[idx].tag_upset = (which == UP_TAG || which == UP_TAG_PARITY);
    pulses_before = fault_pulses;
    flip(which, b);
    wait_all();
    if (fault_pulses != pulses_before + 1)
      fail($sformatf(
           "upset %s bit %0d at %s: %0d fault pulses",
           which.name(),
           b,
           moment.name(),
           fault_pulses - pulses_before
           ));
  endtask

  // a tag bit flips while the job waits for the sequencer to take it
  task automatic upset_offered(input upset_e which, input int unsigned b);
    int unsigned n;
    int unsigned pulses_before;
    logic [6:0] idx;
    hold_ready = 1;
    post(KIND_NORMAL);
    doorbell();
    n = 0;
    @(negedge clk);
    while (!(dut.state == JQ_OFFER && !job_ready)) begin
      @(negedge clk);
      n++;
      if (n > 100000) begin
        fail($sformatf("no job waited for its hand-over for upset %s", which.name()));
        return;
      end
    end
    idx = dut.run_idx;
    ring[idx].upset = 1;
    ring[idx].tag_upset = (which == UP_TAG || which == UP_TAG_PARITY);
    pulses_before = fault_pulses;
    flip(which, b);
    repeat (rnd_range(2, 20)) @(posedge clk);
    hold_ready = 0;
    wait_all();
    offer_upsets++;
    if (fault_pulses == pulses_before)
      fail($sformatf("offered upset %s bit %0d: no fault", which.name(), b));
  endtask

  // With no job held a pair repairs itself and a state one bit from its code
  // is read as that code, so the upset is one corrected pulse and no fault.
  task automatic upset_idle(input upset_e which, input int unsigned b);
    int unsigned pulses_before;
    int unsigned corrected_before;
    wait_all();
    @(negedge clk);
    pulses_before = fault_pulses;
    corrected_before = corrected_pulses;
    flip(which, b);
    repeat (5) @(posedge clk);
    if (fault_pulses != pulses_before || corrected_pulses != corrected_before + 1)
      fail($sformatf(
           "idle upset %s bit %0d: %0d fault and %0d corrected pulses",
           which.name(),
           b,
           fault_pulses - pulses_before,
           corrected_pulses - corrected_before
           ));
  endtask

  // A bit of the prefetched descriptor at the head flips while it waits behind
  // a held job: when the job is taken it ends with FAULT and zero bytes,
  // is never handed over, and raises one fault.
  typedef enum int {
    DESC_MSG_ADDR,
    DESC_SIG_ADDR,
    DESC_PK_LEN,
    DESC_TAG,
    DESC_PARITY,
    DESC_BAD_ADDR_COPY,
    DESC_BUS_ERROR_COPY
  } desc_field_e;

  // the entry is picked by the slot, so each slot has a flipper of its own
  event               desc_flip;
  int unsigned        desc_flip_slot;
  desc_field_e        desc_flip_field;
  int unsigned        desc_flip_bit;
  logic        [63:0] desc_flip_value;

  `define TB_DESC_FLIP(path, width) \
    begin \
      desc_flip_value = 64'(path ^ ((width)'(1) << (desc_flip_bit % (width)))); \
      force path = desc_flip_value[(width)-1:0]; \
      #1 release path; \
    end

  for (genvar g = 0; g < PREFETCH; g++) begin : g_desc_flip
    always @(desc_flip) begin
      if (desc_flip_slot == g) begin
        case (desc_flip_field)
          DESC_MSG_ADDR: `TB_DESC_FLIP(dut.u_fetch.entry_q[g].desc.msg_addr, 40)
          DESC_SIG_ADDR: `TB_DESC_FLIP(dut.u_fetch.entry_q[g].desc.sig_addr, 40)
          DESC_PK_LEN: `TB_DESC_FLIP(dut.u_fetch.entry_q[g].desc.pk_len, 32)
          DESC_TAG: `TB_DESC_FLIP(dut.u_fetch.entry_q[g].desc.tag, 32)
          DESC_PARITY: `TB_DESC_FLIP(dut.u_fetch.entry_q[g].parity, 8)
          DESC_BAD_ADDR_COPY: `TB_DESC_FLIP(dut.u_fetch.entry_q[g].bad_addr_copy, 1)
          default: `TB_DESC_FLIP(dut.u_fetch.entry_q[g].bus_error_copy, 1)
        endcase
      end
    end
  end

  task automatic upset_desc(input desc_field_e which, input int unsigned b);
    int unsigned n;
    bit found;
    int unsigned pulses_before;
    logic [6:0] idx;
    // A job is held, so the next one is not taken at the coming edge. Jobs
    // are posted again until a descriptor waits behind a held job.
    found = 0;
    for (int round = 0; round < 8 && !found; round++) begin
      wait_all();
      for (int i = 0; i < 6; i++) post(KIND_NORMAL);
      doorbell();
      n = 0;
      @(negedge clk);
      while (!found && n < 100000 && !(fw_cpl_cons == fw_prod && jobq_idle)) begin
        found = dut.state != JQ_IDLE && dut.u_fetch.count.fill != dut.cons && !dut.flags.stale;
        if (!found) begin
          @(negedge clk);
          n++;
        end
      end
    end
    if (!found) begin
      fail($sformatf("no descriptor waited for upset %s", which.name()));
      return;
    end
    idx = dut.cons;
    ring[idx].upset = 1;
    ring[idx].desc_upset = 1;
    ring[idx].answered = 1;
    ring[idx].tag_upset = (which == DESC_TAG) || (which == DESC_PARITY && b % 8 == 6);
    $display("%0t: descriptor upset %s bit %0d of job %0d", $time, which.name(), b, idx);
    pulses_before   = fault_pulses;
    desc_flip_slot  = 32'(dut.u_fetch.count.head_slot);
    desc_flip_field = which;
    desc_flip_bit   = b;
    ->desc_flip;
    #2;
    wait_all();
    if (fault_pulses != pulses_before + 1)
      fail($sformatf(
           "descriptor upset %s bit %0d: %0d fault pulses",
           which.name(),
           b,
           fault_pulses - pulses_before
           ));
  endtask

  // A bit of a descriptor read's address flips while the request is offered
  // and a job is held: the copy with good parity still drives the port, so
  // the read is the right one, and the held job ends with FAULT.
  // copy: flip the second copy in the request's first cycle, before the DMA
  // has seen it, so the request is withdrawn and made again. The first copy
  // is flipped while the request waits, offered or not.
  task automatic upset_read_addr(input int unsigned b, input bit copy);
    int unsigned n;
    int unsigned pulses_before;
    bit found;
    // not while the job is offered to a ready sequencer, where a fault raised
    // at the hand-over reaches it a cycle after it has taken the job
    found = 0;
    for (int round = 0; round < 8 && !found; round++) begin
      wait_all();
      for (int i = 0; i < 6; i++) post(KIND_NORMAL);
      doorbell();
      n = 0;
      @(negedge clk);
      while (!found && n < 100000 && !(fw_cpl_cons == fw_prod && jobq_idle)) begin
        found = dut.u_fetch.count.req && (!copy || !dut.u_fetch.count.shown) &&
            !dut.u_fetch.count.req_stale && dut.state != JQ_IDLE &&
            !(dut.state == JQ_OFFER && job_ready) &&
            !dut.flags.stale;
        if (!found) begin
          @(negedge clk);
          n++;
        end
      end
    end
    if (!found) begin
      fail("no descriptor read request waited while a job was held");
      return;
    end
    ring[dut.run_idx].upset = 1;
    $display("%0t: read address upset bit %0d of copy %0b while job %0d is held, offered %0b",
             $time, 6 + b % 34, copy, dut.run_idx, dut.u_fetch.count.shown);
    pulses_before = fault_pulses;
    if (copy) `TB_FLIP(dut.u_fetch.req_addr_copy_q, 40, 6 + b % 34)
    else `TB_FLIP(dut.u_fetch.req_addr_q, 40, 6 + b % 34)
    if (!dut.u_fetch.count.shown && dut.u_fetch.desc_cmd_valid_o)
      fail("descriptor read still offered after its address copies disagreed");
    wait_all();
    if (fault_pulses != pulses_before + 1)
      fail($sformatf("read address upset bit %0d: %0d fault pulses", b, fault_pulses - pulses_before
           ));
  endtask

  // An upset of storage that holds nothing raises no fault and changes no record.
  task automatic upset_quiet(input upset_e which, input int unsigned b);
    int unsigned pulses_before;
    wait_all();
    @(negedge clk);
    pulses_before = fault_pulses;
    flip(which, b);
    repeat (5) @(posedge clk);
    if (fault_pulses != pulses_before)
      fail($sformatf(
           "idle upset %s bit %0d of empty storage: %0d fault pulses",
           which.name(),
           b,
           fault_pulses - pulses_before
           ));
  endtask

  task automatic test_upset();
    int unsigned upsets;
    upsets = 0;
    set_pressure();
    // slow write responses keep completions waiting
    u_mem.wr_latency = 20;
    ring_setup(8);
    for (int k = 0; k < int'(UP_COUNT); k++) begin
      for (int m = 0; m < 3; m++) begin
        if (!checked_at(upset_e'(k), moment_e'(m))) continue;
        upset_held(upset_e'(k), 32'(rnd_range(0, 63)), moment_e'(m));
        upsets++;
      end
      if (checked_at(upset_e'(k), AT_WAIT)) begin
        upset_held(upset_e'(k), 32'(rnd_range(0, 63)), AT_WAIT);
        upsets++;
      end
    end
    // pointers, counters, flags and the ring configuration also while nothing is held
    for (int k = int'(UP_CONS); k < int'(UP_COUNT); k++) begin
      if (upset_e'(k) inside {UP_ADDR, UP_ADDR_PARITY, UP_ADDR_COPY, UP_SUM_LOW, UP_SUM_HIGH_COPY})
        continue;
      upset_idle(upset_e'(k), 32'(rnd_range(0, 63)));
      upsets++;
    end
    // storage that holds nothing while no job is held
    for (int k = 0; k < int'(UP_COUNT); k++) begin
      if (!(upset_e'(k) inside {UP_TAG, UP_TAG_PARITY, UP_STATUS, UP_STATUS_COMPLEMENT, UP_BYTES,
                                UP_BYTES_PARITY, UP_BUS_ERROR_COPY, UP_RUN_IDX_COPY, UP_ADDR,
                                UP_ADDR_COPY, UP_SUM_LOW, UP_SUM_HIGH_COPY}))
        continue;
      upset_quiet(upset_e'(k), 32'(rnd_range(0, 63)));
      upsets++;
    end
    // prefetched descriptors
    for (int k = 0; k <= int'(DESC_BUS_ERROR_COPY); k++) begin
      upset_desc(desc_field_e'(k), 32'(rnd_range(0, 63)));
      upsets++;
    end
    for (int k = 0; k < 4; k++) begin
      upset_read_addr(32'(rnd_range(0, 63)), k % 2 == 1);
      upsets++;
    end
    // a second ring size, and normal jobs afterwards
    ring_setup(32);
    for (int k = 0; k < int'(UP_COUNT); k++) begin
      upset_held(upset_e'(k), 32'(rnd_range(0, 63)), checked_at(upset_e'(k), AT_WAIT
                 ) ? AT_WAIT : AT_BETWEEN);
      upsets++;
    end
    upset_desc(DESC_PK_LEN, 32'(rnd_range(0, 31)));
    upset_offered(UP_TAG, 32'(rnd_range(0, 31)));
    upset_offered(UP_RUN_IDX, 32'(rnd_range(0, 6)));
    upset_offered(UP_BUS_ERROR_COPY, 0);
    upset_offered(UP_STATE, 32'(rnd_range(0, 6)));
    upset_offered(UP_JOB, 32'(rnd_range(0, 39)));
    // no fault without an upset
    upsets = fault_pulses;
    run_jobs(40, 5);
    wait_all();
    if (fault_pulses != upsets)
      fail($sformatf("%0d fault pulses with no upset", fault_pulses - upsets));
    if (offer_upsets != 5) fail($sformatf("%0d upsets while offered", offer_upsets));
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    errors = 0;
    max_ahead = 0;
    fault_pulses = 0;
    offer_upsets = 0;
    hold_ready = 0;
    consume = 1;
    check_coalescing = 0;
    enable = 1'b0;
    ring_reset = 1'b0;
    ring_prod = '0;
    cpl_cons = '0;
    coal_count = 8'd1;
    coal_timer = 16'd0;
    ring_base = '0;
    cpl_base = '0;
    ring_size = 7'd8;
    size = 8;
    scratch = 40'h40_0000_0000;
    seq_ready_pct = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ring";
    rng_seed(seed);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    case (test_name)
      "ring": test_ring();
      "full": test_full();
      "coalescing": test_coalescing();
      "cpl_error": test_cpl_error();
      "quiesce": test_quiesce();
      "reset": test_reset();
      "stray": test_stray();
      "upset": test_upset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    errors += u_mem.errors;
    $display(
        "tb_jobq %s prefetch %0d seed %0d: %0d jobs handed over, %0d completions checked, %0d aborts, %0d interrupts, errors %0d",
        test_name, PREFETCH, seed, handed, completions, aborts, irq_pulses, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

  initial begin
    #100ms;
    $fatal(1, "global timeout");
  end
endmodule
