// AXI4 subordinate memory with latency, backpressure, error ranges, ID interleaving and protocol checks.
module tb_axi_mem
  import tb_axi_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [ 3:0] awid_i,
    input  logic [39:0] awaddr_i,
    input  logic [ 7:0] awlen_i,
    input  logic [ 2:0] awsize_i,
    input  logic [ 1:0] awburst_i,
    input  logic        awvalid_i,
    output logic        awready_o,
    input  logic [63:0] wdata_i,
    input  logic [ 7:0] wstrb_i,
    input  logic        wlast_i,
    input  logic        wvalid_i,
    output logic        wready_o,
    output logic [ 3:0] bid_o,
    output logic [ 1:0] bresp_o,
    output logic        bvalid_o,
    input  logic        bready_i,
    input  logic [ 3:0] arid_i,
    input  logic [39:0] araddr_i,
    input  logic [ 7:0] arlen_i,
    input  logic [ 2:0] arsize_i,
    input  logic [ 1:0] arburst_i,
    input  logic        arvalid_i,
    output logic        arready_o,
    output logic [ 3:0] rid_o,
    output logic [63:0] rdata_o,
    output logic [ 1:0] rresp_o,
    output logic        rlast_o,
    output logic        rvalid_o,
    input  logic        rready_i
);

  // SETTINGS
  int unsigned rd_latency = 20;
  int unsigned wr_latency = 4;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  bit          w_block = 1'b0;  // WREADY held low
  // address handshakes still allowed, or no limit when negative
  int          ar_allow = -1;
  int          aw_allow = -1;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  bit          interleave = 1'b1;
  int unsigned max_outstanding_seen;
  int unsigned errors;
  int unsigned reads_done;
  int unsigned writes_done;

  // error ranges [lo, hi) with their response
  typedef struct {
    logic [39:0] lo;
    logic [39:0] hi;
    logic [1:0]  resp;
  } err_range_t;
  err_range_t       err_ranges            [$];

  // one-shot protocol faults
  int               stray_r_id = -1;
  int               stray_b_id = -1;
  int               early_rlast_id = -1;
  int               missing_rlast_id = -1;

  logic       [7:0] mem                   [logic [39:0]];

  // beat that carries the early RLAST, or a random one when negative
  int               early_rlast_at = -1;

  function automatic logic [7:0] read_byte(input logic [39:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return pattern(addr);
  endfunction

  function automatic logic [1:0] range_resp(input logic [39:0] addr);
    foreach (err_ranges[i]) begin
      if (addr + 8 > err_ranges[i].lo && addr < err_ranges[i].hi) return err_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  // BURST RECORDS
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int unsigned len;
    int unsigned beat;
    longint      ready_at;
    int          end_at;    // beat that carries RLAST
    bit          no_last;
    logic [1:0]  resp;
  } burst_t;

  burst_t             rd_q           [16] [$];
  burst_t             aw_q           [ $];
  burst_t             b_q            [16] [$];
  logic        [72:0] w_q            [ $];
  longint             now;
  int unsigned        rd_outstanding;

  // R and B beats being presented
  bit                 r_busy;
  int                 r_sel;
  bit                 r_stray;
  bit                 b_busy;
  int                 b_sel;
  bit                 b_stray;

  function automatic void fail(input string msg);
    errors++;
    $error("axi_mem: %s", msg);
  endfunction

  function automatic void check_burst(input string ch, input logic [39:0] addr,
                                      input logic [7:0] len, input logic [2:0] size,
                                      input logic [1:0] burst);
    if (size != 3'd3) fail($sformatf("%s size %0d", ch, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", ch, burst));
    if (addr[2:0] != 0) fail($sformatf("%s unaligned address %h", ch, addr));
    if (len > 15) fail($sformatf("%s length %0d", ch, len + 1));
    if ({1'b0, addr[11:0]} + 13'(len) * 8 + 8 > 13'd4096)
      fail($sformatf("%s crosses 4 KiB at %h", ch, addr));
  endfunction

  // stability of presented payloads
  logic ar_hold, aw_hold, w_hold;
  logic [55:0] ar_prev, aw_prev;
  logic [72:0] w_prev;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (rd_q[i]) rd_q[i].delete();
      foreach (b_q[i]) b_q[i].delete();
      aw_q.delete();
      w_q.delete();
      rd_outstanding = 0;
      r_busy = 0;
      b_busy = 0;
      rvalid_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      ar_hold = 0;
      aw_hold = 0;
      w_hold = 0;
      now = 0;
    end else begin
      now++;

      // handshake stability
      if (ar_hold && (!arvalid_i || {arid_i, araddr_i, arlen_i} != ar_prev))
        fail("AR changed before ready");
      if (aw_hold && (!awvalid_i || {awid_i, awaddr_i, awlen_i} != aw_prev))
        fail("AW changed before ready");
      if (w_hold && (!wvalid_i || {wdata_i, wstrb_i, wlast_i} != w_prev))
        fail("W changed before ready");
      ar_hold = arvalid_i && !arready_o;
      aw_hold = awvalid_i && !awready_o;
      w_hold  = wvalid_i && !wready_o;
      ar_prev = {arid_i, araddr_i, arlen_i};
      aw_prev = {awid_i, awaddr_i, awlen_i};
      w_prev  = {wdata_i, wstrb_i, wlast_i};

      // read address
      if (arvalid_i && arready_o) begin
        burst_t b;
        check_burst("AR", araddr_i, arlen_i, arsize_i, arburst_i);
        b.id = arid_i;
        b.addr = araddr_i;
        b.len = arlen_i + 1;
        b.beat = 0;
        b.ready_at = now + rd_latency;
        b.end_at = arlen_i;
        b.no_last = 0;
        if (early_rlast_id == int'(arid_i) && arlen_i > 0) begin
          b.end_at = (early_rlast_at >= 0 && early_rlast_at < int'(arlen_i)) ? early_rlast_at :
              rnd_range(0, arlen_i - 1);
          early_rlast_id = -1;
        end else if (missing_rlast_id == int'(arid_i)) begin
          b.no_last = 1;
          missing_rlast_id = -1;
        end
        rd_q[arid_i].push_back(b);
        rd_outstanding++;
        if (rd_outstanding > max_outstanding_seen) max_outstanding_seen = rd_outstanding;
        if (rd_outstanding > 8) fail($sformatf("%0d reads outstanding", rd_outstanding));
      end

      if (arvalid_i && arready_o && ar_allow > 0) ar_allow--;
      if (awvalid_i && awready_o && aw_allow > 0) aw_allow--;

      // read data
      if (rvalid_o && rready_i) begin
        if (r_stray) begin
          r_stray = 0;
        end else begin
          rd_q[r_sel][0].beat++;
          if (rd_q[r_sel][0].beat > rd_q[r_sel][0].end_at) begin
            void'(rd_q[r_sel].pop_front());
            rd_outstanding--;
            reads_done++;
          end
        end
        r_busy = 0;
      end
      if (!r_busy) begin
        int cand[$];
        cand.delete();
        if (stray_r_id >= 0) begin
          r_stray = 1;
          r_busy  = 1;
          rid_o   <= 4'(stray_r_id);
          rdata_o <= '0;
          rresp_o <= 2'b00;
          rlast_o <= 1'b1;
          stray_r_id = -1;
        end else begin
          for (int i = 0; i < 16; i++) begin
            if (rd_q[i].size() != 0 && rd_q[i][0].ready_at <= now) cand.push_back(i);
          end
          if (!interleave && cand.size() > 1) cand = cand[0:0];
          if (cand.size() != 0 && chance(r_valid_pct)) begin
            burst_t b;
            logic [63:0] data;
            logic [39:0] a;
            r_sel = cand[rnd()%cand.size()];
            b = rd_q[r_sel][0];
            a = b.addr + 40'(8 * b.beat);
            for (int k = 0; k < 8; k++) data[8*k+:8] = read_byte(a + 40'(k));
            r_busy = 1;
            rid_o   <= 4'(r_sel);
            rresp_o <= range_resp(a);
            rdata_o <= (range_resp(a) != 2'b00) ? 64'hDEAD_BEEF_DEAD_BEEF : data;
            rlast_o <= (b.beat == b.end_at) && !b.no_last;
          end
        end
      end
      rvalid_o <= r_busy;

      // write address and data
      if (awvalid_i && awready_o) begin
        burst_t b;
        check_burst("AW", awaddr_i, awlen_i, awsize_i, awburst_i);
        b.id   = awid_i;
        b.addr = awaddr_i;
        b.len  = awlen_i + 1;
        b.beat = 0;
        b.resp = 2'b00;
        aw_q.push_back(b);
      end
      if (wvalid_i && wready_o) w_q.push_back({wdata_i, wstrb_i, wlast_i});
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        logic [72:0] w;
        logic [39:0] a;
        w = w_q.pop_front();
        a = aw_q[0].addr + 40'(8 * aw_q[0].beat);
        if (w[0] != (aw_q[0].beat + 1 == aw_q[0].len))
          fail($sformatf("WLAST wrong at beat %0d", aw_q[0].beat));
        if (range_resp(a) != 2'b00) begin
          if (aw_q[0].resp == 2'b00) aw_q[0].resp = range_resp(a);
        end else begin
          for (int k = 0; k < 8; k++) if (w[1+k]) mem[a+40'(k)] = w[9+8*k+:8];
        end
        aw_q[0].beat++;
        if (aw_q[0].beat == aw_q[0].len) begin
          burst_t b;
          b = aw_q.pop_front();
          b.ready_at = now + wr_latency;
          b_q[b.id].push_back(b);
        end
      end

      // write response
      if (bvalid_o && bready_i) begin
        if (b_stray) b_stray = 0;
        else begin
          void'(b_q[b_sel].pop_front());
          writes_done++;
        end
        b_busy = 0;
      end
      if (!b_busy) begin
        int cand[$];
        cand.delete();
        if (stray_b_id >= 0) begin
          b_stray = 1;
          b_busy  = 1;
          bid_o   <= 4'(stray_b_id);
          bresp_o <= 2'b00;
          stray_b_id = -1;
        end else begin
          for (int i = 0; i < 16; i++) begin
            if (b_q[i].size() != 0 && b_q[i][0].ready_at <= now) cand.push_back(i);
          end
          if (cand.size() != 0 && chance(b_valid_pct)) begin
            b_sel  = cand[rnd()%cand.size()];
            b_busy = 1;
            bid_o   <= 4'(b_sel);
            bresp_o <= b_q[b_sel][0].resp;
          end
        end
      end
      bvalid_o  <= b_busy;

      arready_o <= chance(ar_ready_pct) && (ar_allow != 0);
      awready_o <= chance(aw_ready_pct) && (aw_allow != 0);
      wready_o  <= chance(w_ready_pct) && !w_block;
    end
  end

  function automatic bit quiet();
    bit q;
    q = (aw_q.size() == 0) && (w_q.size() == 0) && !r_busy && !b_busy;
    for (int i = 0; i < 16; i++) q &= (rd_q[i].size() == 0) && (b_q[i].size() == 0);
    return q;
  endfunction

endmodule
