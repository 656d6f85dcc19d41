// Unit testbench of cel_dma against the AXI memory model, selected by +test=NAME.
module tb;
  import cel_pkg::*;
  import tb_axi_pkg::*;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT SIGNALS
  logic abort;
  logic desc_cmd_valid, desc_cmd_ready, desc_valid, desc_ready, desc_done, desc_error;
  dma_read_cmd_t desc_cmd;
  bs_beat_t desc_beat;
  logic rd_cmd_valid, rd_cmd_ready, rd_shake_valid, rd_shake_ready, rd_pack_valid, rd_pack_ready;
  logic rd_done, rd_error;
  dma_read_cmd_t rd_cmd;
  bs_beat_t rd_shake, rd_pack;
  logic cpl_cmd_valid, cpl_cmd_ready, cpl_valid, cpl_ready, cpl_done, cpl_error;
  dma_write_cmd_t cpl_cmd;
  bs_beat_t cpl_beat;
  logic wr_cmd_valid, wr_cmd_ready, wr_valid, wr_ready, wr_done, wr_error, wr_idle, idle;
  logic bus_error;
  logic [BOUND_W-1:0] bus_bound = BOUND_RESET;
  logic stall, abandoned;
  logic buf_sec, buf_fault;
  logic w_error;
  dma_write_cmd_t wr_cmd;
  bs_beat_t wr_beat;
  logic [3:0] awid, arid, bid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen, wstrb;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [63:0] wdata, rdata;

  cel_dma dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .bus_bound_i     (bus_bound),
      .desc_cmd_valid_i(desc_cmd_valid),
      .desc_cmd_ready_o(desc_cmd_ready),
      .desc_cmd_i      (desc_cmd),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_o          (desc_beat),
      .desc_done_o     (desc_done),
      .desc_error_o    (desc_error),
      .rd_cmd_valid_i  (rd_cmd_valid),
      .rd_cmd_ready_o  (rd_cmd_ready),
      .rd_cmd_i        (rd_cmd),
      .rd_shake_valid_o(rd_shake_valid),
      .rd_shake_ready_i(rd_shake_ready),
      .rd_shake_o      (rd_shake),
      .rd_pack_valid_o (rd_pack_valid),
      .rd_pack_ready_i (rd_pack_ready),
      .rd_pack_o       (rd_pack),
      .rd_done_o       (rd_done),
      .rd_error_o      (rd_error),
      .cpl_cmd_valid_i (cpl_cmd_valid),
      .cpl_cmd_ready_o (cpl_cmd_ready),
      .cpl_cmd_i       (cpl_cmd),
      .cpl_valid_i     (cpl_valid),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl_beat),
      .cpl_done_o      (cpl_done),
      .cpl_error_o     (cpl_error),
      .cpl_w_idle_o    (),
      .wr_cmd_valid_i  (wr_cmd_valid),
      .wr_cmd_ready_o  (wr_cmd_ready),
      .wr_cmd_i        (wr_cmd),
      .wr_valid_i      (wr_valid),
      .wr_ready_o      (wr_ready),
      .wr_i            (wr_beat),
      .wr_done_o       (wr_done),
      .wr_error_o      (wr_error),
      .wr_idle_o       (wr_idle),
      .idle_o          (idle),
      .bus_wait_o      (),
      .bus_error_o     (bus_error),
      .stall_o         (stall),
      .abandoned_o     (abandoned),
      .sec_o           (buf_sec),
      .fault_o         (buf_fault),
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

  // SCOREBOARD STATE
  localparam logic [39:0] READ_BASE = 40'h12_3400_0000;
  localparam int unsigned READ_SPAN = 1 << 20;

  typedef struct {
    logic [39:0] addr;
    int unsigned len;
    read_dst_e   dst;
    bit          loose;  // only a correct prefix followed by zeros is required
  } rd_req_t;

  typedef struct {
    logic [39:0] addr;
    int unsigned len;
    logic [7:0]  data[$];
    bit          loose;
  } wr_req_t;

  int unsigned        errors;
  string              test_name;

  // per client: 0 descriptor, 1 data read
  rd_req_t            rd_todo     [2] [$];
  rd_req_t            rd_live     [2] [$];
  int unsigned        rd_pos      [2];
  bit                 rd_err_seen [2];
  bit                 rd_zero_seen[2];
  int unsigned        rd_completed[2];
  int unsigned        rd_ready_pct[2];
  bit                 desc_stall;

  // per client: 0 completion, 1 data write
  wr_req_t            wr_todo     [2] [$];
  wr_req_t            wr_stream   [2] [$];
  wr_req_t            wr_live     [2] [$];
  int unsigned        wr_pos      [2];
  int unsigned        wr_completed[2];
  int unsigned        wr_valid_pct[2];

  // write ranges cut short by an abort or reset, checked byte by byte later
  wr_req_t            wr_cut      [$];
  logic        [39:0] wr_next;

  function automatic void fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  function automatic logic [1:0] mem_resp(input logic [39:0] addr);
    return u_mem.range_resp(addr);
  endfunction

  // expected read byte: zero from the first failing beat of the command on
  function automatic int first_error_beat(input rd_req_t r);
    logic [39:0] base;
    int beats;
    base  = {r.addr[39:3], 3'b000};
    beats = (int'(r.addr[2:0]) + r.len + 7) / 8;
    for (int b = 0; b < beats; b++) if (mem_resp(base + 40'(8 * b)) != 2'b00) return b;
    return -1;
  endfunction

  // COMMAND DRIVERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_cmd_valid <= 1'b0;
      rd_cmd_valid   <= 1'b0;
      cpl_cmd_valid  <= 1'b0;
      wr_cmd_valid   <= 1'b0;
    end else begin
      if (desc_cmd_valid && desc_cmd_ready) begin
        rd_live[0].push_back(rd_todo[0].pop_front());
      end
      if (rd_cmd_valid && rd_cmd_ready) begin
        if (!abort) rd_live[1].push_back(rd_todo[1][0]);
        void'(rd_todo[1].pop_front());
      end
      if (cpl_cmd_valid && cpl_cmd_ready) begin
        wr_stream[0].push_back(wr_todo[0][0]);
        wr_live[0].push_back(wr_todo[0].pop_front());
      end
      if (wr_cmd_valid && wr_cmd_ready) begin
        if (!abort) begin
          wr_stream[1].push_back(wr_todo[1][0]);
          wr_live[1].push_back(wr_todo[1][0]);
        end
        void'(wr_todo[1].pop_front());
      end
      desc_cmd_valid <= (rd_todo[0].size() != 0);
      if (rd_todo[0].size() != 0)
        desc_cmd <= '{addr: rd_todo[0][0].addr, len: rd_todo[0][0].len, dst: RDST_SHAKE};
      rd_cmd_valid <= (rd_todo[1].size() != 0) && !abort;
      if (rd_todo[1].size() != 0)
        rd_cmd <= '{addr: rd_todo[1][0].addr, len: rd_todo[1][0].len, dst: rd_todo[1][0].dst};
      cpl_cmd_valid <= (wr_todo[0].size() != 0);
      if (wr_todo[0].size() != 0) cpl_cmd <= '{addr: wr_todo[0][0].addr, len: wr_todo[0][0].len, zero: 1'b0};
      wr_cmd_valid <= (wr_todo[1].size() != 0) && !abort;
      if (wr_todo[1].size() != 0) wr_cmd <= '{addr: wr_todo[1][0].addr, len: wr_todo[1][0].len, zero: 1'b0};
    end
  end

  // WRITE STREAM DRIVERS
  function automatic bs_beat_t next_beat(input int c);
    bs_beat_t b;
    int unsigned left;
    b = '0;
    left = wr_stream[c][0].len - wr_pos[c];
    b.nbytes = (left >= 8) ? 4'd8 : 4'(left);
    b.last = (left <= 8);
    for (int k = 0; k < 8; k++)
    if (k < int'(b.nbytes)) b.data[8*k+:8] = wr_stream[c][0].data[wr_pos[c]+k];
    return b;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      wr_valid  <= 1'b0;
      wr_pos = '{0, 0};
    end else begin
      if (cpl_valid && cpl_ready) begin
        wr_pos[0] += cpl_beat.nbytes;
        if (cpl_beat.last) begin
          void'(wr_stream[0].pop_front());
          wr_pos[0] = 0;
        end
      end
      if (wr_valid && wr_ready && !abort) begin
        wr_pos[1] += wr_beat.nbytes;
        if (wr_beat.last) begin
          void'(wr_stream[1].pop_front());
          wr_pos[1] = 0;
        end
      end
      if (abort) begin
        wr_stream[1].delete();
        wr_pos[1] = 0;
      end
      if (!cpl_valid || cpl_ready) begin
        cpl_valid <= (wr_stream[0].size() != 0) && chance(wr_valid_pct[0]);
        if (wr_stream[0].size() != 0) cpl_beat <= next_beat(0);
      end
      if (!wr_valid || wr_ready || abort) begin
        wr_valid <= (wr_stream[1].size() != 0) && chance(wr_valid_pct[1]) && !abort;
        if (wr_stream[1].size() != 0) wr_beat <= next_beat(1);
      end
    end
  end

  // READ STREAM CHECKERS
  task automatic check_read_beat(input int c, input bs_beat_t b, input read_dst_e dst,
                                 input bit done, input bit error);
    rd_req_t r;
    int e;
    logic [39:0] base;
    if (rd_live[c].size() == 0) begin
      fail($sformatf("client %0d: beat with no command", c));
      return;
    end
    r = rd_live[c][0];
    base = {r.addr[39:3], 3'b000};
    e = first_error_beat(r);
    if (c == 1 && dst != r.dst) fail($sformatf("read beat on the wrong destination"));
    if (b.nbytes == 0 || b.nbytes > 8) fail($sformatf("client %0d: nbytes %0d", c, b.nbytes));
    if (!b.last && b.nbytes != 8) fail($sformatf("client %0d: short beat before last", c));
    if (b.last != (rd_pos[c] + b.nbytes == r.len)) begin
      fail($sformatf("client %0d: last at %0d of %0d", c, rd_pos[c] + b.nbytes, r.len));
    end
    for (int k = 0; k < int'(b.nbytes); k++) begin
      logic [39:0] a;
      logic [7:0] got, want;
      a = r.addr + 40'(rd_pos[c] + k);
      got = b.data[8*k+:8];
      want = pattern(a);
      if (e >= 0 && int'((a - base) >> 3) >= e) want = 8'h00;
      if (r.loose) begin
        if (rd_zero_seen[c] && got != 0)
          fail($sformatf("client %0d: data after zeros at %h", c, a));
        if (got != want) begin
          if (got != 0)
            fail($sformatf("client %0d: loose byte %h: got %h want %h", c, a, got, want));
          rd_zero_seen[c] = 1;
        end
      end else if (got != want) begin
        fail($sformatf(
             "client %0d: byte %h (cmd %h+%0d): got %h want %h", c, a, r.addr, r.len, got, want));
      end
    end
    rd_pos[c] += b.nbytes;
    if (done != b.last) fail($sformatf("client %0d: done %0b with last %0b", c, done, b.last));
    if (b.last) begin
      bit want_error;
      want_error = (e >= 0) || r.loose;
      if (error != want_error) begin
        fail($sformatf(
             "client %0d: error %0b, want %0b (cmd %h+%0d)", c, error, want_error, r.addr, r.len));
      end
      void'(rd_live[c].pop_front());
      rd_pos[c] = 0;
      rd_zero_seen[c] = 0;
      rd_completed[c]++;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_ready <= 1'b0;
      rd_shake_ready <= 1'b0;
      rd_pack_ready <= 1'b0;
      rd_pos = '{0, 0};
      rd_zero_seen = '{0, 0};
    end else begin
      if (desc_valid && desc_ready)
        check_read_beat(0, desc_beat, RDST_SHAKE, desc_done, desc_error);
      else if (desc_done) fail("desc_done without a last beat");
      if (rd_shake_valid && rd_shake_ready)
        check_read_beat(1, rd_shake, RDST_SHAKE, rd_done, rd_error);
      else if (rd_pack_valid && rd_pack_ready)
        check_read_beat(1, rd_pack, RDST_PACK, rd_done, rd_error);
      else if (rd_done) fail("rd_done without a last beat");
      if (rd_shake_valid && rd_pack_valid) fail("both data destinations valid");
      if (abort && (rd_shake_valid || rd_pack_valid)) fail("data stream valid during abort");
      if (abort) begin
        rd_live[1].delete();
        rd_pos[1] = 0;
        rd_zero_seen[1] = 0;
      end
      desc_ready <= chance(rd_ready_pct[0]) && !desc_stall;
      rd_shake_ready <= chance(rd_ready_pct[1]);
      rd_pack_ready <= chance(rd_ready_pct[1]);
    end
  end

  // WRITE COMPLETION CHECKERS
  task automatic check_write(input int c, input bit error);
    wr_req_t w;
    bit want_error;
    if (wr_live[c].size() == 0) begin
      fail($sformatf("write client %0d: done with no command", c));
      return;
    end
    w = wr_live[c].pop_front();
    want_error = w.loose;
    for (int unsigned i = 0; i < w.len; i += 8) begin
      if (mem_resp({w.addr[39:3], 3'b000} + 40'(((w.addr[2:0] + i) >> 3) * 8)) != 2'b00)
        want_error = 1;
    end
    if (mem_resp({w.addr[39:3], 3'b000} + 40'(((w.addr[2:0] + w.len - 1) >> 3) * 8)) != 2'b00)
      want_error = 1;
    if (error != want_error)
      fail($sformatf(
           "write client %0d: error %0b want %0b at %h+%0d", c, error, want_error, w.addr, w.len));
    if (!want_error) begin
      for (int unsigned i = 0; i < w.len; i++) begin
        if (u_mem.read_byte(w.addr + 40'(i)) != w.data[i]) begin
          fail($sformatf(
               "write client %0d: byte %h got %h want %h",
               c,
               w.addr + 40'(i),
               u_mem.read_byte(
                   w.addr + 40'(i)
               ),
               w.data[i]
               ));
          break;
        end
      end
    end
    for (int k = 1; k <= 8; k++) begin
      if (u_mem.read_byte(w.addr - 40'(k)) != pattern(w.addr - 40'(k)))
        fail($sformatf("write below %h touched", w.addr));
      if (u_mem.read_byte(w.addr + 40'(w.len - 1 + k)) != pattern(w.addr + 40'(w.len - 1 + k)))
        fail($sformatf("write above %h+%0d touched", w.addr, w.len));
    end
    wr_completed[c]++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_done) check_write(0, cpl_error);
      else if (cpl_error) fail("cpl_error without done");
      if (wr_done) check_write(1, wr_error);
      else if (wr_error) fail("wr_error without done");
      if (abort) begin
        while (wr_live[1].size() != 0) wr_cut.push_back(wr_live[1].pop_front());
      end
    end
  end

  // ZERO STROBES AFTER ABORT
  // W beats are matched with their bursts so that a beat of an aborted write
  // with live strobes after the abort can be counted. Only the beat already
  // presented on W when the abort arrives may still leave with its strobes.
  // A beat may leave before the AW handshake of its burst, so each beat
  // records whether it left after the abort started.
  typedef struct {
    logic [39:0] addr;
    logic [3:0]  id;
    int unsigned beat;
  } aw_seen_t;
  aw_seen_t           aw_seen       [$];
  logic        [73:0] w_seen        [$];
  bit                 abort_started;
  int unsigned        late_beats;

  function automatic bit in_cut(input logic [39:0] a);
    foreach (wr_cut[i]) begin
      if (a + 8 > wr_cut[i].addr && a < wr_cut[i].addr + 40'(wr_cut[i].len)) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_seen.delete();
      w_seen.delete();
    end else begin
      if (awvalid && awready) aw_seen.push_back('{addr: awaddr, id: awid, beat: 0});
      if (wvalid && wready) w_seen.push_back({abort_started, wdata, wstrb, wlast});
      while (aw_seen.size() != 0 && w_seen.size() != 0) begin
        logic [73:0] w;
        logic [39:0] a;
        w = w_seen.pop_front();
        a = aw_seen[0].addr + 40'(8 * aw_seen[0].beat);
        if (w[73] && aw_seen[0].id == 4'd1 && w[8:1] != 0 && in_cut(a)) late_beats++;
        aw_seen[0].beat++;
        if (w[0]) void'(aw_seen.pop_front());
      end
    end
  end

  // STRAY REPORTS
  int unsigned bus_errors;
  always @(posedge clk) begin
    if (!rst_n) bus_errors = 0;
    else if (bus_error) bus_errors++;
  end

  // BUFFER ERROR REPORTS
  // fault_first_done: a double-bit fault was reported before the done of the
  // data read that carried it
  int unsigned sec_pulses;
  int unsigned fault_pulses;
  bit          fault_first_done;
  always @(posedge clk) begin
    if (!rst_n) begin
      sec_pulses = 0;
      fault_pulses = 0;
      fault_first_done = 0;
    end else begin
      if (buf_sec) sec_pulses++;
      if (buf_fault) fault_pulses++;
      if (w_error) fail("a W beat failed its parity check with no upset");
      if (rd_done && rd_error && fault_pulses != 0 && !buf_fault) fault_first_done = 1;
      if (rd_done && rd_error && fault_pulses == 0 && test_name == "buffer")
        fail("a failed data read done before any double-bit fault");
    end
  end

  // FULL DATA BURSTS IN FLIGHT
  logic [7:0] ar_lens[2][$];
  int unsigned full_out;
  int unsigned full_peak;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_lens[0].delete();
      ar_lens[1].delete();
      full_out = 0;
    end else begin
      if (rvalid && rready && rlast && rid < 2 && ar_lens[rid[0]].size() != 0) begin
        if (rid == 1 && ar_lens[1][0] == 8'd15) full_out--;
        void'(ar_lens[rid[0]].pop_front());
      end
      if (arvalid && arready) begin
        ar_lens[arid[0]].push_back(arlen);
        if (arid == 1 && arlen == 8'd15) full_out++;
      end
      if (full_out > full_peak) full_peak = full_out;
    end
  end

  // RESPONSE SLICES
  // Beats and responses are counted where they enter the DMA and where they
  // leave its response slices, and every read burst counts from its AR
  // handshake until its last beat has left the slice.
  int unsigned r_port_beats;
  int unsigned r_slice_beats;
  int unsigned b_port_resps;
  int unsigned b_slice_resps;
  int unsigned reads_held;
  int unsigned reads_held_peak;
  int unsigned r_run;
  int unsigned r_run_peak;
  int unsigned r_stalls;
  logic r_slice_take;
  logic r_slice_last;
  logic b_slice_take;

  assign r_slice_take = dut.u_rd_track.u_r_slice.out_valid_o && dut.u_rd_track.u_r_slice.out_ready_i;
  assign r_slice_last = dut.u_rd_track.u_r_slice.out_data_o[0];
  assign b_slice_take = dut.u_wr_track.b_valid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_port_beats = 0;
      r_slice_beats = 0;
      b_port_resps = 0;
      b_slice_resps = 0;
      reads_held = 0;
      r_run = 0;
    end else begin
      if (rvalid && rready) r_port_beats++;
      if (r_slice_take) r_slice_beats++;
      if (bvalid && bready) b_port_resps++;
      if (b_slice_take) b_slice_resps++;
      if (arvalid && arready) reads_held++;
      if (r_slice_take && r_slice_last && reads_held != 0) reads_held--;
      if (reads_held > reads_held_peak) reads_held_peak = reads_held;
      if (reads_held > 8) fail($sformatf("%0d reads outstanding with the slice", reads_held));
      if (rvalid && !rready) r_stalls++;
      r_run = (rvalid && rready) ? r_run + 1 : 0;
      if (r_run > r_run_peak) r_run_peak = r_run;
    end
  end

  // W CHANNEL
  // W beats held by WREADY are counted on the first and the last beat of a
  // burst, and a cycle without a beat inside a burst is a gap, which the
  // buffered bursts never need.
  bit          w_first;
  int unsigned w_first_stalls;
  int unsigned w_last_stalls;
  int unsigned w_gaps;
  int unsigned w_run;
  int unsigned w_run_peak;
  bit          w_block_random;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_first = 1;
      w_run   = 0;
    end else begin
      if (wvalid && !wready && w_first) w_first_stalls++;
      if (wvalid && !wready && wlast) w_last_stalls++;
      if (!wvalid && !w_first) w_gaps++;
      w_run = (wvalid && wready) ? w_run + 1 : 0;
      if (w_run > w_run_peak) w_run_peak = w_run;
      if (wvalid && wready) w_first = wlast;
    end
  end

  // long WREADY stalls at random points while w_block_random is set
  always begin
    @(posedge clk);
    if (w_block_random) begin
      repeat (rnd_range(20, 300)) @(posedge clk);
      u_mem.w_block = 1'b1;
      repeat (rnd_range(50, 400)) @(posedge clk);
      u_mem.w_block = 1'b0;
    end
  end

  // QUIET IN RESET
  always @(posedge clk) begin
    if (!rst_n && (arvalid || awvalid || wvalid || rready || bready)) fail("AXI active in reset");
    if (!rst_n && (desc_cmd_ready || rd_cmd_ready || cpl_cmd_ready || wr_cmd_ready))
      fail("command ready in reset");
  end

  // REQUEST GENERATORS
  function automatic logic [39:0] pick_read_addr(input int unsigned len);
    logic [39:0] a;
    if (chance(30)) begin
      // start a little before a 4 KiB boundary
      a = READ_BASE + 40'(rnd_range(1, READ_SPAN / 4096 - 2) * 4096) - 40'(rnd_range(1, 200));
    end else begin
      a = READ_BASE + 40'(rnd_range(0, READ_SPAN - 8192));
    end
    return a;
  endfunction

  task automatic add_read(input int c, input int unsigned len, input logic [39:0] addr = '0,
                          input bit loose = 0);
    rd_req_t r;
    r.len   = len;
    r.addr  = (addr == '0) ? pick_read_addr(len) : addr;
    r.dst   = (c == 1 && chance(50)) ? RDST_PACK : RDST_SHAKE;
    r.loose = loose;
    rd_todo[c].push_back(r);
  endtask

  task automatic add_write(input int c, input int unsigned len, input logic [39:0] addr = '0,
                           input bit loose = 0);
    wr_req_t w;
    w.len = len;
    if (addr == '0) begin
      wr_next += 40'(rnd_range(16, 5000));
      w.addr = wr_next;
      wr_next += 40'(len);
    end else begin
      w.addr = addr;
    end
    w.loose = loose;
    for (int unsigned i = 0; i < len; i++) w.data.push_back(8'(rnd()));
    wr_todo[c].push_back(w);
  endtask

  function automatic bit all_done();
    bit d;
    d = 1;
    for (int c = 0; c < 2; c++) begin
      d &= rd_todo[c].size() == 0 && rd_live[c].size() == 0;
      d &= wr_todo[c].size() == 0 && wr_live[c].size() == 0;
    end
    return d;
  endfunction

  task automatic wait_drain(input int unsigned limit = 200000);
    int unsigned n;
    n = 0;
    while (!(all_done() && idle && u_mem.quiet())) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf(
             "no drain: rd %0d/%0d live %0d/%0d wr %0d/%0d live %0d/%0d idle %0b",
             rd_todo[0].size(),
             rd_todo[1].size(),
             rd_live[0].size(),
             rd_live[1].size(),
             wr_todo[0].size(),
             wr_todo[1].size(),
             wr_live[0].size(),
             wr_live[1].size(),
             idle
             ));
        $finish;
      end
    end
    repeat (5) @(posedge clk);
    if (!wr_idle) fail("wr_idle low when drained");
  endtask

  task automatic set_pressure(input int unsigned level);
    u_mem.rd_latency = (level == 0) ? 2 : rnd_range(2, 40);
    u_mem.wr_latency = rnd_range(1, 20);
    u_mem.ar_ready_pct = (level == 0) ? 100 : rnd_range(30, 100);
    u_mem.aw_ready_pct = (level == 0) ? 100 : rnd_range(30, 100);
    u_mem.w_ready_pct = (level == 0) ? 100 : rnd_range(30, 100);
    u_mem.r_valid_pct = (level == 0) ? 100 : rnd_range(30, 100);
    u_mem.b_valid_pct = (level == 0) ? 100 : rnd_range(30, 100);
    rd_ready_pct = (level == 0) ? '{100, 100} : '{rnd_range(20, 100), rnd_range(20, 100)};
    wr_valid_pct = (level == 0) ? '{100, 100} : '{rnd_range(20, 100), rnd_range(20, 100)};
  endtask

  task automatic random_traffic(input int unsigned count, input int unsigned max_len);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned kind;
      kind = rnd_range(0, 3);
      if (kind == 0) add_read(0, rnd_range(1, max_len / 4 + 1));
      if (kind == 1) add_read(1, chance(20) ? rnd_range(1, 24) : rnd_range(1, max_len));
      if (kind == 2) add_write(0, chance(50) ? 16 : rnd_range(1, 200));
      if (kind == 3) add_write(1, chance(20) ? rnd_range(1, 24) : rnd_range(1, max_len));
    end
  endtask

  task automatic pulse_abort(input int unsigned cycles);
    abort_started = 1;
    late_beats = 0;
    abort <= 1'b1;
    repeat (cycles) @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
  endtask

  task automatic check_cut_writes();
    if (late_beats > 1)
      fail($sformatf("%0d beats of aborted writes kept their strobes", late_beats));
    abort_started = 0;
    foreach (wr_cut[i]) begin
      for (int unsigned k = 0; k < wr_cut[i].len; k++) begin
        logic [7:0] got;
        got = u_mem.read_byte(wr_cut[i].addr + 40'(k));
        if (got != wr_cut[i].data[k] && got != pattern(wr_cut[i].addr + 40'(k))) begin
          fail($sformatf("aborted write byte %h holds %h", wr_cut[i].addr + 40'(k), got));
          break;
        end
      end
    end
    wr_cut.delete();
  endtask

  // TESTS
  task automatic test_random();
    for (int phase = 0; phase < 6; phase++) begin
      set_pressure(phase == 0 ? 0 : 1);
      random_traffic(60, 5000);
      wait_drain();
    end
  endtask

  task automatic test_outstanding();
    set_pressure(0);
    u_mem.rd_latency = 120;
    for (int i = 0; i < 40; i++) begin
      add_read(0, rnd_range(1, 24));
      add_read(1, rnd_range(1, 24));
    end
    // long reads near page ends split into short bursts as well
    for (int i = 0; i < 8; i++) add_read(1, rnd_range(2000, 5000));
    wait_drain();
    if (u_mem.max_outstanding_seen != 8)
      fail($sformatf("peak of %0d reads outstanding, want 8", u_mem.max_outstanding_seen));
    // page-aligned data reads at 200 cycles latency with a consumer that keeps up
    begin
      localparam int unsigned Latency = 200;
      localparam int unsigned Reads = 4;
      localparam int unsigned Bytes = 8192;
      longint start, cycles, limit;
      u_mem.rd_latency = Latency;
      full_peak = 0;
      for (int i = 0; i < Reads; i++) add_read(1, Bytes, READ_BASE + 40'h4_0000 + 40'(i * Bytes));
      start = $time / 10;
      wait_drain();
      cycles = $time / 10 - start;
      // eight bursts of 16 beats in flight per latency and transfer time
      limit  = longint'(Reads * Bytes / 8) * (Latency + 32) / 128 + 500;
      $display("8 KiB reads at latency %0d: %0d cycles, %0d full bursts outstanding at most",
               Latency, cycles, full_peak);
      if (full_peak != 8) fail($sformatf("%0d full data bursts outstanding, want 8", full_peak));
      if (cycles > limit)
        fail($sformatf("%0d cycles for the long reads, limit %0d", cycles, limit));
    end
  endtask

  task automatic test_errors();
    logic [39:0] hole;
    set_pressure(1);
    // SLVERR in the middle of reads, DECERR on writes
    u_mem.err_ranges.push_back('{lo: READ_BASE + 40'h1_0000, hi: READ_BASE + 40'h1_0013,
                               resp: 2'b10});
    u_mem.err_ranges.push_back('{lo: READ_BASE + 40'h2_0FF9, hi: READ_BASE + 40'h2_1001,
                               resp: 2'b11});
    for (int i = 0; i < 30; i++) begin
      add_read(1, rnd_range(100, 5000), READ_BASE + 40'h1_0000 - 40'(rnd_range(1, 4000)));
      add_read(0, rnd_range(1, 300), READ_BASE + 40'h2_0FF9 - 40'(rnd_range(0, 200)));
      add_read(1, rnd_range(1, 3000));
    end
    wait_drain();
    for (int j = 0; j < 8; j++) begin
      int unsigned len;
      wr_next += 40'h1_0000;
      hole = wr_next + 40'(rnd_range(0, 4095));
      u_mem.err_ranges.push_back('{lo: hole, hi: hole + 40'd1, resp: (j % 2 == 0) ? 2'b11 : 2'b10
                                 });
      case (j % 4)
        0: begin
          len = rnd_range(100, 5000);
          add_write(1, len, hole - 40'(rnd_range(0, len - 1)));
        end
        1: begin
          len = rnd_range(1, 9);
          add_write(1, len, hole - 40'(rnd_range(0, len - 1)));
        end
        2: add_write(0, 16, {hole[39:4], 4'h0});
        default: add_write(1, rnd_range(1, 300), {hole[39:3], 3'b000} + 40'd8);
      endcase
      wr_next += 40'h1_0000;
    end
    wait_drain();
    u_mem.err_ranges.delete();
  endtask

  task automatic test_abort();
    for (int round = 0; round < 12; round++) begin
      set_pressure(1);
      for (int i = 0; i < 4; i++) begin
        add_read(1, rnd_range(1000, 5000));
        add_write(1, rnd_range(1000, 5000));
        add_read(0, rnd_range(1, 200));
        add_write(0, 16);
      end
      repeat (rnd_range(20, 400)) @(posedge clk);
      if (dut.u_rd_track.outstanding_q == 0) fail("abort test: no burst outstanding");
      pulse_abort(rnd_range(4, 10));
      while (rd_todo[1].size() != 0 || wr_todo[1].size() != 0) @(posedge clk);
      wait_drain();
      check_cut_writes();
      // clean transfers after the abort
      add_read(1, rnd_range(1, 3000));
      add_write(1, rnd_range(1, 3000));
      wait_drain();
    end
  endtask

  task automatic test_protocol();
    set_pressure(0);
    // stray R beat on ID 1 while a read waits on its consumer
    rd_ready_pct = '{100, 0};
    add_read(1, 20, READ_BASE + 40'h300, 1);
    repeat (60) @(posedge clk);
    u_mem.stray_r_id = 1;
    repeat (10) @(posedge clk);
    rd_ready_pct = '{100, 100};
    wait_drain();
    // stray R beat on an unused ID
    rd_ready_pct = '{100, 0};
    add_read(1, 20, READ_BASE + 40'h400, 1);
    repeat (60) @(posedge clk);
    u_mem.stray_r_id = 7;
    repeat (10) @(posedge clk);
    rd_ready_pct = '{100, 100};
    wait_drain();
    // stray B on ID 1 while a write waits for its data
    wr_valid_pct = '{100, 0};
    add_write(1, 40, '0, 1);
    repeat (30) @(posedge clk);
    u_mem.stray_b_id = 1;
    repeat (10) @(posedge clk);
    wr_valid_pct = '{100, 100};
    wait_drain();
    if (bus_errors != 0)
      fail($sformatf("%0d stray reports for strays of running commands", bus_errors));
    // stray B between transfers is reported at once and fails no completion write
    u_mem.stray_b_id = 0;
    repeat (20) @(posedge clk);
    if (bus_errors != 1)
      fail($sformatf("%0d stray reports after a stray B while idle", bus_errors));
    add_write(0, 16);
    wait_drain();
    // stray R on ID 0 with nothing outstanding, while idle
    u_mem.stray_r_id = 0;
    repeat (20) @(posedge clk);
    if (bus_errors != 2)
      fail($sformatf("%0d stray reports after a stray R while idle", bus_errors));
    if (u_mem.r_busy) fail("stray R beat not accepted");
    add_read(0, 64);
    add_read(1, 100);
    add_write(0, 16);
    wait_drain();
    // stray R on an unused ID while an abort drains the data reads
    u_mem.rd_latency = 100;
    add_read(1, 3000);
    repeat (20) @(posedge clk);
    u_mem.stray_r_id = 5;
    pulse_abort(8);
    abort_started = 0;
    while (rd_todo[1].size() != 0) @(posedge clk);
    wait_drain();
    u_mem.rd_latency = 2;
    if (bus_errors != 3)
      fail($sformatf("%0d stray reports after a stray R in an abort", bus_errors));
    add_read(1, 300);
    add_write(1, 300);
    add_write(0, 16);
    wait_drain();
    if (bus_errors != 3) fail("stray report without a stray");
    // early and missing RLAST
    for (int i = 0; i < 4; i++) begin
      u_mem.early_rlast_id = 1;
      add_read(1, 500, READ_BASE + 40'h5000 + 40'(i * 1024), 1);
      wait_drain();
      u_mem.missing_rlast_id = 0;
      add_read(0, 128, READ_BASE + 40'h9000 + 40'(i * 512), 1);
      wait_drain();
      add_read(1, 300);
      add_read(0, 64);
      wait_drain();
    end
  endtask

  // upsets in the data read buffer: one flipped bit per word is corrected,
  // two fail the read from that beat on
  task automatic flip_buffer_bits(input logic [31:0] mask);
    for (int i = 0; i < 256; i++) begin
      dut.u_data_rd.g_ram_buf.u_buf.u_ram.g_macro.g_bank[0].g_tile[0].u_tile.g_32x256.u_macro.mem[i]
          ^= mask;
    end
  endtask

  // Corrected words are counted on sec_o, and a double-bit word raises
  // fault_o before the done of its read, which still fails.
  task automatic test_buffer();
    set_pressure(0);
    for (int round = 0; round < 4; round++) begin
      bit two;
      two = (round % 2 == 1);
      rd_ready_pct = '{100, 0};
      add_read(1, rnd_range(400, 1000), '0, two);
      repeat (200) @(posedge clk);
      if (dut.u_data_rd.buf_level < 40) fail("read buffer not filled for the upset test");
      sec_pulses = 0;
      fault_pulses = 0;
      fault_first_done = 0;
      flip_buffer_bits(two ? 32'h0000_0011 : 32'h0000_0100);
      rd_ready_pct = '{100, 100};
      wait_drain();
      flip_buffer_bits(two ? 32'h0000_0011 : 32'h0000_0100);
      if (two) begin
        if (fault_pulses == 0) fail("no fault for double-bit buffer words");
        if (!fault_first_done) fail("fault not reported before the failed read's done");
        if (sec_pulses != 0)
          fail($sformatf("%0d corrections counted for double-bit words", sec_pulses));
      end else begin
        if (sec_pulses < 30) fail($sformatf("only %0d corrected words counted", sec_pulses));
        if (fault_pulses != 0) fail("fault for single-bit buffer words");
      end
    end
    rd_ready_pct = '{100, 100};
    // a clean read afterwards reports nothing
    sec_pulses   = 0;
    fault_pulses = 0;
    add_read(1, 2000);
    wait_drain();
    if (sec_pulses != 0 || fault_pulses != 0) fail("error reports on a clean read");
  endtask

  task automatic test_isolation();
    set_pressure(0);
    u_mem.rd_latency = 10;
    desc_stall = 1;
    for (int i = 0; i < 6; i++) add_read(0, 128);
    for (int i = 0; i < 20; i++) add_read(1, rnd_range(100, 3000));
    while (rd_todo[1].size() != 0 || rd_live[1].size() != 0) begin
      @(posedge clk);
      if (rd_completed[0] != 0) fail("descriptor client moved while stalled");
    end
    desc_stall = 0;
    wait_drain();
  endtask

  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      set_pressure(1);
      random_traffic(30, 3000);
      repeat (rnd_range(50, 600)) @(posedge clk);
      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        rd_todo[c].delete();
        rd_live[c].delete();
        wr_todo[c].delete();
        wr_live[c].delete();
        wr_stream[c].delete();
      end
      wr_cut.delete();
      // commands wait at the first edge after reset
      add_read(1, 100);
      add_write(1, 100);
      add_read(0, 64);
      add_write(0, 16);
      @(negedge clk);
      desc_cmd = '{addr: rd_todo[0][0].addr, len: rd_todo[0][0].len, dst: RDST_SHAKE};
      rd_cmd = '{addr: rd_todo[1][0].addr, len: rd_todo[1][0].len, dst: rd_todo[1][0].dst};
      cpl_cmd = '{addr: wr_todo[0][0].addr, len: wr_todo[0][0].len, zero: 1'b0};
      wr_cmd = '{addr: wr_todo[1][0].addr, len: wr_todo[1][0].len, zero: 1'b0};
      desc_cmd_valid = 1'b1;
      rd_cmd_valid = 1'b1;
      cpl_cmd_valid = 1'b1;
      wr_cmd_valid = 1'b1;
      rst_n = 1'b1;
      #1;
      if (desc_cmd_ready || rd_cmd_ready || cpl_cmd_ready || wr_cmd_ready)
        fail("command ready in the first cycle after reset");
      if (arvalid || awvalid || wvalid || rready || bready)
        fail("AXI active in the first cycle after reset");
      wait_drain();
      random_traffic(20, 3000);
      wait_drain();
    end
  endtask

  task automatic check_slices(input string phase);
    if (r_port_beats != r_slice_beats)
      fail($sformatf("%s: %0d R beats in, %0d out of the slice", phase, r_port_beats, r_slice_beats));
    if (b_port_resps != b_slice_resps)
      fail($sformatf("%s: %0d B responses in, %0d out of the slice", phase, b_port_resps,
                     b_slice_resps));
  endtask

  // Response slices under full rate, gaps, early RLAST, abort and reset
  task automatic test_slice();
    // full rate with eight data bursts in flight
    set_pressure(0);
    u_mem.rd_latency = 100;
    u_mem.interleave = 1'b0;
    r_run_peak = 0;
    reads_held_peak = 0;
    for (int i = 0; i < 4; i++) add_read(1, 8192, READ_BASE + 40'h8_0000 + 40'(i * 8192));
    wait_drain();
    check_slices("full rate");
    $display("full rate: %0d R beats back to back, %0d reads held at most", r_run_peak,
             reads_held_peak);
    if (r_run_peak < 512) fail($sformatf("longest R run %0d beats, want 512", r_run_peak));
    if (reads_held_peak != 8) fail($sformatf("%0d reads held at most, want 8", reads_held_peak));
    u_mem.interleave = 1'b1;

    // random gaps on every channel, with early RLAST to stall the R slice
    r_stalls = 0;
    for (int round = 0; round < 8; round++) begin
      set_pressure(1);
      if (round % 2 == 0) u_mem.early_rlast_id = 1;
      if (round % 2 == 0) add_read(1, rnd_range(200, 600), '0, 1);
      random_traffic(30, 3000);
      wait_drain();
      check_slices("gaps");
    end
    if (r_stalls == 0) fail("the R slice never held R off");

    // abort with bursts outstanding and beats held in the slice
    for (int round = 0; round < 8; round++) begin
      set_pressure(round % 2);
      u_mem.rd_latency = rnd_range(4, 60);
      for (int i = 0; i < 3; i++) begin
        add_read(1, rnd_range(2000, 5000));
        add_write(1, rnd_range(500, 3000));
        add_read(0, rnd_range(1, 200));
      end
      while (!(dut.u_rd_track.outstanding_q >= 4 && rvalid && rready)) @(posedge clk);
      repeat (rnd_range(0, 3)) @(posedge clk);
      pulse_abort(rnd_range(1, 6));
      while (rd_todo[1].size() != 0 || wr_todo[1].size() != 0) @(posedge clk);
      wait_drain();
      check_cut_writes();
      check_slices("abort");
      add_read(1, rnd_range(1, 3000));
      add_read(0, rnd_range(1, 200));
      add_write(1, rnd_range(1, 3000));
      wait_drain();
      check_slices("after abort");
    end

    // reset while R beats stream at full rate
    for (int round = 0; round < 4; round++) begin
      set_pressure(round % 2);
      u_mem.rd_latency = rnd_range(4, 40);
      for (int i = 0; i < 3; i++) add_read(1, rnd_range(2000, 5000));
      add_write(1, rnd_range(500, 3000));
      while (!(rvalid && rready)) @(posedge clk);
      repeat (rnd_range(0, 20)) @(posedge clk);
      #1 rst_n = 1'b0;
      repeat (2) @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        rd_todo[c].delete();
        rd_live[c].delete();
        wr_todo[c].delete();
        wr_live[c].delete();
        wr_stream[c].delete();
      end
      wr_cut.delete();
      @(negedge clk);
      rst_n = 1'b1;
      #1;
      if (arvalid || awvalid || wvalid || rready || bready)
        fail("AXI active in the first cycle after reset");
      @(posedge clk);
      #1;
      if (!rready || !bready) fail("R or B not ready in the second cycle after reset");
      random_traffic(20, 3000);
      wait_drain();
      check_slices("after reset");
    end
  endtask

  // W slice under full rate, random and long WREADY stalls, and aborts with
  // a data beat waiting behind the one presented
  task automatic test_wready();
    int unsigned skid_aborts;

    // full rate: each burst moves a beat a cycle
    set_pressure(0);
    w_run_peak = 0;
    for (int i = 0; i < 4; i++) add_write(1, 4096, 40'h90_0000_0000 + 40'(i * 8192));
    wait_drain();
    $display("full rate: %0d W beats back to back", w_run_peak);
    if (w_run_peak < 16) fail($sformatf("longest W run %0d beats, want 16 or more", w_run_peak));

    // random and long stalls
    w_first_stalls = 0;
    w_last_stalls  = 0;
    for (int round = 0; round < 6; round++) begin
      set_pressure(1);
      u_mem.w_ready_pct = rnd_range(20, 90);
      w_block_random = 1;
      for (int i = 0; i < 30; i++) begin
        if (chance(70)) add_write(1, chance(20) ? rnd_range(1, 24) : rnd_range(1, 3000));
        else add_write(0, chance(50) ? 16 : rnd_range(1, 200));
        if (chance(30)) add_read(1, rnd_range(1, 2000));
      end
      while (!all_done()) @(posedge clk);
      w_block_random = 0;
      wait_drain();
    end
    $display("stalls: %0d on a first beat, %0d on a last beat", w_first_stalls, w_last_stalls);
    if (w_first_stalls == 0) fail("WREADY never low on the first beat of a burst");
    if (w_last_stalls == 0) fail("WREADY never low on the last beat of a burst");

    // abort with a data beat in the skid entry of the W slice
    skid_aborts = 0;
    for (int round = 0; round < 8; round++) begin
      int unsigned n;
      int unsigned hold;
      int unsigned release_at;
      set_pressure(round % 2);
      u_mem.w_ready_pct = 100;
      add_write(1, rnd_range(500, 3000));
      u_mem.w_block = 1'b1;
      n = 0;
      while (!(dut.u_wr_track.w_skid_valid_q && dut.u_wr_track.w_skid_q.id)) begin
        @(posedge clk);
        n++;
        if (n > 5000) begin
          fail("no data beat reached the skid entry of the W slice");
          break;
        end
      end
      // completion traffic queues behind the held data beats
      if (round % 2 == 1) add_write(0, 16);
      repeat (rnd_range(0, 4)) @(posedge clk);
      if (dut.u_wr_track.w_skid_valid_q && dut.u_wr_track.w_skid_q.id && wvalid) skid_aborts++;
      hold = rnd_range(1, 6);
      release_at = rnd_range(0, 12);
      abort_started = 1;
      late_beats = 0;
      abort <= 1'b1;
      for (int unsigned k = 0; k <= hold || k <= release_at; k++) begin
        if (k == release_at) u_mem.w_block = 1'b0;
        if (k == hold) abort <= 1'b0;
        @(posedge clk);
      end
      abort <= 1'b0;
      u_mem.w_block = 1'b0;
      while (wr_todo[1].size() != 0) @(posedge clk);
      wait_drain();
      check_cut_writes();
      add_write(1, rnd_range(1, 3000));
      add_read(1, rnd_range(1, 300));
      wait_drain();
    end
    if (skid_aborts < 6) fail($sformatf("only %0d aborts met a data beat in the W skid entry", skid_aborts));
    if (w_gaps != 0) fail($sformatf("%0d cycles without a W beat inside a burst", w_gaps));
  endtask

  // wait for a valid on an address channel with the given ID
  task automatic wait_address(input bit write, input int unsigned id);
    int unsigned n;
    n = 0;
    while (!(write ? (awvalid && awid == 4'(id)) : (arvalid && arid == 4'(id)))) begin
      @(posedge clk);
      n++;
      if (n > 2000) begin
        fail($sformatf("no %s burst of ID %0d", write ? "AW" : "AR", id));
        return;
      end
    end
  endtask

  // inject one stray response and wait until it has been taken
  task automatic send_stray(input bit write, input int unsigned id);
    if (write) u_mem.stray_b_id = id;
    else u_mem.stray_r_id = id;
    while (write ? (u_mem.stray_b_id >= 0 || u_mem.b_busy) : (u_mem.stray_r_id >= 0 || u_mem.r_busy))
      @(posedge clk);
    repeat (6) @(posedge clk);
  endtask

  // An R or B response whose ID has bursts only offered on AR or AW is
  // stray: reported on bus_error_o with no data transfer running, and failing
  // the data transfer that runs, while the burst itself completes cleanly
  // once the bus takes it.
  task automatic test_stray_slice();
    set_pressure(0);
    for (int round = 0; round < 2; round++) begin
      int unsigned errs;
      int unsigned reads;
      int unsigned writes;
      errs   = bus_errors;
      reads  = rd_completed[0];
      writes = wr_completed[0];
      // descriptor read held on AR
      u_mem.ar_ready_pct = 0;
      add_read(0, 64, READ_BASE + 40'h1000 + 40'(round * 64));
      wait_address(0, 0);
      repeat (round * 3) @(posedge clk);
      send_stray(0, 0);
      if (bus_errors != errs + 1)
        fail("stray R with the ID of a burst held on AR not reported");
      if (rd_completed[0] != reads) fail("descriptor read ended while its burst was held on AR");
      u_mem.ar_ready_pct = 100;
      wait_drain();

      // completion write held on AW
      u_mem.aw_ready_pct = 0;
      add_write(0, 16);
      wait_address(1, 0);
      repeat (round * 3) @(posedge clk);
      send_stray(1, 0);
      if (bus_errors != errs + 2)
        fail("stray B with the ID of a burst held on AW not reported");
      if (wr_completed[0] != writes) fail("completion write done while its burst was held on AW");
      u_mem.aw_ready_pct = 100;
      wait_drain();

      // data read held on AR: the read fails, nothing is reported
      u_mem.ar_ready_pct = 0;
      add_read(1, 64, READ_BASE + 40'h2000 + 40'(round * 64), 1);
      wait_address(0, 1);
      send_stray(0, 1);
      u_mem.ar_ready_pct = 100;
      wait_drain();

      // data write held on AW: the write fails, nothing is reported
      u_mem.aw_ready_pct = 0;
      add_write(1, 40, '0, 1);
      wait_address(1, 1);
      send_stray(1, 1);
      u_mem.aw_ready_pct = 100;
      wait_drain();
      if (bus_errors != errs + 2)
        fail($sformatf("%0d stray reports for strays of running data transfers", bus_errors - errs - 2));

      // clean transfers afterwards
      add_read(0, 64);
      add_read(1, 300);
      add_write(0, 16);
      add_write(1, 300);
      wait_drain();
      if (bus_errors != errs + 2) fail("stray report without a stray");
    end
  endtask

  // BUS STALL
  // Port handshakes, the beats of the bursts AW took, client beats and
  // stray R beats, counted from reset.
  int unsigned ar_shakes, aw_shakes, aw_beats, w_shakes, r_shakes, b_shakes, client_beats;
  int unsigned rd_strays;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_shakes = 0;
      aw_shakes = 0;
      aw_beats = 0;
      w_shakes = 0;
      r_shakes = 0;
      b_shakes = 0;
      client_beats = 0;
      rd_strays = 0;
    end else begin
      if (arvalid && arready) ar_shakes++;
      if (awvalid && awready) aw_shakes++;
      if (awvalid && awready) aw_beats += awlen + 1;
      if (dut.rd_stray) rd_strays++;
      if (wvalid && wready) w_shakes++;
      if (rvalid && rready) r_shakes++;
      if (bvalid && bready) b_shakes++;
      if ((desc_valid && desc_ready) || (rd_shake_valid && rd_shake_ready) ||
          (rd_pack_valid && rd_pack_ready))
        client_beats++;
    end
  end

  // Once the bus is stalled, AR and AW offer only a request that waited in
  // the cycle before.
  logic ar_waited, aw_waited;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waited = 0;
      aw_waited = 0;
    end else begin
      if (stall && arvalid && !ar_waited) fail("AR request first offered while stalled");
      if (stall && awvalid && !aw_waited) fail("AW request first offered while stalled");
      ar_waited = arvalid && !arready;
      aw_waited = awvalid && !awready;
    end
  end

  // stalls with a request at a free AR or AW arbiter in the cycle before
  int unsigned edge_reads, edge_writes;
  logic stall_prev, rd_edge_prev, wr_edge_prev;
  always @(posedge clk) begin
    if (!rst_n) begin
      stall_prev   = 0;
      rd_edge_prev = 0;
      wr_edge_prev = 0;
    end else begin
      if (stall && !stall_prev) begin
        if (rd_edge_prev) edge_reads++;
        if (wr_edge_prev) edge_writes++;
      end
      stall_prev   = stall;
      rd_edge_prev = (dut.rd_req_valid != '0) && !arvalid;
      wr_edge_prev = (dut.wr_req_valid != '0) && !awvalid;
    end
  end

  // The subordinate stops answering reads (R), then write data (W) and
  // write responses, each mid-burst with bursts outstanding. The
  // stall comes BUS_BOUND cycles after the last handshake, no new burst is
  // offered (W still completes the bursts that AW holds), late responses are taken and reach no client, and after a
  // reset of the DMA and the memory together every transfer is exact.
  task automatic test_stall();
    for (int round = 0; round < 2; round++) begin
      int unsigned waited;
      int unsigned ar_at, aw_at, beats_at;
      set_pressure(0);
      u_mem.rd_latency = 30;
      bus_bound = BOUND_FLOOR;
      if (round == 0) begin
        add_read(1, 4000);
        add_read(0, 64);
        while (r_shakes < 40) @(posedge clk);
        u_mem.r_valid_pct = 0;
      end else begin
        u_mem.wr_latency = 60;
        add_write(1, 3000);
        add_write(0, 16);
        while (w_shakes < 70) @(posedge clk);
        u_mem.w_ready_pct = 0;
        u_mem.b_valid_pct = 0;
      end
      // the subordinate may finish the beat it offers
      repeat (3) @(posedge clk);
      waited  = 0;
      while (!stall && waited < 2 * BOUND_FLOOR) begin
        @(posedge clk);
        waited++;
      end
      if (!stall) begin
        fail($sformatf("round %0d: no stall %0d cycles after the subordinate stopped", round, waited));
        return;
      end
      if (waited < BOUND_FLOOR - 8 || waited > BOUND_FLOOR + 16)
        fail($sformatf("round %0d: stall after %0d cycles, bound %0d", round, waited, BOUND_FLOOR));
      @(posedge clk);
      if (!idle || !wr_idle) fail($sformatf("round %0d: not idle after the stall", round));
      if (!abandoned) fail($sformatf("round %0d: nothing abandoned", round));

      // the subordinate answers again, late
      ar_at = ar_shakes + (arvalid ? 1 : 0);
      aw_at = aw_shakes + (awvalid ? 1 : 0);
      beats_at = client_beats;
      u_mem.r_valid_pct = 100;
      u_mem.b_valid_pct = 100;
      u_mem.w_ready_pct = 100;
      waited = 0;
      while (abandoned && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (abandoned) fail($sformatf("round %0d: late responses not all taken", round));
      if (ar_shakes > ar_at || aw_shakes > aw_at)
        fail($sformatf("round %0d: new bursts after the stall", round));
      if (client_beats != beats_at)
        fail($sformatf("round %0d: %0d late beats reached a client", round, client_beats - beats_at));
      if (bus_errors != 0) fail($sformatf("round %0d: late responses reported as stray", round));
      if (!stall) fail($sformatf("round %0d: stall cleared without reset", round));

      // joint reset, then clean transfers under the floor bound
      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        rd_todo[c].delete();
        rd_live[c].delete();
        wr_todo[c].delete();
        wr_live[c].delete();
        wr_stream[c].delete();
      end
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      if (stall || abandoned) fail($sformatf("round %0d: stall kept over reset", round));
      random_traffic(30, 3000);
      wait_drain();
      if (stall) fail($sformatf("round %0d: stall on a healthy bus", round));
    end
  endtask

  // The subordinate takes one address and then holds AR (round 0) or AW
  // (round 1) low until after the stall, while a request is offered and more
  // wait behind it. Once AR or AW takes again only the offered request goes
  // out, W carries exactly the beats of the bursts that AW took, abandoned
  // falls once they are answered, and no late beat reaches a client.
  task automatic test_stall_request();
    for (int round = 0; round < 2; round++) begin
      int unsigned waited;
      int unsigned ar_at, aw_at, ar_offered, aw_offered, beats_at;
      set_pressure(0);
      u_mem.rd_latency = 30;
      u_mem.wr_latency = 20;
      bus_bound = BOUND_FLOOR;
      if (round == 0) begin
        u_mem.ar_allow = 1;
        add_read(1, 4000);
        add_read(0, 64);
      end else begin
        u_mem.aw_allow = 1;
        add_write(1, 3000);
        add_write(0, 16);
      end
      waited = 0;
      while (!stall && waited < 2 * BOUND_FLOOR) begin
        @(posedge clk);
        waited++;
      end
      if (!stall) begin
        fail($sformatf(
             "round %0d: no stall %0d cycles after the address channel stopped", round, waited));
        return;
      end
      @(posedge clk);
      if (!idle || !wr_idle) fail($sformatf("round %0d: not idle after the stall", round));
      if (!abandoned) fail($sformatf("round %0d: nothing abandoned", round));
      if (round == 0 && !(arvalid && dut.rd_req_valid[1]))
        fail("round 0: no AR offered with a data burst waiting behind it");
      if (round == 1 && !(awvalid && dut.wr_req_valid[1]))
        fail("round 1: no AW offered with a data burst waiting behind it");

      // the subordinate takes addresses again
      ar_at = ar_shakes;
      aw_at = aw_shakes;
      ar_offered = arvalid ? 1 : 0;
      aw_offered = awvalid ? 1 : 0;
      beats_at = client_beats;
      u_mem.ar_allow = -1;
      u_mem.aw_allow = -1;
      waited = 0;
      while (abandoned && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (abandoned) fail($sformatf("round %0d: abandoned still set", round));
      repeat (100) @(posedge clk);
      if (ar_shakes - ar_at != ar_offered)
        fail($sformatf("round %0d: %0d AR handshakes after the stall, %0d offered", round,
                       ar_shakes - ar_at, ar_offered));
      if (aw_shakes - aw_at != aw_offered)
        fail($sformatf("round %0d: %0d AW handshakes after the stall, %0d offered", round,
                       aw_shakes - aw_at, aw_offered));
      if (w_shakes != aw_beats)
        fail($sformatf("round %0d: %0d W beats for bursts of %0d", round, w_shakes, aw_beats));
      if (!u_mem.quiet()) fail($sformatf("round %0d: the subordinate still owes responses", round));
      if (client_beats != beats_at)
        fail($sformatf("round %0d: %0d late beats reached a client", round, client_beats - beats_at));
      if (bus_errors != 0) fail($sformatf("round %0d: late responses reported as stray", round));
      if (!idle || !stall)
        fail($sformatf("round %0d: not idle and stalled after the late responses", round));

      // joint reset, then clean transfers under the floor bound
      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        rd_todo[c].delete();
        rd_live[c].delete();
        wr_todo[c].delete();
        wr_live[c].delete();
        wr_stream[c].delete();
      end
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      random_traffic(30, 3000);
      wait_drain();
      if (stall) fail($sformatf("round %0d: stall on a healthy bus", round));
    end
  endtask

  // The subordinate stops answering a read, and a descriptor read and a
  // completion write are requested around the cycle before the stall, one
  // cycle later in each round. A request that reaches a free arbiter in that
  // cycle is held back, so none is first offered once the bus is stalled.
  task automatic test_stall_edge();
    edge_reads  = 0;
    edge_writes = 0;
    for (int round = 0; round < 8; round++) begin
      longint t;
      int unsigned waited;
      set_pressure(0);
      u_mem.rd_latency = 10;
      bus_bound = BOUND_FLOOR;
      u_mem.r_valid_pct = 0;
      add_read(1, 64);
      while (!(arvalid && arready)) @(posedge clk);
      t = $time / 10;
      while ($time / 10 < t + BOUND_FLOOR - 6 + round) @(posedge clk);
      add_read(0, 64);
      add_write(0, 16);
      waited = 0;
      while (!stall && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (!stall) fail($sformatf("round %0d: no stall", round));
      repeat (50) @(posedge clk);

      // joint reset
      u_mem.r_valid_pct = 100;
      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        rd_todo[c].delete();
        rd_live[c].delete();
        wr_todo[c].delete();
        wr_live[c].delete();
        wr_stream[c].delete();
      end
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
    end
    $display("stalls with a request at a free arbiter the cycle before: %0d AR, %0d AW", edge_reads,
             edge_writes);
    if (edge_reads == 0) fail("no read request met the cycle before a stall");
    if (edge_writes == 0) fail("no write request met the cycle before a stall");
    random_traffic(30, 3000);
    wait_drain();
  endtask

  // A data burst that RLAST cuts on its first beat is the only one owed and
  // the next waits on AR. A stray R beat of ID 1 arrives while the DMA pads
  // the cut burst, and AR takes the next burst while that beat waits in the
  // R slice. The beat is stray all the same: it is counted once, the read
  // fails, at most eight reads are outstanding, and later transfers are exact.
  task automatic test_stray_pad();
    for (int round = 0; round < 3; round++) begin
      int unsigned strays;
      int unsigned n;
      set_pressure(0);
      u_mem.rd_latency = 20 + 20 * round;
      u_mem.ar_allow = 1;
      u_mem.early_rlast_id = 1;
      u_mem.early_rlast_at = 0;
      strays = rd_strays;
      add_read(1, 4096, READ_BASE + 40'h3_0000 + 40'(round * 8192), 1);

      // the early RLAST, then the stray beat
      n = 0;
      while (!(rvalid && rready && rlast && rid == 4'd1)) begin
        @(posedge clk);
        if (++n > 2000) begin
          fail("no early RLAST");
          return;
        end
      end
      u_mem.stray_r_id = 1;
      @(posedge clk);
      while (!(rvalid && rready)) @(posedge clk);
      if (rid != 4'd1) fail("the beat after the early RLAST is not of ID 1");

      // AR takes the next burst while the stray beat waits
      u_mem.ar_allow = -1;
      while (!(arvalid && arready)) @(posedge clk);
      if (!(dut.u_rd_track.padding && dut.u_rd_track.r_valid))
        fail("AR took the next burst with no stray beat waiting in the R slice");
      wait_drain();
      if (rd_strays != strays + 1)
        fail($sformatf("round %0d: %0d stray beats counted, want 1", round, rd_strays - strays));
      u_mem.early_rlast_at = -1;

      add_read(1, rnd_range(1, 3000));
      add_read(0, rnd_range(1, 200));
      add_write(1, rnd_range(1, 3000));
      wait_drain();
    end
    if (bus_errors != 0)
      fail($sformatf("%0d stray reports for strays of a running read", bus_errors));
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    errors = 0;
    abort = 1'b0;
    desc_stall = 0;
    abort_started = 0;
    w_block_random = 0;
    w_first_stalls = 0;
    w_last_stalls = 0;
    w_gaps = 0;
    w_run_peak = 0;
    wr_next = 40'h80_0000_0000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_seed(seed);
    set_pressure(0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    case (test_name)
      "random": test_random();
      "outstanding": test_outstanding();
      "errors": test_errors();
      "abort": test_abort();
      "protocol": test_protocol();
      "isolation": test_isolation();
      "buffer": test_buffer();
      "reset": test_reset();
      "slice": test_slice();
      "wready": test_wready();
      "stray_slice": test_stray_slice();
      "stall": test_stall();
      "stall_request": test_stall_request();
      "stall_edge": test_stall_edge();
      "stray_pad": test_stray_pad();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    errors += u_mem.errors;
    $display("tb_dma %s seed %0d: reads %0d/%0d writes %0d/%0d, peak outstanding %0d, errors %0d",
             test_name, seed, rd_completed[0], rd_completed[1], wr_completed[0], wr_completed[1],
             u_mem.max_outstanding_seen, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "global timeout");
  end
endmodule
