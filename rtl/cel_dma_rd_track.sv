// DMA read address arbiter and per-ID tracker that steers R beats to the read clients.
module cel_dma_rd_track
  import cel_pkg::*;
#(
    localparam int unsigned CLIENTS     = 2,
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3,
    localparam int unsigned BURST_W     = $clog2(AXI_MAX_BEATS + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // drops every outstanding data burst (ID 1)
    input  logic                                   abort_i,
    // bus stalled: every late beat dropped
    input  logic                                   stall_i,
    // no further burst: the bus is stalled or may stall at the next edge
    input  logic                                   hold_i,
    // burst requests, index = AXI ID
    input  logic [   CLIENTS-1:0]                  req_valid_i,
    output logic [   CLIENTS-1:0]                  req_ready_o,
    input  logic [   CLIENTS-1:0][BEAT_ADDR_W-1:0] req_addr_i,
    input  logic [   CLIENTS-1:0][    BURST_W-1:0] req_beats_i,
    // beats towards the clients
    output logic [   CLIENTS-1:0]                  beat_valid_o,
    output logic [AXI_DATA_W-1:0]                  beat_data_o,
    output logic                                   beat_error_o,
    // an R beat that no outstanding burst expects
    output logic                                   stray_o,
    output logic                                   idle_o,
    // bursts of each ID taken on AR and not yet ended
    output logic [   CLIENTS-1:0]                  owed_o,
    // AXI4 read channels
    output logic [  AXI_ID_W-1:0]                  m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0]                  m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0]                  m_axi_arlen_o,
    output logic [           2:0]                  m_axi_arsize_o,
    output logic [           1:0]                  m_axi_arburst_o,
    output logic                                   m_axi_arvalid_o,
    input  logic                                   m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0]                  m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0]                  m_axi_rdata_i,
    input  logic [           1:0]                  m_axi_rresp_i,
    input  logic                                   m_axi_rlast_i,
    input  logic                                   m_axi_rvalid_i,
    output logic                                   m_axi_rready_o
);
  `include "cel_assert.svh"

  localparam int unsigned OUT_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned TRACK_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned DATA_ID = 1;

  // ADDRESS CHANNEL
  // A burst enters its tracker and the outstanding count when it is loaded
  // into the AR register. The register takes a burst only while it offers
  // none, so a stall finds at most the request already offered and none
  // behind it. AR ready only clears the valid register.
  typedef struct packed {
    logic                   id;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
  } ar_word_t;

  ar_word_t               ar_in;
  ar_word_t               ar_out;
  logic                   ar_valid_q;
  logic                   last_grant_q;
  logic     [  OUT_W-1:0] outstanding_q;
  logic     [CLIENTS-1:0] request;
  logic                   ar_load;
  logic                   grant;
  logic                   burst_end;

  assign request = req_valid_i & {!abort_i, 1'b1};
  assign ar_load = !ar_valid_q && (request != '0) && (outstanding_q < OUT_W'(AXI_MAX_READS)) &&
      !hold_i;

  // round robin between descriptor and data bursts
  always_comb begin
    grant = request[1];
    if (request == 2'b11) grant = !last_grant_q;
  end

  assign req_ready_o = ar_load ? (grant ? 2'b10 : 2'b01) : 2'b00;
  assign ar_in = '{id: grant, addr: req_addr_i[grant], len: 4'(req_beats_i[grant] - 1'b1)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q  <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (ar_load) last_grant_q <= grant;
      outstanding_q <= outstanding_q + OUT_W'(ar_load) - OUT_W'(burst_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_out     <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_out     <= ar_in;
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = AXI_ID_W'(ar_out.id);
  assign m_axi_araddr_o = {ar_out.addr, 3'b000};
  assign m_axi_arlen_o = AXI_LEN_W'(ar_out.len);
  assign m_axi_arsize_o = 3'd3;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  // BURST TRACKERS
  logic [CLIENTS-1:0]              track_push;
  logic [CLIENTS-1:0]              track_pop;
  logic [CLIENTS-1:0]              track_valid;
  logic [CLIENTS-1:0][        3:0] track_len;
  logic [CLIENTS-1:0][TRACK_W-1:0] track_level;
  logic [CLIENTS-1:0][        3:0] count_q;

  for (genvar id = 0; id < CLIENTS; id++) begin : gen_track
    assign track_push[id] = ar_load && (grant == 1'(id));

    cel_fifo #(
        .WIDTH(4),
        .DEPTH(AXI_MAX_READS)
    ) u_track (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (track_push[id]),
        .in_ready_o (),
        .in_data_i  (ar_in.len),
        .out_valid_o(track_valid[id]),
        .out_ready_i(track_pop[id]),
        .out_data_o (track_len[id]),
        .level_o    (track_level[id])
    );
  end

  // BURSTS ON THE BUS
  // A beat matches only a burst that AR took before its own handshake, so
  // one whose ID has bursts only in the AR register is stray. Each beat
  // enters the R slice with the number of bursts of each ID taken so far,
  // counted modulo 16 as those owed plus those ended, and is known while
  // that number is ahead of the bursts of its ID ended since. A beat held in
  // the slice while a cut burst is padded is so judged as at its handshake,
  // whatever AR takes meanwhile. The AR handshake is registered first, so AR
  // ready reaches a flop only, and it still counts for a beat taken in the
  // next cycle, the first that may belong to that burst.
  logic [CLIENTS-1:0]              ar_accept_q;
  logic [CLIENTS-1:0][TRACK_W-1:0] accepted_q;
  logic [CLIENTS-1:0][TRACK_W-1:0] ended_q;
  logic [CLIENTS-1:0][TRACK_W-1:0] taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_accept_q <= '0;
      accepted_q  <= '0;
      ended_q     <= '0;
    end else begin
      for (int unsigned id = 0; id < CLIENTS; id++) begin
        ar_accept_q[id] <= m_axi_arvalid_o && m_axi_arready_i && (ar_out.id == 1'(id));
        accepted_q[id]  <= accepted_q[id] + TRACK_W'(ar_accept_q[id]) - TRACK_W'(track_pop[id]);
        ended_q[id]     <= ended_q[id] + TRACK_W'(track_pop[id]);
      end
    end
  end

  for (genvar id = 0; id < CLIENTS; id++) begin : gen_taken
    assign taken[id] = accepted_q[id] + ended_q[id] + TRACK_W'(ar_accept_q[id]);
  end

  // READ DATA CHANNEL
  // Every R field is registered in the response slice before any decode, and
  // R ready comes from the slice's own register.
  typedef struct packed {
    logic [CLIENTS-1:0][TRACK_W-1:0] taken;  // bursts taken on AR before the beat
    logic [AXI_ID_W-1:0]             id;
    logic [AXI_DATA_W-1:0]           data;
    logic [1:0]                      resp;
    logic                            last;
  } r_word_t;

  r_word_t               r_in;
  r_word_t               r_beat;
  logic                  r_valid;
  logic                  r_take;
  logic                  r_known;
  logic                  r_id;
  logic                  r_expect_last;
  logic                  r_end;
  logic                  r_last_error;
  logic                  r_drop;
  logic    [TRACK_W-1:0] drop_q;
  logic    [TRACK_W-1:0] drop_d;
  logic    [        3:0] pad_q;
  logic                  pad_id_q;
  logic                  padding;

  assign r_in = '{
          taken: taken,
          id: m_axi_rid_i,
          data: m_axi_rdata_i,
          resp: m_axi_rresp_i,
          last: m_axi_rlast_i
      };

  cel_skid #(
      .WIDTH($bits(r_word_t))
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i),
      .in_ready_o (m_axi_rready_o),
      .in_data_i  (r_in),
      .out_valid_o(r_valid),
      .out_ready_i(!padding),
      .out_data_o (r_beat)
  );

  assign padding = (pad_q != '0);
  assign r_take = r_valid && !padding;
  assign r_id = r_beat.id[0];
  assign r_known = (r_beat.id < AXI_ID_W'(CLIENTS)) && (r_beat.taken[r_id] != ended_q[r_id]);
  assign r_expect_last = (count_q[r_id] == track_len[r_id]);
  assign r_end = r_take && r_known && (r_expect_last || r_beat.last);
  assign r_last_error = (r_beat.last != r_expect_last);
  assign r_drop = r_id && (drop_q != '0);
  assign burst_end = r_end;
  assign stray_o = r_take && !r_known && !stall_i;

  for (genvar id = 0; id < CLIENTS; id++) begin : gen_pop
    assign track_pop[id] = r_end && (r_id == 1'(id));
  end

  always_comb begin
    beat_valid_o = '0;
    beat_data_o  = r_beat.data;
    beat_error_o = (r_beat.resp != AXI_RESP_OKAY) || r_last_error;
    if (padding) begin
      beat_valid_o[pad_id_q] = !(abort_i && pad_id_q);
      beat_data_o = '0;
      beat_error_o = 1'b1;
    end else if (r_take && r_known && !r_drop) begin
      beat_valid_o[r_id] = !(abort_i && r_id);
    end
    if (stall_i) beat_valid_o = '0;
  end

  // Every data burst outstanding while abort is high is dropped, including
  // one still in the AR register and those whose beats wait in the
  // response slice. The bursts return in order on ID 1, so a count of the
  // oldest ones is enough.
  always_comb begin
    drop_d = drop_q;
    if (track_pop[DATA_ID] && drop_q != '0) drop_d = drop_d - 1'b1;
    if (abort_i) begin
      drop_d = track_level[DATA_ID] + TRACK_W'(track_push[DATA_ID]) - TRACK_W'(track_pop[DATA_ID]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      drop_q   <= '0;
      pad_q    <= '0;
      pad_id_q <= 1'b0;
    end else begin
      drop_q <= drop_d;
      if (r_take && r_known) begin
        count_q[r_id] <= r_end ? 4'd0 : count_q[r_id] + 1'b1;
      end
      // An early RLAST leaves the client short of beats, so the missing
      // beats are filled with errored zeros while R is held off.
      if (padding) begin
        pad_q <= (abort_i && pad_id_q) ? 4'd0 : pad_q - 1'b1;
      end else if (r_end && !r_expect_last && !r_drop) begin
        pad_q    <= track_len[r_id] - count_q[r_id];
        pad_id_q <= r_id;
      end
    end
  end

  assign idle_o = (outstanding_q == '0) && !padding && !r_valid;

  for (genvar id = 0; id < CLIENTS; id++) begin : gen_owed
    assign owed_o[id] = (accepted_q[id] != '0) || ar_accept_q[id];
  end

  // ASSERTIONS
  `CEL_ASSERT(RdOutstandingMax, outstanding_q <= OUT_W'(AXI_MAX_READS))
  `CEL_ASSERT(
      RdOnBusMax,
      32'(accepted_q[0]) + 32'(accepted_q[1]) + 32'(ar_accept_q[0]) + 32'(ar_accept_q[1]) <= AXI_MAX_READS)
  `CEL_ASSERT(ArNoneAfterHold,
              (hold_i && !(m_axi_arvalid_o && !m_axi_arready_i)) |=> !m_axi_arvalid_o)
  `CEL_ASSERT(RdTrackNoOverflow,
              (track_push != '0) |-> ((track_level[0] + track_level[1]) < TRACK_W'(AXI_MAX_READS)))
  `CEL_ASSERT_HANDSHAKE(ArHold, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                   m_axi_arlen_o}, 1'b0)
  `CEL_ASSERT(ArSize, m_axi_arvalid_o |-> (m_axi_arsize_o == 3'd3 && m_axi_araddr_o[2:0] == '0))
  `CEL_ASSERT(ArLen, m_axi_arvalid_o |-> (m_axi_arlen_o < AXI_LEN_W'(AXI_MAX_BEATS)))
  `CEL_ASSERT(
      Ar4k,
      m_axi_arvalid_o |-> ({1'b0, m_axi_araddr_o[11:0]} + 13'({m_axi_arlen_o, 3'b000}) + 13'd8 <= 13'd4096))
  `CEL_ASSERT(DropOnlyData, drop_q <= track_level[DATA_ID])
  `CEL_ASSERT(RdTrackMatchesCount, OUT_W'(track_level[0]) + OUT_W'(track_level[1]) == outstanding_q)
  for (genvar id = 0; id < CLIENTS; id++) begin : gen_accepted_check
    `CEL_ASSERT(RdAcceptedTracked,
                TRACK_W'(accepted_q[id]) + TRACK_W'(ar_accept_q[id]) <= track_level[id])
    `CEL_ASSERT(RdAcceptedHead, (accepted_q[id] != '0) |-> track_valid[id])
    `CEL_ASSERT(RdBeatOwedAtHandshake,
                r_valid |-> (TRACK_W'(r_beat.taken[id] - ended_q[id]) <= accepted_q[id]))
  end
endmodule
