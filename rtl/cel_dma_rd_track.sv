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
    input  logic                                   enable_i,
    // drops every outstanding data burst (ID 1)
    input  logic                                   abort_i,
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
  logic                   ar_valid_q;
  logic                   ar_id_q;
  logic [BEAT_ADDR_W-1:0] ar_addr_q;
  logic [            3:0] ar_len_q;
  logic                   ar_drop_q;
  logic                   last_grant_q;
  logic [      OUT_W-1:0] outstanding_q;
  logic [    CLIENTS-1:0] request;
  logic                   ar_free;
  logic                   ar_load;
  logic                   ar_take;
  logic                   grant;
  logic                   burst_end;

  assign request = req_valid_i & {!abort_i, 1'b1};
  assign ar_take = m_axi_arvalid_o && m_axi_arready_i;
  assign ar_free = !ar_valid_q || ar_take;
  assign ar_load = ar_free && (request != '0) && (outstanding_q < OUT_W'(AXI_MAX_READS));

  // round robin between descriptor and data bursts
  always_comb begin
    grant = request[1];
    if (request == 2'b11) grant = !last_grant_q;
  end

  assign req_ready_o = ar_load ? (grant ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      ar_id_q       <= 1'b0;
      ar_addr_q     <= '0;
      ar_len_q      <= '0;
      ar_drop_q     <= 1'b0;
      last_grant_q  <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q   <= 1'b1;
        ar_id_q      <= grant;
        ar_addr_q    <= req_addr_i[grant];
        ar_len_q     <= 4'(req_beats_i[grant] - 1'b1);
        ar_drop_q    <= 1'b0;
        last_grant_q <= grant;
      end else if (ar_take) begin
        ar_valid_q <= 1'b0;
      end else if (abort_i && ar_valid_q && ar_id_q) begin
        ar_drop_q <= 1'b1;
      end
      outstanding_q <= outstanding_q + OUT_W'(ar_load) - OUT_W'(burst_end);
    end
  end

  assign m_axi_arvalid_o = ar_valid_q && enable_i;
  assign m_axi_arid_o = AXI_ID_W'(ar_id_q);
  assign m_axi_araddr_o = {ar_addr_q, 3'b000};
  assign m_axi_arlen_o = AXI_LEN_W'(ar_len_q);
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
    assign track_push[id] = ar_take && (ar_id_q == 1'(id));

    cel_fifo #(
        .WIDTH(4),
        .DEPTH(AXI_MAX_READS)
    ) u_track (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (track_push[id]),
        .in_ready_o (),
        .in_data_i  (ar_len_q),
        .out_valid_o(track_valid[id]),
        .out_ready_i(track_pop[id]),
        .out_data_o (track_len[id]),
        .level_o    (track_level[id])
    );
  end

  // READ DATA CHANNEL
  logic               r_take;
  logic               r_known;
  logic               r_id;
  logic               r_expect_last;
  logic               r_end;
  logic               r_last_error;
  logic               r_drop;
  logic [TRACK_W-1:0] drop_q;
  logic [TRACK_W-1:0] drop_d;
  logic [        3:0] pad_q;
  logic               pad_id_q;
  logic               padding;

  assign padding = (pad_q != '0);
  assign m_axi_rready_o = enable_i && !padding;
  assign r_take = m_axi_rvalid_i && m_axi_rready_o;
  assign r_id = m_axi_rid_i[0];
  assign r_known = (m_axi_rid_i < AXI_ID_W'(CLIENTS)) && track_valid[r_id];
  assign r_expect_last = (count_q[r_id] == track_len[r_id]);
  assign r_end = r_take && r_known && (r_expect_last || m_axi_rlast_i);
  assign r_last_error = (m_axi_rlast_i != r_expect_last);
  assign r_drop = r_id && (drop_q != '0);
  assign burst_end = r_end;
  assign stray_o = r_take && !r_known;

  for (genvar id = 0; id < CLIENTS; id++) begin : gen_pop
    assign track_pop[id] = r_end && (r_id == 1'(id));
  end

  always_comb begin
    beat_valid_o = '0;
    beat_data_o  = m_axi_rdata_i;
    beat_error_o = (m_axi_rresp_i != AXI_RESP_OKAY) || r_last_error;
    if (padding) begin
      beat_valid_o[pad_id_q] = !(abort_i && pad_id_q);
      beat_data_o = '0;
      beat_error_o = 1'b1;
    end else if (r_take && r_known && !r_drop) begin
      beat_valid_o[r_id] = !(abort_i && r_id);
    end
  end

  // Every data burst outstanding while abort is high is dropped. The bursts
  // return in order on ID 1, so a count of the oldest ones is enough.
  always_comb begin
    drop_d = drop_q;
    if (track_pop[DATA_ID] && drop_q != '0) drop_d = drop_d - 1'b1;
    if (track_push[DATA_ID] && ar_drop_q) drop_d = drop_d + 1'b1;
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

  assign idle_o = !ar_valid_q && (outstanding_q == '0) && !padding;

  // ASSERTIONS
  `CEL_ASSERT(RdOutstandingMax, outstanding_q <= OUT_W'(AXI_MAX_READS))
  `CEL_ASSERT(RdTrackNoOverflow,
              (track_push != '0) |-> ((track_level[0] + track_level[1]) < TRACK_W'(AXI_MAX_READS)))
  `CEL_ASSERT_HANDSHAKE(ArHold, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                   m_axi_arlen_o}, 1'b0)
  `CEL_ASSERT(ArSize, m_axi_arvalid_o |-> (m_axi_arsize_o == 3'd3 && m_axi_araddr_o[2:0] == '0))
  `CEL_ASSERT(ArLen, m_axi_arvalid_o |-> (m_axi_arlen_o < AXI_LEN_W'(AXI_MAX_BEATS)))
  `CEL_ASSERT(
      Ar4k,
      m_axi_arvalid_o |-> ({1'b0, m_axi_araddr_o[11:0]} + 13'({m_axi_arlen_o, 3'b000}) + 13'd8 <= 13'd4096))
  `CEL_ASSERT(DropOnlyData, (drop_q != '0) |-> (track_level[DATA_ID] != '0 || ar_drop_q))
endmodule
