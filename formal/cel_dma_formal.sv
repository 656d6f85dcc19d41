// Proof harness of cel_dma with free clients and a free AXI subordinate that keeps the AXI rules.
module cel_dma_formal
  import cel_pkg::*;
#(
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3,
    localparam int unsigned BURST_W = $clog2(AXI_MAX_BEATS + 1),
    localparam int unsigned QUEUE = 16,  // bursts held by each model queue
    localparam int unsigned QPTR_W = $clog2(QUEUE),
    localparam int unsigned COUNT_W = $clog2(QUEUE + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  abort_i,
    // read clients: command fields and readies
    input logic                  desc_cmd_valid_i,
    input logic [AXI_ADDR_W-1:0] desc_addr_i,
    input logic [           7:0] desc_len_i,
    input logic                  desc_ready_i,
    input logic                  rd_cmd_valid_i,
    input logic [AXI_ADDR_W-1:0] rd_addr_i,
    input logic [           7:0] rd_len_i,
    input logic                  rd_pack_i,
    input logic                  rd_shake_ready_i,
    input logic                  rd_pack_ready_i,
    // write clients: command fields and byte streams
    input logic                  cpl_cmd_valid_i,
    input logic [AXI_ADDR_W-1:0] cpl_addr_i,
    input logic [           7:0] cpl_len_i,
    input logic                  cpl_valid_i,
    input logic [          63:0] cpl_data_i,
    input logic [           2:0] cpl_bytes_i,
    input logic                  cpl_last_i,
    input logic                  wr_cmd_valid_i,
    input logic [AXI_ADDR_W-1:0] wr_addr_i,
    input logic [           7:0] wr_len_i,
    input logic                  wr_zero_i,
    input logic                  wr_valid_i,
    input logic [          63:0] wr_data_i,
    input logic [           2:0] wr_bytes_i,
    input logic                  wr_last_i,
    // AXI subordinate choices
    input logic                  arready_i,
    input logic                  awready_i,
    input logic                  wready_i,
    input logic                  rvalid_i,
    input logic                  rid_i,
    input logic [           1:0] rresp_i,
    input logic                  bvalid_i,
    input logic                  bid_i,
    input logic [           1:0] bresp_i
);
  `include "cel_assert.svh"

  // ---------------------------------------------------------------------------
  // CLIENT COMMANDS AND STREAMS
  // ---------------------------------------------------------------------------
  // Commands carry 1 to 256 bytes at any address. A stream beat that does not
  // close its command carries 8 bytes, a closing beat 1 to 8.
  dma_read_cmd_t  desc_cmd;
  dma_read_cmd_t  rd_cmd;
  dma_write_cmd_t cpl_cmd;
  dma_write_cmd_t wr_cmd;
  bs_beat_t       cpl_beat;
  bs_beat_t       wr_beat;

  assign desc_cmd = '{addr: desc_addr_i, len: LEN_W'(desc_len_i) + 1'b1, dst: RDST_SHAKE};
  assign rd_cmd = '{
          addr: rd_addr_i,
          len: LEN_W'(rd_len_i) + 1'b1,
          dst: rd_pack_i ? RDST_PACK : RDST_SHAKE
      };
  assign cpl_cmd = '{addr: cpl_addr_i, len: LEN_W'(cpl_len_i) + 1'b1, zero: 1'b0};
  assign wr_cmd = '{addr: wr_addr_i, len: LEN_W'(wr_len_i) + 1'b1, zero: wr_zero_i};
  assign cpl_beat = '{
          data: cpl_data_i,
          nbytes: cpl_last_i ? 4'(cpl_bytes_i) + 4'd1 : 4'd8,
          last: cpl_last_i
      };
  assign wr_beat = '{
          data: wr_data_i,
          nbytes: wr_last_i ? 4'(wr_bytes_i) + 4'd1 : 4'd8,
          last: wr_last_i
      };

  // ---------------------------------------------------------------------------
  // DESIGN UNDER PROOF
  // ---------------------------------------------------------------------------
  logic                      desc_cmd_ready;
  logic                      desc_valid;
  bs_beat_t                  desc_beat;
  logic                      rd_cmd_ready;
  logic                      rd_shake_valid;
  bs_beat_t                  rd_shake_beat;
  logic                      rd_pack_valid;
  bs_beat_t                  rd_pack_beat;
  logic                      cpl_cmd_ready;
  logic                      cpl_ready;
  logic                      wr_cmd_ready;
  logic                      wr_ready;
  logic     [  AXI_ID_W-1:0] awid;
  logic     [AXI_ADDR_W-1:0] awaddr;
  logic     [ AXI_LEN_W-1:0] awlen;
  logic                      awvalid;
  logic     [AXI_DATA_W-1:0] wdata;
  logic     [AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      bready;
  logic     [  AXI_ID_W-1:0] arid;
  logic     [AXI_ADDR_W-1:0] araddr;
  logic     [ AXI_LEN_W-1:0] arlen;
  logic                      arvalid;
  logic                      rready;
  logic                      rvalid;
  logic                      rid;
  logic     [AXI_DATA_W-1:0] rdata;
  logic     [           1:0] rresp;
  logic                      rlast;
  logic                      bvalid;
  logic                      bid;
  logic     [           1:0] bresp;

  cel_dma u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (abort_i),
      .bus_bound_i     (BOUND_RESET),
      .desc_cmd_valid_i(desc_cmd_valid_i),
      .desc_cmd_ready_o(desc_cmd_ready),
      .desc_cmd_i      (desc_cmd),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready_i),
      .desc_o          (desc_beat),
      .desc_done_o     (),
      .desc_error_o    (),
      .rd_cmd_valid_i  (rd_cmd_valid_i),
      .rd_cmd_ready_o  (rd_cmd_ready),
      .rd_cmd_i        (rd_cmd),
      .rd_shake_valid_o(rd_shake_valid),
      .rd_shake_ready_i(rd_shake_ready_i),
      .rd_shake_o      (rd_shake_beat),
      .rd_pack_valid_o (rd_pack_valid),
      .rd_pack_ready_i (rd_pack_ready_i),
      .rd_pack_o       (rd_pack_beat),
      .rd_done_o       (),
      .rd_error_o      (),
      .cpl_cmd_valid_i (cpl_cmd_valid_i),
      .cpl_cmd_ready_o (cpl_cmd_ready),
      .cpl_cmd_i       (cpl_cmd),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl_beat),
      .cpl_done_o      (),
      .cpl_error_o     (),
      .cpl_w_idle_o    (),
      .wr_cmd_valid_i  (wr_cmd_valid_i),
      .wr_cmd_ready_o  (wr_cmd_ready),
      .wr_cmd_i        (wr_cmd),
      .wr_valid_i      (wr_valid_i),
      .wr_ready_o      (wr_ready),
      .wr_i            (wr_beat),
      .wr_done_o       (),
      .wr_error_o      (),
      .wr_idle_o       (),
      .idle_o          (),
      .bus_wait_o      (),
      .bus_error_o     (),
      .stall_o         (),
      .abandoned_o     (),
      .sec_o           (),
      .fault_o         (),
      .w_error_o       (),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready_i),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready_i),
      .m_axi_bid_i     (AXI_ID_W'(bid)),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (),
      .m_axi_arburst_o (),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready_i),
      .m_axi_rid_i     (AXI_ID_W'(rid)),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready)
  );

  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;

  assign ar_take = arvalid && arready_i;
  assign r_take  = rvalid && rready;
  assign aw_take = awvalid && awready_i;
  assign w_take  = wvalid && wready_i;
  assign b_take  = bvalid && bready;

  // requests granted and not yet on AR, and beats held in the response slice
  localparam int unsigned GRANTS = 4;  // room beyond the one the AR register holds

  typedef struct packed {
    logic                   id;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_W-1:0]     beats;
    logic                   dropped;
  } grant_entry_t;

  grant_entry_t [GRANTS-1:0] grant_q;
  logic         [       2:0] grant_count_q;

  localparam int unsigned SLICE = 3;  // one more than the slice holds

  typedef struct packed {
    logic                  id;
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  dropped;
  } slice_entry_t;

  slice_entry_t [SLICE-1:0] slice_q;
  logic         [      1:0] slice_count_q;
  logic                     slice_pop;

  // ---------------------------------------------------------------------------
  // READ SUBORDINATE
  // ---------------------------------------------------------------------------
  // Each ID keeps its accepted bursts in order. A burst of ID 1 accepted
  // during an abort, or granted before one and not yet accepted, is marked
  // as dropped. R beats
  // of one ID come in order with RLAST on the last, IDs interleave freely,
  // and a beat holds until taken. The data of a beat names its ID, the
  // burst's number within the ID and the beat's number within the burst, so
  // the checks compare short tags rather than addresses.
  localparam int unsigned SEQ_W = 5;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [3:0]       len;
    logic             dropped;
  } ar_entry_t;

  typedef struct packed {
    logic             id;
    logic [SEQ_W-1:0] seq;
    logic [3:0]       beat;
  } tag_t;

  logic      [        1:0][  SEQ_W-1:0] ar_seq_q;

  ar_entry_t [        1:0][  QUEUE-1:0] ar_q;
  logic      [        1:0][COUNT_W-1:0] ar_count_q;
  logic      [        1:0][        3:0] r_beat_q;
  logic                                 r_hold_q;
  logic                                 r_id_q;
  logic      [        1:0]              r_resp_q;
  logic      [COUNT_W-1:0]              reads_out_q;
  ar_entry_t                            r_head;
  logic                                 r_end;

  assign rvalid = r_hold_q || (rvalid_i && (ar_count_q[rid_i] != '0));
  assign rid = r_hold_q ? r_id_q : rid_i;
  assign rresp = r_hold_q ? r_resp_q : rresp_i;
  assign r_head = ar_q[rid][0];
  assign rdata = AXI_DATA_W'(tag_t'{id: rid, seq: r_head.seq, beat: r_beat_q[rid]});
  assign rlast = (r_beat_q[rid] == r_head.len);
  assign r_end = r_take && rlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q        <= '0;
      ar_count_q  <= '0;
      r_beat_q    <= '0;
      ar_seq_q    <= '0;
      r_hold_q    <= 1'b0;
      r_id_q      <= 1'b0;
      r_resp_q    <= '0;
      reads_out_q <= '0;
    end else begin
      r_hold_q <= rvalid && !rready;
      r_id_q   <= rid;
      r_resp_q <= rresp;

      for (int unsigned id = 0; id < 2; id++) begin
        logic [COUNT_W-1:0] count;
        count = ar_count_q[id];
        if (abort_i && id == 1) begin
          for (int unsigned e = 0; e < QUEUE; e++) ar_q[id][e].dropped <= 1'b1;
        end
        if (r_take && rid == 1'(id)) begin
          r_beat_q[id] <= rlast ? 4'd0 : r_beat_q[id] + 1'b1;
        end
        if (r_end && rid == 1'(id)) begin
          for (int unsigned e = 0; e + 1 < QUEUE; e++) begin
            ar_q[id][e] <= ar_q[id][e+1];
            if (abort_i && id == 1) ar_q[id][e].dropped <= 1'b1;
          end
          count = count - 1'b1;
        end
        if (ar_take && arid[0] == 1'(id) && count < COUNT_W'(QUEUE)) begin
          ar_q[id][count[QPTR_W-1:0]] <= '{
              seq: ar_seq_q[id],
              len: arlen[3:0],
              dropped: (id == 1) && (abort_i || grant_q[0].dropped)
          };
          count = count + 1'b1;
        end
        if (ar_take && arid[0] == 1'(id)) ar_seq_q[id] <= ar_seq_q[id] + 1'b1;
        ar_count_q[id] <= count;
      end

      reads_out_q <= reads_out_q + COUNT_W'(ar_take) - COUNT_W'(slice_pop && slice_q[0].last);
    end
  end

  // ---------------------------------------------------------------------------
  // READ RESPONSE SLICE
  // ---------------------------------------------------------------------------
  // Beats taken on R wait in the DMA's response slice, in order, until its
  // read tracker takes them. A data beat that waits there during an abort is
  // dropped like the beats of its burst still to come.
  assign slice_pop = u_dma.u_rd_track.u_r_slice.out_valid_o &&
      u_dma.u_rd_track.u_r_slice.out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_q       <= '0;
      slice_count_q <= '0;
    end else begin
      logic [1:0] count;
      count = slice_count_q;
      if (abort_i) begin
        for (int unsigned e = 0; e < SLICE; e++) if (slice_q[e].id) slice_q[e].dropped <= 1'b1;
      end
      if (slice_pop && count != '0) begin
        for (int unsigned e = 0; e + 1 < SLICE; e++) begin
          slice_q[e] <= slice_q[e+1];
          if (abort_i && slice_q[e+1].id) slice_q[e].dropped <= 1'b1;
        end
        count = count - 1'b1;
      end
      if (r_take && count < 2'(SLICE)) begin
        slice_q[count] <= '{
            id: rid,
            data: rdata,
            last: rlast,
            dropped: rid && (r_head.dropped || abort_i)
        };
        count = count + 1'b1;
      end
      slice_count_q <= count;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE SUBORDINATE
  // ---------------------------------------------------------------------------
  // AW is recorded when first presented, so W may run ahead of the AW
  // handshake, and leaves the queue with the last W beat of its burst. A
  // burst may be answered once its AW and its last W beat were both taken,
  // in order within each ID. A response holds until taken.
  typedef struct packed {
    logic       id;
    logic [3:0] len;
  } aw_entry_t;

  aw_entry_t   [  QUEUE-1:0]              aw_q;
  logic        [COUNT_W-1:0]              aw_count_q;
  logic signed [  COUNT_W:0]              aw_ahead_q;  // AW handshakes minus closed W bursts
  logic        [        1:0][COUNT_W-1:0] owed_q;  // complete bursts without a response, per ID
  logic                                   aw_hold_q;
  logic        [        3:0]              w_beat_q;
  logic                                   b_hold_q;
  logic                                   b_id_q;
  logic        [        1:0]              b_resp_q;
  logic                                   aw_new;
  logic                                   w_close;
  logic                                   w_has_aw;
  logic        [        3:0]              w_len;

  assign aw_new = awvalid && !aw_hold_q;
  assign w_close = w_take && wlast;
  assign w_has_aw = (aw_count_q != '0) || aw_new;
  assign w_len = (aw_count_q != '0) ? aw_q[0].len : awlen[3:0];

  assign bvalid = b_hold_q || (bvalid_i && (owed_q[bid_i] != '0));
  assign bid = b_hold_q ? b_id_q : bid_i;
  assign bresp = b_hold_q ? b_resp_q : bresp_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q       <= '0;
      aw_count_q <= '0;
      aw_ahead_q <= '0;
      owed_q     <= '0;
      aw_hold_q  <= 1'b0;
      w_beat_q   <= '0;
      b_hold_q   <= 1'b0;
      b_id_q     <= 1'b0;
      b_resp_q   <= '0;
    end else begin
      logic [COUNT_W-1:0]              count;
      logic [        1:0][COUNT_W-1:0] owed;
      count = aw_count_q;
      owed  = owed_q;

      // a burst is complete at the later of its AW handshake and its last W beat
      if (w_close && (aw_ahead_q > 0 || (aw_ahead_q == 0 && aw_take))) begin
        owed[(aw_count_q!='0)?aw_q[0].id : awid[0]] += 1'b1;
      end
      if (aw_take && aw_ahead_q < 0) owed[awid[0]] += 1'b1;
      if (b_take) owed[bid] -= 1'b1;
      aw_ahead_q <= aw_ahead_q + (COUNT_W + 1)'(aw_take) - (COUNT_W + 1)'(w_close);

      if (w_close && count != '0) begin
        for (int unsigned e = 0; e + 1 < QUEUE; e++) aw_q[e] <= aw_q[e+1];
        count = count - 1'b1;
      end
      if (aw_new && !(w_close && aw_count_q == '0) && count < COUNT_W'(QUEUE)) begin
        aw_q[count[QPTR_W-1:0]] <= '{id: awid[0], len: awlen[3:0]};
        count = count + 1'b1;
      end
      aw_count_q <= count;
      owed_q     <= owed;

      aw_hold_q  <= awvalid && !awready_i;
      if (w_take) w_beat_q <= wlast ? 4'd0 : w_beat_q + 1'b1;
      b_hold_q <= bvalid && !bready;
      b_id_q   <= bid;
      b_resp_q <= bresp;
    end
  end

  // ---------------------------------------------------------------------------
  // CLIENT SCOREBOARD
  // ---------------------------------------------------------------------------
  // Each read client's bursts as it requested them from the read tracker,
  // numbered per client. An abort forgets the data client's bursts, whose
  // beats must then reach no client. The requests granted and not yet
  // accepted on AR are kept in order to compare with the AR channel.
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [BURST_W-1:0] beats;
  } req_entry_t;

  logic       [           1:0][     SEQ_W-1:0] req_seq_q;

  req_entry_t [           1:0][     QUEUE-1:0] req_q;
  logic       [           1:0][   COUNT_W-1:0] req_count_q;
  logic       [           1:0][           3:0] got_q;
  logic       [           1:0]                 req_take;
  logic       [           1:0]                 beat_valid;
  logic       [AXI_DATA_W-1:0]                 beat_data;
  logic       [           1:0][AXI_DATA_W-1:0] expect_data;

  assign req_take   = u_dma.rd_req_valid & u_dma.rd_req_ready;
  assign beat_valid = u_dma.u_rd_track.beat_valid_o;
  assign beat_data  = u_dma.u_rd_track.beat_data_o;

  for (genvar c = 0; c < 2; c++) begin : g_expect
    assign expect_data[c] = AXI_DATA_W'(tag_t
'{id: 1'(c), seq: req_q[c][0].seq, beat: got_q[c]}
        );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q         <= '0;
      req_count_q   <= '0;
      got_q         <= '0;
      req_seq_q     <= '0;
      grant_q       <= '0;
      grant_count_q <= '0;
    end else begin
      logic [2:0] grants;
      grants = grant_count_q;
      if (abort_i) begin
        for (int unsigned e = 0; e < GRANTS; e++) if (grant_q[e].id) grant_q[e].dropped <= 1'b1;
      end
      if (ar_take && grants != '0) begin
        for (int unsigned e = 0; e + 1 < GRANTS; e++) begin
          grant_q[e] <= grant_q[e+1];
          if (abort_i && grant_q[e+1].id) grant_q[e].dropped <= 1'b1;
        end
        grants = grants - 1'b1;
      end
      if (req_take != '0 && grants < 3'(GRANTS)) begin
        grant_q[grants[1:0]] <= '{
            id: req_take[1],
            addr: u_dma.rd_req_addr[req_take[1]],
            beats: u_dma.rd_req_beats[req_take[1]],
            dropped: 1'b0
        };
        grants = grants + 1'b1;
      end
      grant_count_q <= grants;
      for (int unsigned c = 0; c < 2; c++) begin
        logic [COUNT_W-1:0] count;
        logic               pop;
        count = req_count_q[c];
        pop   = beat_valid[c] && (5'(got_q[c]) + 5'd1 == req_q[c][0].beats);
        if (beat_valid[c]) got_q[c] <= pop ? 4'd0 : got_q[c] + 1'b1;
        if (pop) begin
          for (int unsigned e = 0; e + 1 < QUEUE; e++) req_q[c][e] <= req_q[c][e+1];
          count = count - 1'b1;
        end
        if (req_take[c] && count < COUNT_W'(QUEUE)) begin
          req_q[c][count[QPTR_W-1:0]] <= '{seq: req_seq_q[c], beats: u_dma.rd_req_beats[c]};
          count = count + 1'b1;
        end
        if (req_take[c]) req_seq_q[c] <= req_seq_q[c] + 1'b1;
        if (abort_i && c == 1) begin
          count = '0;
          got_q[c] <= '0;
        end
        req_count_q[c] <= count;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Each check has a twin below: an immediate assertion for the proof and a
  // concurrent one for the simulator. The hold checks compare with the
  // previous cycle, kept in registers for the proof.
  logic                                         past_valid_q;
  logic                                         ar_wait_q;
  logic                                         aw_wait_q;
  logic                                         w_wait_q;
  logic                                         desc_wait_q;
  logic                                         shake_wait_q;
  logic                                         pack_wait_q;
  logic                                         abort_q;
  logic                                         w_skid_wait_q;
  logic     [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] ar_payload_q;
  logic     [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] aw_payload_q;
  logic     [          AXI_DATA_W+AXI_STRB_W:0] w_payload_q;
  bs_beat_t                                     desc_beat_q;
  bs_beat_t                                     shake_beat_q;
  bs_beat_t                                     pack_beat_q;
  logic     [        AXI_DATA_W+AXI_STRB_W+1:0] w_skid_payload_q;
  logic                                         w_skid_valid;
  logic     [        AXI_DATA_W+AXI_STRB_W+1:0] w_skid_payload;

  assign w_skid_valid   = u_dma.u_wr_track.w_skid_valid_q;
  assign w_skid_payload = u_dma.u_wr_track.w_skid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q     <= 1'b0;
      ar_wait_q        <= 1'b0;
      aw_wait_q        <= 1'b0;
      w_wait_q         <= 1'b0;
      desc_wait_q      <= 1'b0;
      shake_wait_q     <= 1'b0;
      pack_wait_q      <= 1'b0;
      abort_q          <= 1'b0;
      w_skid_wait_q    <= 1'b0;
      w_skid_payload_q <= '0;
      ar_payload_q     <= '0;
      aw_payload_q     <= '0;
      w_payload_q      <= '0;
      desc_beat_q      <= '0;
      shake_beat_q     <= '0;
      pack_beat_q      <= '0;
    end else begin
      past_valid_q     <= 1'b1;
      ar_wait_q        <= arvalid && !arready_i;
      aw_wait_q        <= awvalid && !awready_i;
      w_wait_q         <= wvalid && !wready_i;
      desc_wait_q      <= desc_valid && !desc_ready_i;
      shake_wait_q     <= rd_shake_valid && !rd_shake_ready_i;
      pack_wait_q      <= rd_pack_valid && !rd_pack_ready_i;
      abort_q          <= abort_i;
      w_skid_wait_q    <= w_skid_valid && !wready_i && !abort_i;
      w_skid_payload_q <= w_skid_payload;
      ar_payload_q     <= {arid, araddr, arlen};
      aw_payload_q     <= {awid, awaddr, awlen};
      w_payload_q      <= {wdata, wstrb, wlast};
      desc_beat_q      <= desc_beat;
      shake_beat_q     <= rd_shake_beat;
      pack_beat_q      <= rd_pack_beat;
    end
  end

  logic chk_reads_max;
  logic chk_read_routed;
  logic chk_read_dropped;
  logic chk_slice;
  logic chk_read_order;
  logic chk_ar_hold;
  logic chk_ar_request;
  logic chk_aw_hold;
  logic chk_w_hold;
  logic chk_w_slice;
  logic chk_desc_hold;
  logic chk_shake_hold;
  logic chk_pack_hold;
  logic chk_ar_4k;
  logic chk_aw_4k;
  logic chk_w_after_aw;
  logic chk_wlast;
  logic chk_read_room;
  logic chk_write_room;
  logic beat1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat1_q <= 1'b0;
    else beat1_q <= beat_valid[1];
  end

  // A live R beat reaches its own client in the cycle it leaves the response
  // slice, and nothing else does. The slice holds at most two beats, and
  // releases only beats it took.
  logic slice_live;

  assign slice_live = slice_pop && !(slice_q[0].id && (slice_q[0].dropped || abort_i));
  assign chk_reads_max = reads_out_q <= COUNT_W'(AXI_MAX_READS);
  assign chk_read_routed = (beat_valid == (slice_live ? (slice_q[0].id ? 2'b10 : 2'b01) : 2'b00)) &&
      (beat_valid == '0 || beat_data == slice_q[0].data);
  assign chk_read_dropped = !(slice_pop && slice_q[0].id && slice_q[0].dropped) || (beat_valid == '0);
  assign chk_slice = (slice_count_q <= 2'd2) && (!slice_pop || slice_count_q != '0) &&
      (slice_count_q != '0 || !u_dma.u_rd_track.u_r_slice.out_valid_o);
  assign chk_read_order = ((!beat_valid[0]) || ((req_count_q[0] != '0) && beat_data == expect_data[0])) &&
      ((!beat_valid[1]) || ((req_count_q[1] != '0) && beat_data == expect_data[1]));
  assign chk_ar_request = !arvalid ||
      ((grant_count_q != '0) && (arid == AXI_ID_W'(grant_q[0].id)) &&
       (araddr == {grant_q[0].addr, 3'b000}) && (arlen == AXI_LEN_W'(grant_q[0].beats - 1'b1)));
  assign chk_ar_hold = !ar_wait_q || (arvalid && {arid, araddr, arlen} == ar_payload_q);
  assign chk_aw_hold = !aw_wait_q || (awvalid && {awid, awaddr, awlen} == aw_payload_q);
  assign chk_w_hold = !w_wait_q || (wvalid && {wdata, wstrb, wlast} == w_payload_q);
  // A beat in the skid entry of the W slice sits behind the one presented,
  // and holds while W is not ready, unless an abort zeroes it.
  assign chk_w_slice = (!w_skid_valid || wvalid) &&
      (!w_skid_wait_q || (w_skid_valid && w_skid_payload == w_skid_payload_q)) &&
      (!past_valid_q || (u_dma.u_wr_track.w_ready_q == !w_skid_valid));
  assign chk_desc_hold = !desc_wait_q || (desc_valid && desc_beat == desc_beat_q);
  assign chk_shake_hold = !shake_wait_q || abort_i || abort_q ||
      (rd_shake_valid && rd_shake_beat == shake_beat_q);
  assign chk_pack_hold = !pack_wait_q || abort_i || abort_q || (rd_pack_valid && rd_pack_beat == pack_beat_q);
  assign chk_ar_4k = !arvalid || ({1'b0, araddr[11:0]} + 13'({arlen, 3'b000}) + 13'd8 <= 13'd4096);
  assign chk_aw_4k = !awvalid || ({1'b0, awaddr[11:0]} + 13'({awlen, 3'b000}) + 13'd8 <= 13'd4096);
  assign chk_w_after_aw = !w_take || w_has_aw;
  assign chk_wlast = !w_take || !w_has_aw || (wlast == (w_beat_q == w_len));
  assign chk_read_room = (ar_count_q[0] < COUNT_W'(QUEUE)) && (ar_count_q[1] < COUNT_W'(QUEUE)) &&
      (grant_count_q < 3'(GRANTS)) &&
      (req_count_q[0] < COUNT_W'(QUEUE)) && (req_count_q[1] < COUNT_W'(QUEUE));
  assign chk_write_room = aw_count_q < COUNT_W'(QUEUE);

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // reset in the first cycle only, since the subordinate model is not reset with the DMA
  always_comb begin
    if (first_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // The outstanding count, the read, write and client checks run as separate
  // tasks, so that each proof keeps only the logic in the cone of its own
  // checks.
  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef DMA_CHECK_READS
      ReadsMax : assert (chk_reads_max);
`endif
`ifdef DMA_CHECK_READ
      ReadRouted : assert (chk_read_routed);
      ReadDropped : assert (chk_read_dropped);
      ReadSlice : assert (chk_slice);
      ReadOrder : assert (chk_read_order);
      ArHold : assert (chk_ar_hold);
      ArRequest : assert (chk_ar_request);
      Ar4k : assert (chk_ar_4k);
      ReadRoom : assert (chk_read_room);
`endif
`ifdef DMA_CHECK_WRITE
      AwHold : assert (chk_aw_hold);
      WHold : assert (chk_w_hold);
      WSlice : assert (chk_w_slice);
      Aw4k : assert (chk_aw_4k);
      WAfterAw : assert (chk_w_after_aw);
      WLast : assert (chk_wlast);
      WriteRoom : assert (chk_write_room);
`endif
`ifdef DMA_CHECK_CLIENT
      DescHold : assert (chk_desc_hold);
      ShakeHold : assert (chk_shake_hold);
      PackHold : assert (chk_pack_hold);
`endif
    end
  end

  // reachability of the cases the properties speak about
  always @(posedge clk_i) begin
    if (rst_ni) begin
      CoverEightReads : cover (reads_out_q == COUNT_W'(AXI_MAX_READS));
      CoverBothClients : cover (beat_valid[0] && beat1_q);
      CoverPageEnd : cover (ar_take && araddr[11:0] + 12'({arlen, 3'b000}) + 12'd8 == 12'd0);
      CoverDroppedBeat : cover (r_take && rid && r_head.dropped);
      CoverWLast : cover (w_take && wlast && w_beat_q >= 4'd2);
      CoverLongBurst : cover (aw_take && awlen >= 8'd7);
      CoverResponse : cover (b_take && bid);
      CoverWSkidHeld : cover (w_skid_wait_q && w_skid_valid && !wready_i);
    end
  end
`else
  // concurrent twins for the simulator
  `CEL_ASSERT(ReadsMaxSva, reads_out_q <= COUNT_W'(AXI_MAX_READS))
  `CEL_ASSERT(
      ReadRoutedSva,
      slice_live |-> (beat_valid == (slice_q[0].id ? 2'b10 : 2'b01)) && (beat_data == slice_q[0].data))
  `CEL_ASSERT(ReadNoOtherSva, !slice_live |-> (beat_valid == '0))
  `CEL_ASSERT(ReadDroppedSva,
              (slice_pop && slice_q[0].id && slice_q[0].dropped) |-> (beat_valid == '0))
  `CEL_ASSERT(ReadSliceSva, chk_slice)
  `CEL_ASSERT(ReadOrderSva, chk_read_order)
  `CEL_ASSERT(ArRequestSva, chk_ar_request)
  `CEL_ASSERT_HANDSHAKE(ArHoldSva, arvalid, arready_i, {arid, araddr, arlen}, 1'b0)
  `CEL_ASSERT_HANDSHAKE(AwHoldSva, awvalid, awready_i, {awid, awaddr, awlen}, 1'b0)
  `CEL_ASSERT_HANDSHAKE(WHoldSva, wvalid, wready_i, {wdata, wstrb, wlast}, 1'b0)
  `CEL_ASSERT(WSliceSva, chk_w_slice)
  `CEL_ASSERT_HANDSHAKE(DescHoldSva, desc_valid, desc_ready_i, desc_beat, 1'b0)
  `CEL_ASSERT_HANDSHAKE(ShakeHoldSva, rd_shake_valid, rd_shake_ready_i, rd_shake_beat, abort_i)
  `CEL_ASSERT_HANDSHAKE(PackHoldSva, rd_pack_valid, rd_pack_ready_i, rd_pack_beat, abort_i)
  `CEL_ASSERT(Ar4kSva,
              arvalid |-> ({1'b0, araddr[11:0]} + 13'({arlen, 3'b000}) + 13'd8 <= 13'd4096))
  `CEL_ASSERT(Aw4kSva,
              awvalid |-> ({1'b0, awaddr[11:0]} + 13'({awlen, 3'b000}) + 13'd8 <= 13'd4096))
  `CEL_ASSERT(WAfterAwSva, w_take |-> w_has_aw)
  `CEL_ASSERT(WLastSva, (w_take && w_has_aw) |-> (wlast == (w_beat_q == w_len)))
  `CEL_ASSERT(ReadRoomSva, chk_read_room)
  `CEL_ASSERT(WriteRoomSva, chk_write_room)
`endif

endmodule
