// AXI4 manager with two read clients, two write clients and byte realignment.
module cel_dma
  import cel_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // drop the running job's transfers and drain the bus
    input  logic                            abort_i,
    // cycles a transfer may wait on the subordinate
    input  logic           [   BOUND_W-1:0] bus_bound_i,
    // descriptor reads for cel_jobq (AXI ID 0)
    input  logic                            desc_cmd_valid_i,
    output logic                            desc_cmd_ready_o,
    input  dma_read_cmd_t                   desc_cmd_i,
    output logic                            desc_valid_o,
    input  logic                            desc_ready_i,
    output bs_beat_t                        desc_o,
    output logic                            desc_done_o,
    output logic                            desc_error_o,
    // data reads for the running job (AXI ID 1)
    input  logic                            rd_cmd_valid_i,
    output logic                            rd_cmd_ready_o,
    input  dma_read_cmd_t                   rd_cmd_i,
    output logic                            rd_shake_valid_o,
    input  logic                            rd_shake_ready_i,
    output bs_beat_t                        rd_shake_o,
    output logic                            rd_pack_valid_o,
    input  logic                            rd_pack_ready_i,
    output bs_beat_t                        rd_pack_o,
    output logic                            rd_done_o,
    output logic                            rd_error_o,
    // completion writes for cel_jobq (AXI ID 0)
    input  logic                            cpl_cmd_valid_i,
    output logic                            cpl_cmd_ready_o,
    input  dma_write_cmd_t                  cpl_cmd_i,
    input  logic                            cpl_valid_i,
    output logic                            cpl_ready_o,
    input  bs_beat_t                        cpl_i,
    output logic                            cpl_done_o,
    output logic                            cpl_error_o,
    // every beat of the completion records has left the W channel
    output logic                            cpl_w_idle_o,
    // data writes from cel_pack (AXI ID 1)
    input  logic                            wr_cmd_valid_i,
    output logic                            wr_cmd_ready_o,
    input  dma_write_cmd_t                  wr_cmd_i,
    input  logic                            wr_valid_i,
    output logic                            wr_ready_o,
    input  bs_beat_t                        wr_i,
    output logic                            wr_done_o,
    output logic                            wr_error_o,
    // every data write of the job has its response
    output logic                            wr_idle_o,
    // no transfer outstanding on any channel
    output logic                            idle_o,
    // a data transfer waits on the bus, with no read beat waiting for its consumer
    output logic                            bus_wait_o,
    // an R beat or B response that no data command of the job can take
    output logic                            bus_error_o,
    // the subordinate stopped answering, and bursts it still owes
    output logic                            stall_o,
    output logic                            abandoned_o,
    // data read buffer: a corrected single-bit error, a double-bit error
    output logic                            sec_o,
    output logic                            fault_o,
    // a W beat failed its parity check and went out with zero strobes
    output logic                            w_error_o,
    // AXI4 manager
    output logic           [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic           [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic           [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic           [           2:0] m_axi_awsize_o,
    output logic           [           1:0] m_axi_awburst_o,
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output logic           [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic           [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                            m_axi_wlast_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    input  logic           [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic           [           1:0] m_axi_bresp_i,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o,
    output logic           [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic           [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic           [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic           [           2:0] m_axi_arsize_o,
    output logic           [           1:0] m_axi_arburst_o,
    output logic                            m_axi_arvalid_o,
    input  logic                            m_axi_arready_i,
    input  logic           [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic           [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic           [           1:0] m_axi_rresp_i,
    input  logic                            m_axi_rlast_i,
    input  logic                            m_axi_rvalid_i,
    output logic                            m_axi_rready_o
);
  `include "cel_assert.svh"

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3;
  localparam int unsigned BURST_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned DESC_BUF_BEATS = 16;
  localparam int unsigned DATA_BUF_BEATS = 128;
  localparam int unsigned CPL_BUF_BEATS = 4;
  localparam int unsigned WR_BUF_BEATS = 32;
  localparam int unsigned DESC_ID = 0;
  localparam int unsigned DATA_ID = 1;

  // RESET RELEASE
  // Command readies stay low in the first cycle after reset. The AXI slices
  // keep their own ready registers low in that cycle.
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // BUS WATCHDOG
  // Each address and write data channel waits while it offers, and each ID
  // on R and B while a burst of it is owed and the manager is ready.
  localparam int unsigned WAIT_AR = 0;
  localparam int unsigned WAIT_AW = 1;
  localparam int unsigned WAIT_W = 2;
  localparam int unsigned WAIT_R = 3;  // and 4, by ID
  localparam int unsigned WAIT_B = 5;  // and 6, by ID
  localparam int unsigned WAITS = 7;

  logic             stalled;
  logic             at_floor;
  logic             grant_hold;
  logic [      1:0] rd_owed;
  logic [      1:0] wr_owed;
  logic [WAITS-1:0] bus_waits;
  logic [WAITS-1:0] bus_moves;

  always_comb begin
    bus_waits = '0;
    bus_moves = '0;
    bus_waits[WAIT_AR] = m_axi_arvalid_o;
    bus_moves[WAIT_AR] = m_axi_arready_i;
    bus_waits[WAIT_AW] = m_axi_awvalid_o;
    bus_moves[WAIT_AW] = m_axi_awready_i;
    bus_waits[WAIT_W] = m_axi_wvalid_o;
    bus_moves[WAIT_W] = m_axi_wready_i;
    for (int unsigned id = 0; id < 2; id++) begin
      bus_waits[WAIT_R+id] = rd_owed[id] && m_axi_rready_o;
      bus_moves[WAIT_R+id] = m_axi_rvalid_i && (m_axi_rid_i == AXI_ID_W'(id));
      bus_waits[WAIT_B+id] = wr_owed[id] && m_axi_bready_o;
      bus_moves[WAIT_B+id] = m_axi_bvalid_i && (m_axi_bid_i == AXI_ID_W'(id));
    end
  end

  cel_dma_watch #(
      .WAITS(WAITS)
  ) u_watch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .bound_i   (bus_bound_i),
      .wait_i    (bus_waits),
      .move_i    (bus_moves),
      .at_floor_o(at_floor),
      .stall_o   (stalled)
  );

  // No burst is granted while a wait count stands at the floor of the bound
  // or above, which covers the cycle before any stall, so no request is
  // first offered once the bus is stalled.
  assign grant_hold = stalled || at_floor;
  assign stall_o = stalled;

  // READ CLIENTS
  logic      [           1:0]                  rd_req_valid;
  logic      [           1:0]                  rd_req_ready;
  logic      [           1:0][BEAT_ADDR_W-1:0] rd_req_addr;
  logic      [           1:0][    BURST_W-1:0] rd_req_beats;
  logic      [           1:0]                  rd_beat_valid;
  logic      [AXI_DATA_W-1:0]                  rd_beat_data;
  logic                                        rd_beat_error;
  logic                                        rd_stray;
  logic                                        rd_track_idle;
  logic                                        desc_idle;
  logic                                        data_valid;
  logic                                        data_ready;
  bs_beat_t                                    data_beat;
  read_dst_e                                   data_dst;
  logic                                        data_rd_busy;
  logic                                        data_rd_idle;
  logic                                        rd_force_error;
  logic                                        desc_sec;
  logic                                        desc_fault;
  logic                                        data_sec;
  logic                                        data_fault;

  cel_dma_rd_client #(
      .BUF_BEATS(DESC_BUF_BEATS)
  ) u_desc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .abort_i      (1'b0),
      .force_error_i(1'b0),
      .cmd_valid_i  (desc_cmd_valid_i),
      .cmd_ready_o  (desc_cmd_ready_o),
      .cmd_i        (desc_cmd_i),
      .burst_valid_o(rd_req_valid[DESC_ID]),
      .burst_ready_i(rd_req_ready[DESC_ID]),
      .burst_addr_o (rd_req_addr[DESC_ID]),
      .burst_beats_o(rd_req_beats[DESC_ID]),
      .beat_valid_i (rd_beat_valid[DESC_ID]),
      .beat_data_i  (rd_beat_data),
      .beat_error_i (rd_beat_error),
      .out_valid_o  (desc_valid_o),
      .out_ready_i  (desc_ready_i),
      .out_o        (desc_o),
      .out_dst_o    (),
      .done_o       (desc_done_o),
      .error_o      (desc_error_o),
      .busy_o       (),
      .idle_o       (desc_idle),
      .sec_o        (desc_sec),
      .fault_o      (desc_fault)
  );

  cel_dma_rd_client #(
      .BUF_BEATS(DATA_BUF_BEATS)
  ) u_data_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .abort_i      (abort_i),
      .force_error_i(rd_force_error),
      .cmd_valid_i  (rd_cmd_valid_i),
      .cmd_ready_o  (rd_cmd_ready_o),
      .cmd_i        (rd_cmd_i),
      .burst_valid_o(rd_req_valid[DATA_ID]),
      .burst_ready_i(rd_req_ready[DATA_ID]),
      .burst_addr_o (rd_req_addr[DATA_ID]),
      .burst_beats_o(rd_req_beats[DATA_ID]),
      .beat_valid_i (rd_beat_valid[DATA_ID]),
      .beat_data_i  (rd_beat_data),
      .beat_error_i (rd_beat_error),
      .out_valid_o  (data_valid),
      .out_ready_i  (data_ready),
      .out_o        (data_beat),
      .out_dst_o    (data_dst),
      .done_o       (rd_done_o),
      .error_o      (rd_error_o),
      .busy_o       (data_rd_busy),
      .idle_o       (data_rd_idle),
      .sec_o        (data_sec),
      .fault_o      (data_fault)
  );

  // The descriptor buffer is small enough for flops today and reports nothing,
  // but a fault there outside a job must still reach the alarm.
  assign sec_o = desc_sec || data_sec;
  assign fault_o = desc_fault || data_fault;

  assign rd_shake_valid_o = data_valid && (data_dst != RDST_PACK);
  assign rd_pack_valid_o = data_valid && (data_dst == RDST_PACK);
  assign rd_shake_o = data_beat;
  assign rd_pack_o = data_beat;
  assign data_ready = (data_dst == RDST_PACK) ? rd_pack_ready_i : rd_shake_ready_i;

  cel_dma_rd_track u_rd_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .req_valid_i    (rd_req_valid),
      .req_ready_o    (rd_req_ready),
      .req_addr_i     (rd_req_addr),
      .req_beats_i    (rd_req_beats),
      .beat_valid_o   (rd_beat_valid),
      .beat_data_o    (rd_beat_data),
      .beat_error_o   (rd_beat_error),
      .stray_o        (rd_stray),
      .idle_o         (rd_track_idle),
      .stall_i        (stalled),
      .hold_i         (grant_hold),
      .owed_o         (rd_owed),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // WRITE CLIENTS
  logic [1:0]                  wr_req_valid;
  logic [1:0]                  wr_req_ready;
  logic [1:0][BEAT_ADDR_W-1:0] wr_req_addr;
  logic [1:0][    BURST_W-1:0] wr_req_beats;
  logic [1:0]                  wr_req_last;
  logic [1:0]                  w_valid;
  logic [1:0]                  w_pop;
  logic [1:0][ AXI_DATA_W-1:0] w_data;
  logic [1:0][ AXI_STRB_W-1:0] w_strb;
  logic [1:0][            1:0] w_parity;
  logic                        w_empty;
  logic [1:0]                  wr_done;
  logic [1:0]                  wr_error;
  logic                        wr_stray;
  logic                        wr_data_pending;
  logic                        wr_data_idle;
  logic                        wr_track_idle;
  logic                        cpl_idle;
  logic                        data_wr_busy;
  logic                        data_wr_idle;

  cel_dma_wr_client #(
      .BUF_BEATS(CPL_BUF_BEATS),
      .MAX_BURST(CPL_BUF_BEATS)
  ) u_cpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .abort_i      (1'b0),
      .cmd_valid_i  (cpl_cmd_valid_i),
      .cmd_ready_o  (cpl_cmd_ready_o),
      .cmd_i        (cpl_cmd_i),
      .in_valid_i   (cpl_valid_i),
      .in_ready_o   (cpl_ready_o),
      .in_i         (cpl_i),
      .burst_valid_o(wr_req_valid[DESC_ID]),
      .burst_ready_i(wr_req_ready[DESC_ID]),
      .burst_addr_o (wr_req_addr[DESC_ID]),
      .burst_beats_o(wr_req_beats[DESC_ID]),
      .burst_last_o (wr_req_last[DESC_ID]),
      .w_valid_o    (w_valid[DESC_ID]),
      .w_pop_i      (w_pop[DESC_ID]),
      .w_data_o     (w_data[DESC_ID]),
      .w_strb_o     (w_strb[DESC_ID]),
      .w_parity_o   (w_parity[DESC_ID]),
      .busy_o       (),
      .idle_o       (cpl_idle)
  );

  cel_dma_wr_client #(
      .BUF_BEATS(WR_BUF_BEATS),
      .MAX_BURST(AXI_MAX_BEATS)
  ) u_data_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .abort_i      (abort_i),
      .cmd_valid_i  (wr_cmd_valid_i),
      .cmd_ready_o  (wr_cmd_ready_o),
      .cmd_i        (wr_cmd_i),
      .in_valid_i   (wr_valid_i),
      .in_ready_o   (wr_ready_o),
      .in_i         (wr_i),
      .burst_valid_o(wr_req_valid[DATA_ID]),
      .burst_ready_i(wr_req_ready[DATA_ID]),
      .burst_addr_o (wr_req_addr[DATA_ID]),
      .burst_beats_o(wr_req_beats[DATA_ID]),
      .burst_last_o (wr_req_last[DATA_ID]),
      .w_valid_o    (w_valid[DATA_ID]),
      .w_pop_i      (w_pop[DATA_ID]),
      .w_data_o     (w_data[DATA_ID]),
      .w_strb_o     (w_strb[DATA_ID]),
      .w_parity_o   (w_parity[DATA_ID]),
      .busy_o       (data_wr_busy),
      .idle_o       (data_wr_idle)
  );

  cel_dma_wr_track u_wr_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .req_valid_i    (wr_req_valid),
      .req_ready_o    (wr_req_ready),
      .req_addr_i     (wr_req_addr),
      .req_beats_i    (wr_req_beats),
      .req_last_i     (wr_req_last),
      .w_valid_i      (w_valid),
      .w_pop_o        (w_pop),
      .w_data_i       (w_data),
      .w_strb_i       (w_strb),
      .w_parity_i     (w_parity),
      .w_error_o      (w_error_o),
      .w_empty_o      (w_empty),
      .done_o         (wr_done),
      .error_o        (wr_error),
      .stray_o        (wr_stray),
      .data_pending_o (wr_data_pending),
      .data_idle_o    (wr_data_idle),
      .idle_o         (wr_track_idle),
      .stall_i        (stalled),
      .hold_i         (grant_hold),
      .owed_o         (wr_owed),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  // STRAY RESPONSES
  // A beat or response that nothing expects fails the data transfer in
  // progress. With no data transfer, or during an abort, it is reported to
  // the job queue, one cycle later.
  logic data_wr_running;
  logic wr_stray_q;
  logic bus_error_q;
  logic rd_takes_stray;
  logic wr_takes_stray;
  logic ring_takes_stray;

  assign data_wr_running = data_wr_busy || wr_data_pending;
  assign rd_takes_stray = (rd_stray && data_rd_busy) || (wr_stray && !data_wr_running && data_rd_busy);
  assign wr_takes_stray = (wr_stray && data_wr_running) || (rd_stray && !data_rd_busy && data_wr_running);
  assign ring_takes_stray = (rd_stray || wr_stray) && (abort_i || (!data_rd_busy && !data_wr_running));
  assign rd_force_error = rd_takes_stray && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_stray_q  <= 1'b0;
      bus_error_q <= 1'b0;
    end else begin
      if (abort_i || wr_done[DATA_ID]) wr_stray_q <= 1'b0;
      else if (wr_takes_stray) wr_stray_q <= 1'b1;
      bus_error_q <= ring_takes_stray;
    end
  end

  assign wr_done_o = wr_done[DATA_ID];
  assign wr_error_o = wr_error[DATA_ID] || (wr_done[DATA_ID] && (wr_stray_q || wr_takes_stray));
  assign cpl_done_o = wr_done[DESC_ID];
  assign cpl_error_o = wr_error[DESC_ID];
  assign bus_error_o = bus_error_q;

  // IDLE
  // Abandoned transfers never end, so a stall counts as idle for the
  // sequencer's abort and the engine's quiesce.
  assign wr_idle_o = (data_wr_idle && wr_data_idle) || stalled;
  assign idle_o = (desc_idle && data_rd_idle && rd_track_idle && cpl_idle && data_wr_idle &&
                   wr_track_idle) || stalled;
  assign cpl_w_idle_o = (cpl_idle && w_empty) || stalled;
  assign abandoned_o = stalled && !(rd_track_idle && wr_track_idle);

  // A read beat held for its consumer, or a write waiting for its bytes, is
  // a wait on a unit, so the sequencer's watchdog counts through it.
  assign bus_wait_o = ((data_rd_busy && !data_valid) || !wr_data_idle) && !stalled;

  // ASSERTIONS
  `CEL_ASSERT(
      AxiQuietAfterReset,
      !enable_q |-> !(m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_rready_o || m_axi_bready_o))
  `CEL_ASSERT(NoDataWhileAborted, abort_i |-> !(rd_shake_valid_o || rd_pack_valid_o))
  `CEL_ASSERT(DataReadIdsOnly, m_axi_arvalid_o |-> (m_axi_arid_o < AXI_ID_W'(2)))
  `CEL_ASSERT_HANDSHAKE(DescOutHold, desc_valid_o, desc_ready_i, desc_o, 1'b0)
  `CEL_ASSERT_HANDSHAKE(ShakeOutHold, rd_shake_valid_o, rd_shake_ready_i, rd_shake_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(PackOutHold, rd_pack_valid_o, rd_pack_ready_i, rd_pack_o, abort_i)
  `CEL_ASSERT(IdleMeansQuiet, (idle_o && !stalled) |-> !(m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o))
endmodule
