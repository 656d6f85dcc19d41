// DMA write client: byte packing with strobes, beat buffer and store-and-forward burst planning.
module cel_dma_wr_client
  import cel_pkg::*;
#(
    parameter  int unsigned BUF_BEATS   = 32,
    parameter  int unsigned MAX_BURST   = AXI_MAX_BEATS,
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3,
    localparam int unsigned BURST_W     = $clog2(AXI_MAX_BEATS + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             enable_i,
    input  logic                             abort_i,
    // commands
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  dma_write_cmd_t                   cmd_i,
    // byte stream
    input  logic                             in_valid_i,
    output logic                             in_ready_o,
    input  bs_beat_t                         in_i,
    // bursts towards the write tracker, issued once all their beats are buffered
    output logic                             burst_valid_o,
    input  logic                             burst_ready_i,
    output logic           [BEAT_ADDR_W-1:0] burst_addr_o,
    output logic           [    BURST_W-1:0] burst_beats_o,
    output logic                             burst_last_o,
    // beats of issued bursts
    output logic                             w_valid_o,
    input  logic                             w_pop_i,
    output logic           [ AXI_DATA_W-1:0] w_data_o,
    output logic           [ AXI_STRB_W-1:0] w_strb_o,
    // parity of w_data_o and of w_strb_o, formed with the beat
    output logic           [            1:0] w_parity_o,
    output logic                             busy_o,
    output logic                             idle_o
);
  `include "cel_assert.svh"

  localparam int unsigned BEATS_W = LEN_W - 1;
  localparam int unsigned LEVEL_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned BUF_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned PAGE_BEATS = 512;

  // BURST PLANNING
  logic                   plan_active_q;
  logic [BEAT_ADDR_W-1:0] plan_addr_q;
  logic [    BEATS_W-1:0] plan_left_q;
  logic [    LEVEL_W-1:0] claimed_q;
  logic [    LEVEL_W-1:0] discard_q;
  logic [    LEVEL_W-1:0] zero_q;
  logic [    LEVEL_W-1:0] buf_level;
  logic [    BURST_W-1:0] burst_beats;
  logic [    BURST_W-1:0] burst_beats_q;  // size of the burst at plan_addr_q
  logic                   plan_sized_q;
  logic [            1:0] cmd_extra;
  logic [            1:0] plan_extra_q;  // beats of the partial ends, added when sized
  logic [    BEATS_W-1:0] plan_left;
  logic                   pack_cmd_ready;
  logic                   cmd_take;
  logic                   burst_take;
  logic                   buf_pop;
  logic                   buf_valid;
  logic                   drain;

  // Up to MAX_BURST, within the 4 KiB page and the beats left
  function automatic logic [BURST_W-1:0] burst_of(input logic [8:0] page_offset,
                                                  input logic [BEATS_W-1:0] left);
    logic [9:0] page_left;
    logic [BURST_W-1:0] beats;
    page_left = 10'(PAGE_BEATS) - {1'b0, page_offset};
    beats = BURST_W'(MAX_BURST);
    if (page_left < 10'(MAX_BURST)) beats = BURST_W'(page_left);
    if (left < BEATS_W'(beats)) beats = BURST_W'(left);
    return beats;
  endfunction

  // As in the read client, every burst is sized one cycle ahead, and a new
  // command is sized in the cycle after it is taken.
  logic [BEAT_ADDR_W-1:0] step_addr;
  logic [    BEATS_W-1:0] step_left;

  assign burst_beats = burst_beats_q;
  assign step_addr = plan_addr_q + BEAT_ADDR_W'(burst_beats);
  assign step_left = plan_left_q - BEATS_W'(burst_beats);

  // The span in beats is split into the whole beats of the length and the
  // beats that its low bits and the offset add, to keep the wide add off the
  // command port.
  assign cmd_extra = 2'(({2'b00, cmd_i.addr[2:0]} + {2'b00, cmd_i.len[2:0]} + 5'd7) >> 3);
  assign plan_left = plan_left_q + BEATS_W'(plan_extra_q);
  assign cmd_ready_o = enable_i && (abort_i || (!plan_active_q && pack_cmd_ready));
  assign cmd_take = cmd_valid_i && cmd_ready_o && !abort_i;
  assign burst_valid_o = plan_active_q && plan_sized_q && !abort_i && (discard_q == '0) &&
      (buf_level - claimed_q >= LEVEL_W'(burst_beats));
  assign burst_addr_o = plan_addr_q;
  assign burst_beats_o = burst_beats;
  assign burst_last_o = (plan_left_q == BEATS_W'(burst_beats));
  assign burst_take = burst_valid_o && burst_ready_i;

  // An abort sends the beats of bursts already issued with zero strobes and
  // drops the beats behind them once those have left. No new burst is
  // claimed until then, because claims take beats from the head.
  assign drain = buf_valid && (claimed_q == '0) && (discard_q != '0);
  assign buf_pop = w_pop_i || drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_active_q <= 1'b0;
      plan_addr_q   <= '0;
      plan_left_q   <= '0;
      burst_beats_q <= '0;
      plan_sized_q  <= 1'b0;
      plan_extra_q  <= '0;
      claimed_q     <= '0;
      discard_q     <= '0;
      zero_q        <= '0;
    end else begin
      if (abort_i) begin
        plan_active_q <= 1'b0;
      end else if (cmd_take) begin
        plan_active_q <= 1'b1;
        plan_sized_q  <= 1'b0;
        plan_addr_q   <= cmd_i.addr[AXI_ADDR_W-1:3];
        plan_left_q   <= BEATS_W'(cmd_i.len >> 3);
        plan_extra_q  <= cmd_extra;
      end else if (!plan_sized_q) begin
        plan_sized_q  <= 1'b1;
        plan_left_q   <= plan_left;
        burst_beats_q <= burst_of(plan_addr_q[8:0], plan_left);
      end else if (burst_take) begin
        plan_addr_q   <= step_addr;
        plan_left_q   <= step_left;
        burst_beats_q <= burst_of(step_addr[8:0], step_left);
        if (burst_last_o) plan_active_q <= 1'b0;
      end
      claimed_q <= claimed_q + (burst_take ? LEVEL_W'(burst_beats) : '0) - LEVEL_W'(w_pop_i);
      if (abort_i) begin
        zero_q    <= claimed_q - LEVEL_W'(w_pop_i);
        discard_q <= buf_level - claimed_q - LEVEL_W'(drain);
      end else begin
        if (w_pop_i && zero_q != '0) zero_q <= zero_q - 1'b1;
        if (drain) discard_q <= discard_q - 1'b1;
      end
    end
  end

  // PACKING
  logic                        pack_cmd_valid;
  logic     [             2:0] pack_offset;
  logic                        pack_cmd_pop;
  logic                        fresh_q;
  logic     [             2:0] pos_q;
  logic     [  AXI_DATA_W-1:0] pend_q;
  logic     [  AXI_STRB_W-1:0] pend_strb_q;
  logic                        flush_q;
  logic     [             2:0] pos;
  logic     [             4:0] fill;
  logic     [2*AXI_DATA_W-1:0] spread;
  logic     [2*AXI_STRB_W-1:0] spread_strb;
  logic     [  AXI_STRB_W-1:0] in_strb;
  logic                        buf_room;
  logic                        take;
  logic                        emit;
  logic                        buf_push;
  logic     [       BUF_W-1:0] buf_in;
  logic     [       BUF_W-1:0] buf_out;
  logic     [             1:0] buf_in_parity;
  logic     [             1:0] buf_out_parity;

  logic                        pack_zero;
  logic     [       LEN_W-1:0] pack_len;
  logic                        zero_started_q;
  logic     [       LEN_W-1:0] zero_left_q;
  bs_beat_t                    zero_beat;
  bs_beat_t                    in_beat;
  logic                        in_beat_valid;
  logic                        take_ready;

  cel_fifo #(
      .WIDTH(4 + LEN_W),
      .DEPTH(2)
  ) u_pack_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_take),
      .in_ready_o (pack_cmd_ready),
      .in_data_i  ({cmd_i.zero, cmd_i.len, cmd_i.addr[2:0]}),
      .out_valid_o(pack_cmd_valid),
      .out_ready_i(pack_cmd_pop),
      .out_data_o ({pack_zero, pack_len, pack_offset}),
      .level_o    ()
  );

  // ZERO FILL
  logic [LEN_W-1:0] zero_left;
  logic [LEN_W-1:0] zero_left_d;
  logic             zero_take;

  always_comb begin
    zero_left = zero_started_q ? zero_left_q : pack_len;
    zero_beat = '0;
    zero_beat.nbytes = (zero_left >= LEN_W'(8)) ? 4'd8 : 4'(zero_left);
    zero_beat.last = (zero_left <= LEN_W'(8));
  end

  // Counted from the zero beat alone and not the shared beat mux, so the byte
  // stream ports stay off the counter's path.
  assign zero_left_d = zero_left - LEN_W'(zero_beat.nbytes);
  assign zero_take = pack_zero && take_ready && !abort_i;

  assign in_beat = pack_zero ? zero_beat : in_i;
  assign in_beat_valid = pack_zero ? 1'b1 : in_valid_i;

  assign pos = fresh_q ? pack_offset : pos_q;
  assign fill = {2'b00, pos} + {1'b0, in_beat.nbytes};
  assign in_strb = AXI_STRB_W'((16'h00FF << in_beat.nbytes) >> 8);
  assign spread = {{AXI_DATA_W{1'b0}}, in_beat.data} << {pos, 3'b000};
  assign spread_strb = {{AXI_STRB_W{1'b0}}, in_strb} << pos;

  assign take_ready = enable_i && pack_cmd_valid && !flush_q && buf_room;
  assign in_ready_o = abort_i || (take_ready && !pack_zero);
  assign take = in_beat_valid && take_ready && !abort_i;
  assign emit = take && (fill >= 5'd8 || in_beat.last);
  assign buf_push = ((flush_q && buf_room) || emit) && !abort_i;
  assign pack_cmd_pop = ((flush_q && buf_room) || (take && in_beat.last && fill <= 5'd8)) &&
      !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_started_q <= 1'b0;
    end else if (abort_i || pack_cmd_pop) begin
      zero_started_q <= 1'b0;
    end else if (zero_take) begin
      zero_started_q <= 1'b1;
    end
  end

  // the count is dead once zero_started_q clears
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_left_q <= '0;
    end else if (zero_take) begin
      zero_left_q <= zero_left_d;
    end
  end

  always_comb begin
    if (flush_q) begin
      buf_in = {pend_strb_q, pend_q};
    end else begin
      buf_in = {pend_strb_q | spread_strb[AXI_STRB_W-1:0], pend_q | spread[AXI_DATA_W-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q     <= 1'b1;
      pos_q       <= '0;
      pend_q      <= '0;
      pend_strb_q <= '0;
      flush_q     <= 1'b0;
    end else if (abort_i || pack_cmd_pop) begin
      fresh_q     <= 1'b1;
      pend_q      <= '0;
      pend_strb_q <= '0;
      flush_q     <= 1'b0;
    end else if (take) begin
      fresh_q <= 1'b0;
      pos_q   <= fill[2:0];
      if (emit) begin
        pend_q      <= spread[2*AXI_DATA_W-1:AXI_DATA_W];
        pend_strb_q <= spread_strb[2*AXI_STRB_W-1:AXI_STRB_W];
        flush_q     <= in_beat.last;
      end else begin
        pend_q      <= buf_in[AXI_DATA_W-1:0];
        pend_strb_q <= buf_in[BUF_W-1:AXI_DATA_W];
      end
    end
  end

  // BEAT BUFFER
  // Each beat carries the parity of its data and of its strobes from here to
  // the W slice, where it is checked before the beat is offered.
  assign buf_in_parity = {^buf_in[BUF_W-1:AXI_DATA_W], ^buf_in[AXI_DATA_W-1:0]};

  cel_fifo #(
      .WIDTH(BUF_W + 2),
      .DEPTH(BUF_BEATS)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (buf_push),
      .in_ready_o (buf_room),
      .in_data_i  ({buf_in_parity, buf_in}),
      .out_valid_o(buf_valid),
      .out_ready_i(buf_pop),
      .out_data_o ({buf_out_parity, buf_out}),
      .level_o    (buf_level)
  );

  assign w_valid_o = buf_valid && (claimed_q != '0);
  // A beat taken in the abort cycle itself is already zeroed, since zero_q
  // counts from the next cycle.
  assign w_data_o = (zero_q != '0 || abort_i) ? '0 : buf_out[AXI_DATA_W-1:0];
  assign w_strb_o = (zero_q != '0 || abort_i) ? '0 : buf_out[BUF_W-1:AXI_DATA_W];
  assign w_parity_o = (zero_q != '0 || abort_i) ? '0 : buf_out_parity;
  assign busy_o = plan_active_q || pack_cmd_valid;
  assign idle_o = !busy_o && (buf_level == '0);

  // ASSERTIONS
  `CEL_ASSERT(WrCmdLenNonZero, cmd_take |-> (cmd_i.len != '0))
  `CEL_ASSERT(WrBeatBytes, take |-> (in_beat.nbytes != '0 && in_beat.nbytes <= 4'd8))
  `CEL_ASSERT(WrFullBeats, (take && !in_beat.last) |-> (in_beat.nbytes == 4'd8))
  `CEL_ASSERT(WrZeroTake, zero_take == (take && pack_zero))
  `CEL_ASSERT(WrZeroTakesNothing, (in_valid_i && in_ready_o && !abort_i) |-> !pack_zero)
  `CEL_ASSERT(WrPopClaimed, w_pop_i |-> w_valid_o)
  `CEL_ASSERT(WrAbortZeroStrobes, (abort_i && w_pop_i) |-> (w_strb_o == '0))
  `CEL_ASSERT(WrClaimRange, (claimed_q + discard_q) <= buf_level)
  `CEL_ASSERT(WrBurstRange,
              burst_valid_o |-> (burst_beats != '0 && burst_beats <= BURST_W'(MAX_BURST)))
  `CEL_ASSERT(WrBurstFits, MAX_BURST <= BUF_BEATS)
  `CEL_ASSERT_HANDSHAKE(WrBurstHold, burst_valid_o, burst_ready_i, {burst_addr_o, burst_beats_o,
                                                                    burst_last_o}, abort_i)
endmodule
