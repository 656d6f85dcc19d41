// Random stimulus for the DMA proof harness, which carries the concurrent twins of its checks.
module tb;
  import cel_pkg::*;

  localparam int unsigned CYCLES = 40000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // FREE INPUTS OF THE HARNESS
  logic                  abort;
  logic                  desc_cmd_valid;
  logic [AXI_ADDR_W-1:0] desc_addr;
  logic [           7:0] desc_len;
  logic                  desc_ready;
  logic                  rd_cmd_valid;
  logic [AXI_ADDR_W-1:0] rd_addr;
  logic [           7:0] rd_len;
  logic                  rd_pack;
  logic                  rd_shake_ready;
  logic                  rd_pack_ready;
  logic                  cpl_cmd_valid;
  logic [AXI_ADDR_W-1:0] cpl_addr;
  logic [           7:0] cpl_len;
  logic                  cpl_valid;
  logic [          63:0] cpl_data;
  logic [           2:0] cpl_bytes;
  logic                  cpl_last;
  logic                  wr_cmd_valid;
  logic [AXI_ADDR_W-1:0] wr_addr;
  logic [           7:0] wr_len;
  logic                  wr_zero;
  logic                  wr_valid;
  logic [          63:0] wr_data;
  logic [           2:0] wr_bytes;
  logic                  wr_last;
  logic                  arready;
  logic                  awready;
  logic                  wready;
  logic                  rvalid;
  logic                  rid;
  logic [           1:0] rresp;
  logic                  bvalid;
  logic                  bid;
  logic [           1:0] bresp;

  cel_dma_formal dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .desc_cmd_valid_i(desc_cmd_valid),
      .desc_addr_i     (desc_addr),
      .desc_len_i      (desc_len),
      .desc_ready_i    (desc_ready),
      .rd_cmd_valid_i  (rd_cmd_valid),
      .rd_addr_i       (rd_addr),
      .rd_len_i        (rd_len),
      .rd_pack_i       (rd_pack),
      .rd_shake_ready_i(rd_shake_ready),
      .rd_pack_ready_i (rd_pack_ready),
      .cpl_cmd_valid_i (cpl_cmd_valid),
      .cpl_addr_i      (cpl_addr),
      .cpl_len_i       (cpl_len),
      .cpl_valid_i     (cpl_valid),
      .cpl_data_i      (cpl_data),
      .cpl_bytes_i     (cpl_bytes),
      .cpl_last_i      (cpl_last),
      .wr_cmd_valid_i  (wr_cmd_valid),
      .wr_addr_i       (wr_addr),
      .wr_len_i        (wr_len),
      .wr_zero_i       (wr_zero),
      .wr_valid_i      (wr_valid),
      .wr_data_i       (wr_data),
      .wr_bytes_i      (wr_bytes),
      .wr_last_i       (wr_last),
      .arready_i       (arready),
      .awready_i       (awready),
      .wready_i        (wready),
      .rvalid_i        (rvalid),
      .rid_i           (rid),
      .rresp_i         (rresp),
      .bvalid_i        (bvalid),
      .bid_i           (bid),
      .bresp_i         (bresp)
  );

  // one simulator reads $urandom as signed, so every draw goes through an unsigned variable
  function automatic int unsigned below(input int unsigned limit);
    int unsigned draw;
    draw = $urandom;
    return draw % limit;
  endfunction

  function automatic logic chance(input int unsigned per_mille);
    return below(1000) < per_mille;
  endfunction

  // Addresses fall near the end of a 4 KiB page half of the time, so that
  // bursts are split there.
  function automatic logic [AXI_ADDR_W-1:0] address();
    logic [AXI_ADDR_W-1:0] value;
    value = {$urandom, $urandom};
    if (chance(500)) value[11:0] = 12'hFFF - 12'(below(300));
    return value;
  endfunction

  // STIMULUS
  // Each stream closes a beat with the last flag at a random point, which
  // keeps the stream apart from the command lengths. That is legal for the
  // checks here, which look at the bus and at the order of read beats.
  // WREADY also stays low for long stretches
  int unsigned w_stall = 0;

  task automatic drive();
    abort = chance(3);
    desc_cmd_valid = chance(200);
    desc_addr = address();
    desc_len = 8'(below(256));
    desc_ready = chance(700);
    rd_cmd_valid = chance(300);
    rd_addr = address();
    rd_len = 8'(below(256));
    rd_pack = chance(500);
    rd_shake_ready = chance(700);
    rd_pack_ready = chance(700);
    cpl_cmd_valid = chance(100);
    cpl_addr = address();
    cpl_len = 8'(below(32));
    cpl_valid = chance(600);
    cpl_data = {$urandom, $urandom};
    cpl_bytes = 3'(below(8));
    cpl_last = chance(250);
    wr_cmd_valid = chance(200);
    wr_addr = address();
    wr_len = 8'(below(256));
    wr_zero = chance(200);
    wr_valid = chance(700);
    wr_data = {$urandom, $urandom};
    wr_bytes = 3'(below(8));
    wr_last = chance(60);
    arready = chance(500);
    awready = chance(500);
    if (w_stall != 0) w_stall--;
    else if (chance(5)) w_stall = 20 + below(200);
    wready = (w_stall == 0) && chance(600);
    rvalid = chance(600);
    rid = chance(500);
    rresp = chance(950) ? AXI_RESP_OKAY : 2'(below(4));
    bvalid = chance(500);
    bid = chance(500);
    bresp = chance(950) ? AXI_RESP_OKAY : 2'(below(4));
  endtask

  // REACHED CASES
  int unsigned desc_beats = 0;
  int unsigned data_beats = 0;
  int unsigned dropped = 0;
  int unsigned eight_out = 0;
  int unsigned page_splits = 0;
  int unsigned wlasts = 0;
  int unsigned responses = 0;
  int unsigned skid_holds = 0;
  int unsigned skid_aborts = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dut.beat_valid[0]) desc_beats <= desc_beats + 1;
      if (dut.beat_valid[1]) data_beats <= data_beats + 1;
      if (dut.r_take && dut.rid && dut.r_head.dropped) dropped <= dropped + 1;
      if (dut.reads_out_q == 8) eight_out <= eight_out + 1;
      if (dut.ar_take && (dut.araddr[11:0] + 12'({dut.arlen, 3'b000}) + 12'd8 == 12'd0)) begin
        page_splits <= page_splits + 1;
      end
      if (dut.w_take && dut.wlast) wlasts <= wlasts + 1;
      if (dut.b_take) responses <= responses + 1;
      if (dut.w_skid_valid && !wready) skid_holds <= skid_holds + 1;
      if (dut.w_skid_valid && dut.u_dma.u_wr_track.w_skid_q.id && abort) begin
        skid_aborts <= skid_aborts + 1;
      end
    end
  end

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drive();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (CYCLES) begin
      @(negedge clk);
      drive();
    end

    $display("read beats: %0d descriptor, %0d data, %0d dropped after an abort", desc_beats,
             data_beats, dropped);
    $display("cycles with 8 reads outstanding: %0d, bursts ending at a page end: %0d", eight_out,
             page_splits);
    $display("write bursts closed: %0d, responses: %0d", wlasts, responses);
    $display("cycles with a held W skid entry: %0d, aborts on a data beat there: %0d", skid_holds,
             skid_aborts);
    if (desc_beats < 100 || data_beats < 100) $error("too few read beats");
    if (dropped == 0) $error("no beat of a dropped burst");
    if (eight_out == 0) $error("never 8 reads outstanding");
    if (page_splits == 0) $error("no burst ending at a page end");
    if (wlasts < 100 || responses < 100) $error("too few write bursts");
    if (skid_holds == 0) $error("the W skid entry never held a beat");
    if (skid_aborts == 0) $error("no abort with a data beat in the W skid entry");
    $display("PASS formal_twin_dma");
    $finish;
  end
endmodule
