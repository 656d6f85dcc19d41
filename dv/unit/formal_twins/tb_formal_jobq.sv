// Random stimulus for the job queue proof harness, which carries the concurrent twins of its checks.
module tb #(
    parameter bit FAIR = 1'b0
);
  import cel_pkg::*;

  localparam int unsigned CYCLES = 400000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // FREE INPUTS OF THE HARNESS
  logic                              enable;
  logic                              ring_reset_req;
  logic        [AXI_ADDR_W-1:0]      ring_base;
  logic                              size4;
  logic        [RING_IDX_W-1:0]      ring_prod;
  logic        [AXI_ADDR_W-1:0]      cpl_base;
  logic        [RING_IDX_W-1:0]      cpl_cons;
  logic                              abort_valid;
  logic        [RING_IDX_W-1:0]      abort_idx;
  logic        [           7:0]      coal_count;
  logic        [          15:0]      coal_timer;
  logic        [           3:0][3:0] new_tag;
  logic        [           3:0][2:0] new_bad;
  logic        [           3:0]      new_err;
  logic                              desc_cmd_ready;
  logic                              desc_beat;
  logic        [          63:0]      desc_fill;
  logic                              cpl_cmd_ready;
  logic                              cpl_ready;
  logic                              cpl_resp;
  logic                              cpl_error;
  logic                              wr_idle;
  logic                              stray;
  logic                              job_ready;
  logic                              result_offer;
  job_result_t                       result;
  logic        [RING_IDX_W-1:0]      ring_cons;
  logic                              ring_size4;

  cel_jobq_formal #(
      .DESC_PREFETCH(2),
      .FAIR         (FAIR)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .ring_reset_req_i(ring_reset_req),
      .ring_base_i     (ring_base),
      .size4_i         (size4),
      .ring_prod_i     (ring_prod),
      .cpl_base_i      (cpl_base),
      .cpl_cons_i      (cpl_cons),
      .abort_valid_i   (abort_valid),
      .abort_idx_i     (abort_idx),
      .coal_count_i    (coal_count),
      .coal_timer_i    (coal_timer),
      .new_tag_i       (new_tag),
      .new_bad_i       (new_bad),
      .new_err_i       (new_err),
      .desc_cmd_ready_i(desc_cmd_ready),
      .desc_beat_i     (desc_beat),
      .desc_fill_i     (desc_fill),
      .cpl_cmd_ready_i (cpl_cmd_ready),
      .cpl_ready_i     (cpl_ready),
      .cpl_resp_i      (cpl_resp),
      .cpl_error_i     (cpl_error),
      .wr_idle_i       (wr_idle),
      .stray_i         (stray),
      .job_ready_i     (job_ready),
      .result_offer_i  (result_offer),
      .result_i        (result),
      .ring_cons_o     (ring_cons),
      .ring_size4_o    (ring_size4)
  );

  // FIRMWARE
  // The ring is posted ahead of RING_CONS by at most its size. Now and then
  // firmware disables the ring, waits for idle and resets it, and it always
  // does so after a completion write error stopped the ring.
  logic [RING_IDX_W-1:0] size;
  logic                  quiesce;

  assign size = ring_size4 ? 7'd4 : 7'd2;

  // one simulator reads $urandom as signed, so every draw goes through an unsigned variable
  function automatic int unsigned below(input int unsigned limit);
    int unsigned draw;
    draw = $urandom;
    return draw % limit;
  endfunction

  function automatic logic chance(input int unsigned per_mille);
    return below(1000) < per_mille;
  endfunction

  function automatic logic rare(input int unsigned per_100k);
    return below(100000) < per_100k;
  endfunction

  task automatic drive_firmware();
    logic [RING_IDX_W-1:0] room;

    if (dut.reset_q) begin
      ring_prod = RING_IDX_W'(below(32'(size) + 1));
    end else if (!FAIR && chance(300)) begin
      room = size - (ring_prod - ring_cons);
      ring_prod = ring_prod + RING_IDX_W'(below(32'(room) + 1));
    end else if (FAIR && chance(500)) begin
      room = size - (ring_prod - ring_cons);
      ring_prod = ring_prod + room;
    end

    if (dut.stopped || rare(5)) quiesce = 1'b1;
    enable = !quiesce && (FAIR || !chance(20));
    ring_reset_req = 1'b0;
    if (quiesce && dut.idle && !enable && chance(200)) begin
      ring_reset_req = 1'b1;
      size4 = below(2);
      ring_base = {$urandom, $urandom} & 40'hFF_FFFF_FFC0;
      cpl_base = {$urandom, $urandom};
      quiesce = 1'b0;
    end
    cpl_cons = $urandom;
    abort_valid = chance(30);
    abort_idx = chance(500) ? ring_cons - 1'b1 : RING_IDX_W'($urandom);
    coal_count = $urandom;
    coal_timer = $urandom;
  endtask

  // MEMORY, DMA AND SEQUENCER
  // completion write errors and stray responses are frequent in the first
  // half of the run
  int unsigned cycle = 0;

  task automatic drive_environment();
    for (int unsigned s = 0; s < 4; s++) begin
      new_tag[s] = $urandom;
      new_bad[s] = chance(150) ? 3'($urandom) : 3'd0;
      new_err[s] = chance(60);
    end
    desc_cmd_ready = chance(600);
    desc_beat = chance(800);
    desc_fill = {$urandom, $urandom};
    cpl_cmd_ready = chance(600);
    cpl_ready = chance(600);
    cpl_resp = chance(150);
    cpl_error = !FAIR && rare((cycle < CYCLES / 2) ? 2000 : 20);
    wr_idle = chance(500);
    stray = !FAIR && rare((cycle < CYCLES / 2) ? 100 : 1);
    job_ready = chance(500);
    result_offer = chance(100);
    result.status = job_status_e'(below(8));
    result.out_bytes = $urandom;
  endtask

  // REACHED CASES
  int unsigned handed_writes = 0;
  int unsigned error_writes = 0;
  int unsigned bad_writes = 0;
  int unsigned upper_slot_writes = 0;
  int unsigned wrapped_writes = 0;
  int unsigned dropped = 0;
  int unsigned ring_resets = 0;
  int unsigned stray_writes = 0;

  always_ff @(posedge clk) begin
    if (rst_n && dut.written) begin
      if (dut.cur.handed) handed_writes <= handed_writes + 1;
      if (dut.cur.err) error_writes <= error_writes + 1;
      if (dut.cur.bad && !dut.cur.err) bad_writes <= bad_writes + 1;
      if (dut.mask_q == 2'd3 && dut.cur.idx[1]) upper_slot_writes <= upper_slot_writes + 1;
      if (dut.cur.idx == 7'd127) wrapped_writes <= wrapped_writes + 1;
      if (dut.cur.handed && dut.overridden) stray_writes <= stray_writes + 1;
    end
    if (rst_n && dut.ring_reset) begin
      ring_resets <= ring_resets + 1;
      if (dut.cur.valid) dropped <= dropped + 1;
    end
  end

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    quiesce = 1'b0;
    ring_prod = '0;
    ring_base = '0;
    cpl_base = '0;
    size4 = 1'b0;
    enable = 1'b0;
    ring_reset_req = 1'b0;
    cpl_cons = '0;
    abort_valid = 1'b0;
    abort_idx = '0;
    coal_count = '0;
    coal_timer = '0;
    drive_environment();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (CYCLES) begin
      @(negedge clk);
      cycle++;
      drive_firmware();
      drive_environment();
    end

    $display("completions: %0d handed, %0d bus error, %0d bad job, %0d in slots 2 and 3",
             handed_writes, error_writes, bad_writes, upper_slot_writes);
    $display("index wraps: %0d, ring resets: %0d, dropped at a stop: %0d, ended by a stray: %0d",
             wrapped_writes, ring_resets, dropped, stray_writes);
    if (handed_writes < 100) $error("too few completions of handed jobs");
    if (wrapped_writes == 0) $error("the ring index never wrapped");
    if (!FAIR) begin
      if (error_writes == 0 || bad_writes == 0) $error("no completion written by the queue itself");
      if (upper_slot_writes == 0) $error("no completion in ring slots 2 and 3");
      if (ring_resets == 0 || dropped == 0) $error("no ring reset after a stop");
      if (stray_writes == 0) $error("no job ended by a stray response");
    end
    $finish;
  end
endmodule
