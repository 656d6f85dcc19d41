// DMA write address arbiter, W beat ordering and per-ID write response tracker.
module cel_dma_wr_track
  import cel_pkg::*;
#(
    localparam int unsigned CLIENTS     = 2,
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3,
    localparam int unsigned BURST_W     = $clog2(AXI_MAX_BEATS + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // drops the responses of every outstanding data burst (ID 1)
    input  logic                                   abort_i,
    // bus stalled: every late response dropped
    input  logic                                   stall_i,
    // no further burst: the bus is stalled or may stall at the next edge
    input  logic                                   hold_i,
    // burst requests, index = AXI ID
    input  logic [   CLIENTS-1:0]                  req_valid_i,
    output logic [   CLIENTS-1:0]                  req_ready_o,
    input  logic [   CLIENTS-1:0][BEAT_ADDR_W-1:0] req_addr_i,
    input  logic [   CLIENTS-1:0][    BURST_W-1:0] req_beats_i,
    input  logic [   CLIENTS-1:0]                  req_last_i,
    // beats of the clients
    input  logic [   CLIENTS-1:0]                  w_valid_i,
    output logic [   CLIENTS-1:0]                  w_pop_o,
    input  logic [   CLIENTS-1:0][ AXI_DATA_W-1:0] w_data_i,
    input  logic [   CLIENTS-1:0][ AXI_STRB_W-1:0] w_strb_i,
    input  logic [   CLIENTS-1:0][            1:0] w_parity_i,
    // a W beat failed its check and went out with zero strobes
    output logic                                   w_error_o,
    // no beat in the W slice
    output logic                                   w_empty_o,
    // command completion from the B channel
    output logic [   CLIENTS-1:0]                  done_o,
    output logic [   CLIENTS-1:0]                  error_o,
    // a B response that no outstanding burst expects
    output logic                                   stray_o,
    // data bursts whose responses are still reported
    output logic                                   data_pending_o,
    // no data burst outstanding
    output logic                                   data_idle_o,
    output logic                                   idle_o,
    // bursts of each ID taken on AW and without their response
    output logic [   CLIENTS-1:0]                  owed_o,
    // AXI4 write channels
    output logic [  AXI_ID_W-1:0]                  m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0]                  m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0]                  m_axi_awlen_o,
    output logic [           2:0]                  m_axi_awsize_o,
    output logic [           1:0]                  m_axi_awburst_o,
    output logic                                   m_axi_awvalid_o,
    input  logic                                   m_axi_awready_i,
    output logic [AXI_DATA_W-1:0]                  m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0]                  m_axi_wstrb_o,
    output logic                                   m_axi_wlast_o,
    output logic                                   m_axi_wvalid_o,
    input  logic                                   m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0]                  m_axi_bid_i,
    input  logic [           1:0]                  m_axi_bresp_i,
    input  logic                                   m_axi_bvalid_i,
    output logic                                   m_axi_bready_o
);
  `include "cel_assert.svh"

  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned DATA_ID = 1;

  typedef struct packed {
    logic       id;
    logic [3:0] len;
  } order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic [2:0]            parity;  // last, strobes, data
  } w_bus_t;

  typedef struct packed {
    logic   id;
    w_bus_t bus;
  } w_beat_t;

  // ADDRESS CHANNEL
  // A burst enters the order queue and its response tracker when it is
  // loaded into the AW register. The register takes a burst only while it
  // offers none, so a stall finds at most the request already offered and
  // none behind it. AW ready only clears the valid register.
  typedef struct packed {
    logic                   id;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
  } aw_word_t;

  aw_word_t               aw_in;
  aw_word_t               aw_out;
  logic                   aw_valid_q;
  logic                   last_grant_q;
  logic     [CLIENTS-1:0] request;
  logic     [CLIENTS-1:0] track_room;
  logic                   order_room;
  logic                   aw_load;
  logic                   grant;

  assign request = req_valid_i & {!abort_i, 1'b1} & track_room;
  assign aw_load = !aw_valid_q && order_room && (request != '0) && !hold_i;

  always_comb begin
    grant = request[1];
    if (request == 2'b11) grant = !last_grant_q;
  end

  assign req_ready_o = aw_load ? (grant ? 2'b10 : 2'b01) : 2'b00;
  assign aw_in = '{id: grant, addr: req_addr_i[grant], len: 4'(req_beats_i[grant] - 1'b1)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= 1'b0;
    end else if (aw_load) begin
      last_grant_q <= grant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_out     <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_out     <= aw_in;
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = AXI_ID_W'(aw_out.id);
  assign m_axi_awaddr_o = {aw_out.addr, 3'b000};
  assign m_axi_awlen_o = AXI_LEN_W'(aw_out.len);
  assign m_axi_awsize_o = 3'd3;
  assign m_axi_awburst_o = AXI_BURST_INCR;

  // WRITE DATA CHANNEL
  // Bursts leave in address order; a burst's beats are all buffered in its
  // client before the burst is granted, so W never waits on a producer. A
  // burst is offered on AW from the cycle after its load, before its first
  // beat can reach W, so W never runs ahead of AW.
  order_t        order_in;
  order_t        order_head;
  logic          order_valid;
  logic          order_pop;
  logic    [3:0] beat_q;
  logic          w_move;
  w_beat_t       w_in;
  logic          w_room;

  assign order_in = '{id: aw_in.id, len: aw_in.len};

  cel_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (order_room),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .level_o    ()
  );

  assign w_move = order_valid && w_valid_i[order_head.id] && w_room;
  assign order_pop = w_move && (beat_q == order_head.len);
  assign w_pop_o = w_move ? (order_head.id ? 2'b10 : 2'b01) : 2'b00;
  assign w_in = '{
          id: order_head.id,
          bus: '{
              data: w_data_i[order_head.id],
              strb: w_strb_i[order_head.id],
              last: (beat_q == order_head.len),
              parity: {(beat_q == order_head.len), w_parity_i[order_head.id]}
          }
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_move) begin
      beat_q <= order_pop ? 4'd0 : beat_q + 1'b1;
    end
  end

  // W SLICE
  // A two-entry slice with a registered ready, as on R, so m_axi_wready_i
  // only moves the slice. An abort zeroes a data beat in the skid entry,
  // because only a beat already presented must keep its payload.
  w_bus_t  w_out_q;
  w_beat_t w_skid_q;
  w_beat_t w_skid;
  logic    w_out_valid_q;
  logic    w_skid_valid_q;
  logic    w_ready_q;
  logic    w_out_free;
  logic    w_out_valid_d;
  logic    w_skid_valid_d;

  assign w_room = w_ready_q;
  assign w_out_free = !w_out_valid_q || m_axi_wready_i;
  assign w_out_valid_d = w_skid_valid_q || w_move || (w_out_valid_q && !m_axi_wready_i);
  assign w_skid_valid_d = !m_axi_wready_i && (w_skid_valid_q || (w_move && w_out_valid_q));

  always_comb begin
    w_skid = w_skid_q;
    if (abort_i && (w_skid_q.id == 1'(DATA_ID))) begin
      w_skid.bus.data = '0;
      w_skid.bus.strb = '0;
      w_skid.bus.parity[1:0] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_out_valid_q  <= 1'b0;
      w_skid_valid_q <= 1'b0;
      w_ready_q      <= 1'b0;
    end else begin
      w_out_valid_q  <= w_out_valid_d;
      w_skid_valid_q <= w_skid_valid_d;
      w_ready_q      <= !w_skid_valid_d;
    end
  end

  // The output entry loads whenever it is free, and the skid entry samples
  // the beat offered while empty and holds its own, zeroed on abort, while
  // full.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_out_q  <= '0;
      w_skid_q <= '0;
    end else begin
      if (w_out_free) w_out_q <= w_skid_valid_q ? w_skid.bus : w_in.bus;
      w_skid_q <= w_skid_valid_q ? w_skid : w_in;
    end
  end

  // W CHECK
  // Both slice entries are checked in every cycle in which they hold a beat.
  // A beat that fails its check is offered with zero strobes, and so is the
  // rest of its burst, so a record is never written in part. The burst flag
  // is itself reported whenever it zeroes a beat.
  (* keep *)
  logic w_spoil_q;  // the offered burst failed a check
  (* keep *)
  logic w_error_q;
  logic w_out_bad;
  logic w_skid_bad;
  logic w_out_zeroed;
  logic w_last_taken;

  function automatic logic w_bad(input w_bus_t beat);
    return beat.parity != {beat.last, ^beat.strb, ^beat.data};
  endfunction

  assign w_out_bad = w_out_valid_q && w_bad(w_out_q);
  assign w_skid_bad = w_skid_valid_q && w_bad(w_skid_q.bus);
  assign w_out_zeroed = w_out_bad || (w_out_valid_q && w_spoil_q);
  assign w_last_taken = w_out_valid_q && m_axi_wready_i && w_out_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_spoil_q <= 1'b0;
      w_error_q <= 1'b0;
    end else begin
      w_spoil_q <= (w_spoil_q || w_out_bad) && !w_last_taken;
      w_error_q <= w_out_zeroed || w_skid_bad;
    end
  end

  assign w_error_o = w_error_q;
  assign w_empty_o = !w_out_valid_q && !w_skid_valid_q;

  assign m_axi_wvalid_o = w_out_valid_q;
  assign m_axi_wdata_o = w_out_q.data;
  assign m_axi_wstrb_o = w_out_zeroed ? '0 : w_out_q.strb;
  assign m_axi_wlast_o = w_out_q.last;

  // RESPONSE TRACKERS
  logic [CLIENTS-1:0]              track_push;
  logic [CLIENTS-1:0]              track_pop;
  logic [CLIENTS-1:0]              track_valid;
  logic [CLIENTS-1:0]              track_last;
  logic [CLIENTS-1:0][TRACK_W-1:0] track_level;
  logic [CLIENTS-1:0]              acc_error_q;
  logic [TRACK_W-1:0]              drop_q;
  logic [TRACK_W-1:0]              drop_d;
  logic                            b_take;
  logic                            b_id;
  logic                            b_known;
  logic                            b_error;
  logic                            b_drop;

  for (genvar id = 0; id < CLIENTS; id++) begin : gen_track
    assign track_push[id] = aw_load && (grant == 1'(id));
    assign track_room[id] = (track_level[id] < TRACK_W'(TRACK_DEPTH));

    cel_fifo #(
        .WIDTH(1),
        .DEPTH(TRACK_DEPTH)
    ) u_track (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (track_push[id]),
        .in_ready_o (),
        .in_data_i  (req_last_i[id]),
        .out_valid_o(track_valid[id]),
        .out_ready_i(track_pop[id]),
        .out_data_o (track_last[id]),
        .level_o    (track_level[id])
    );

    assign track_pop[id] = b_take && b_known && (b_id == 1'(id));
  end

  // B REGISTER
  // Every B field is registered before any decode. The tracker takes a
  // response every cycle, so one register stage is enough and B ready is a
  // register that rises at the first edge after reset.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_word_t;

  b_word_t b_resp_q;
  logic    b_valid_q;
  logic    b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= '0;
    end else begin
      b_ready_q <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && b_ready_q;
      b_resp_q  <= '{id: m_axi_bid_i, resp: m_axi_bresp_i};
    end
  end

  assign m_axi_bready_o = b_ready_q;

  // BURSTS ON THE BUS
  // A response matches only a burst that AW has taken, so one whose ID has
  // bursts only in the AW register is stray. The AW handshake is registered
  // first, so AW ready reaches a flop only, and it still counts before any
  // response to that burst leaves the B register.
  logic [CLIENTS-1:0]              aw_accept_q;
  logic [CLIENTS-1:0][TRACK_W-1:0] accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_accept_q <= '0;
      accepted_q  <= '0;
    end else begin
      for (int unsigned id = 0; id < CLIENTS; id++) begin
        aw_accept_q[id] <= m_axi_awvalid_o && m_axi_awready_i && (aw_out.id == 1'(id));
        accepted_q[id]  <= accepted_q[id] + TRACK_W'(aw_accept_q[id]) - TRACK_W'(track_pop[id]);
      end
    end
  end

  assign b_take = b_valid_q;
  assign b_id = b_resp_q.id[0];
  assign b_known = (b_resp_q.id < AXI_ID_W'(CLIENTS)) && (accepted_q[b_id] != '0);
  assign b_error = (b_resp_q.resp != AXI_RESP_OKAY);
  assign b_drop = b_id && (drop_q != '0);
  assign stray_o = b_take && !b_known && !stall_i;

  always_comb begin
    done_o  = '0;
    error_o = '0;
    if (b_take && b_known && !b_drop && track_last[b_id] && !stall_i) begin
      done_o[b_id]  = !(abort_i && b_id);
      error_o[b_id] = !(abort_i && b_id) && (acc_error_q[b_id] || b_error);
    end
  end

  always_comb begin
    drop_d = drop_q;
    if (track_pop[DATA_ID] && drop_q != '0) drop_d = drop_d - 1'b1;
    if (abort_i) begin
      drop_d = track_level[DATA_ID] - TRACK_W'(track_pop[DATA_ID]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_error_q <= '0;
      drop_q      <= '0;
    end else begin
      drop_q <= drop_d;
      for (int unsigned id = 0; id < CLIENTS; id++) begin
        if (track_pop[id] && !(b_drop && id == DATA_ID)) begin
          acc_error_q[id] <= track_last[id] ? 1'b0 : (acc_error_q[id] || b_error);
        end
      end
      if (abort_i) acc_error_q[DATA_ID] <= 1'b0;
    end
  end

  assign data_pending_o = (track_level[DATA_ID] != drop_q);
  assign data_idle_o = (track_level[DATA_ID] == '0);

  for (genvar id = 0; id < CLIENTS; id++) begin : gen_owed
    assign owed_o[id] = (accepted_q[id] != '0) || aw_accept_q[id];
  end
  assign idle_o = !m_axi_awvalid_o && !order_valid && !w_out_valid_q && !w_skid_valid_q &&
      !b_valid_q && (track_level[0] == '0) && (track_level[1] == '0);

  // ASSERTIONS
  `CEL_ASSERT(AwNoneAfterHold,
              (hold_i && !(m_axi_awvalid_o && !m_axi_awready_i)) |=> !m_axi_awvalid_o)
  `CEL_ASSERT_HANDSHAKE(AwHold, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                   m_axi_awlen_o}, 1'b0)
  `CEL_ASSERT_HANDSHAKE(WHold, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                m_axi_wlast_o}, w_out_zeroed)
  `CEL_ASSERT(WBeatParity, w_move |-> !w_bad(w_in.bus))
  `CEL_ASSERT(WNoFailedBurst, !w_spoil_q)
  `CEL_ASSERT(AwSize, m_axi_awvalid_o |-> (m_axi_awsize_o == 3'd3 && m_axi_awaddr_o[2:0] == '0))
  `CEL_ASSERT(AwLen, m_axi_awvalid_o |-> (m_axi_awlen_o < AXI_LEN_W'(AXI_MAX_BEATS)))
  `CEL_ASSERT(
      Aw4k,
      m_axi_awvalid_o |-> ({1'b0, m_axi_awaddr_o[11:0]} + 13'({m_axi_awlen_o, 3'b000}) + 13'd8 <= 13'd4096))
  `CEL_ASSERT(
      WSkidZeroed,
      (abort_i && w_skid_valid_q && w_skid_q.id && !w_out_free) |=> (w_skid_q.bus.strb == '0))
  `CEL_ASSERT(
      WOutLoadZeroed,
      (abort_i && w_out_free && (w_skid_valid_q ? w_skid_q.id : (w_move && w_in.id))) |=> (w_out_q.strb == '0))
  `CEL_ASSERT(WReadyMeansRoom, $past(rst_ni) |-> (w_ready_q == !w_skid_valid_q))
  `CEL_ASSERT(WSkidOnlyBehindOutput, w_skid_valid_q |-> w_out_valid_q)
  `CEL_ASSERT(WSkidHolds, (w_skid_valid_q && !m_axi_wready_i && !abort_i) |=> w_skid_valid_q)
  `CEL_ASSERT(WSkidStable, (w_skid_valid_q && !m_axi_wready_i && !abort_i) |=> $stable(w_skid_q))
  `CEL_ASSERT(WSkidDrainsFirst,
              (w_skid_valid_q && m_axi_wready_i && !abort_i) |=> (w_out_q == $past(w_skid_q.bus)))
  `CEL_ASSERT(WrPopValid, (w_pop_o != '0) |-> ((w_pop_o & w_valid_i) == w_pop_o))
  `CEL_ASSERT(WrDropRange, drop_q <= track_level[DATA_ID])
  for (genvar id = 0; id < CLIENTS; id++) begin : gen_accepted_check
    `CEL_ASSERT(WrAcceptedTracked,
                TRACK_W'(accepted_q[id]) + TRACK_W'(aw_accept_q[id]) <= track_level[id])
    `CEL_ASSERT(WrAcceptedHead, (accepted_q[id] != '0) |-> track_valid[id])
  end
endmodule
