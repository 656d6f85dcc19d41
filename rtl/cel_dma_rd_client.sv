// DMA read client: burst planning against buffer credits, beat buffer and byte realignment.
module cel_dma_rd_client
  import cel_pkg::*;
#(
    parameter  int unsigned BUF_BEATS   = 128,
    parameter  int unsigned CMD_DEPTH   = 4,
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3,
    localparam int unsigned BURST_W     = $clog2(AXI_MAX_BEATS + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  logic                            abort_i,
    // marks the running command as failed
    input  logic                            force_error_i,
    // commands
    input  logic                            cmd_valid_i,
    output logic                            cmd_ready_o,
    input  dma_read_cmd_t                   cmd_i,
    // bursts towards the read tracker
    output logic                            burst_valid_o,
    input  logic                            burst_ready_i,
    output logic          [BEAT_ADDR_W-1:0] burst_addr_o,
    output logic          [    BURST_W-1:0] burst_beats_o,
    // aligned beats from the read tracker
    input  logic                            beat_valid_i,
    input  logic          [ AXI_DATA_W-1:0] beat_data_i,
    input  logic                            beat_error_i,
    // realigned byte stream
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output bs_beat_t                        out_o,
    output read_dst_e                       out_dst_o,
    output logic                            done_o,
    output logic                            error_o,
    output logic                            busy_o,
    output logic                            idle_o,
    // buffer RAM: a corrected word, and a word with a double-bit error
    output logic                            sec_o,
    output logic                            fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned BEATS_W = LEN_W - 1;
  localparam int unsigned CREDIT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned BUF_W = AXI_DATA_W + 1;
  localparam int unsigned PAGE_BEATS = 512;

  typedef struct packed {
    logic [2:0]       offset;
    logic [LEN_W-1:0] len;
    read_dst_e        dst;
  } align_cmd_t;

  typedef struct packed {
    bs_beat_t  beat;
    read_dst_e dst;
    logic      error;
  } out_entry_t;

  typedef enum logic {
    ALIGN_FIRST,
    ALIGN_HOLD
  } align_state_e;

  // BURST PLANNING
  logic                   plan_active_q;
  logic [BEAT_ADDR_W-1:0] plan_addr_q;
  logic [    BEATS_W-1:0] plan_left_q;
  logic [   CREDIT_W-1:0] reserved_q;
  logic [    BURST_W-1:0] burst_beats;
  logic [    BURST_W-1:0] burst_beats_q;  // size of the burst at plan_addr_q
  logic [    LEN_W+2-1:0] cmd_span;
  logic                   cmd_take;
  logic                   burst_take;
  logic                   buf_pop;
  logic                   align_cmd_ready;

  // Up to AXI_MAX_BEATS, within the 4 KiB page and the beats left
  function automatic logic [BURST_W-1:0] burst_of(input logic [8:0] page_offset,
                                                  input logic [BEATS_W-1:0] left);
    logic [9:0] page_left;
    logic [BURST_W-1:0] beats;
    page_left = 10'(PAGE_BEATS) - {1'b0, page_offset};
    beats = BURST_W'(AXI_MAX_BEATS);
    if (page_left < 10'(AXI_MAX_BEATS)) beats = BURST_W'(page_left);
    if (left < BEATS_W'(beats)) beats = BURST_W'(left);
    return beats;
  endfunction

  // Every burst is sized one cycle ahead into burst_beats_q, so the address
  // adder starts at a register. A new command is sized in the cycle after it
  // is taken, from plan_addr_q and plan_left_q, and its first burst waits for
  // that cycle.
  logic                   plan_sized_q;
  logic [BEAT_ADDR_W-1:0] cmd_addr;
  logic [    BEATS_W-1:0] cmd_left;
  logic [BEAT_ADDR_W-1:0] step_addr;
  logic [    BEATS_W-1:0] step_left;
  logic [    BURST_W-1:0] step_burst;

  assign burst_beats = burst_beats_q;
  assign cmd_addr = cmd_i.addr[AXI_ADDR_W-1:3];
  assign cmd_left = BEATS_W'(cmd_span >> 3);
  assign step_addr = plan_addr_q + BEAT_ADDR_W'(burst_beats);
  assign step_left = plan_left_q - BEATS_W'(burst_beats);
  assign step_burst = burst_of(step_addr[8:0], step_left);

  assign cmd_span = (LEN_W + 2)'(cmd_i.addr[2:0]) + (LEN_W + 2)'(cmd_i.len) + (LEN_W + 2)'(7);
  assign cmd_ready_o = enable_i && (abort_i || (!plan_active_q && align_cmd_ready));
  assign cmd_take = cmd_valid_i && cmd_ready_o && !abort_i;
  assign burst_valid_o = plan_active_q && plan_sized_q && !abort_i &&
      ((CREDIT_W + 1)'(BUF_BEATS) - (CREDIT_W + 1)'(reserved_q) >= (CREDIT_W + 1)'(burst_beats));
  assign burst_addr_o = plan_addr_q;
  assign burst_beats_o = burst_beats;
  assign burst_take = burst_valid_o && burst_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_active_q <= 1'b0;
      plan_addr_q   <= '0;
      plan_left_q   <= '0;
      burst_beats_q <= '0;
      plan_sized_q  <= 1'b0;
      reserved_q    <= '0;
    end else if (abort_i) begin
      plan_active_q <= 1'b0;
      reserved_q    <= '0;
    end else begin
      if (cmd_take) begin
        plan_active_q <= 1'b1;
        plan_sized_q  <= 1'b0;
        plan_addr_q   <= cmd_addr;
        plan_left_q   <= cmd_left;
      end else if (!plan_sized_q) begin
        plan_sized_q  <= 1'b1;
        burst_beats_q <= burst_of(plan_addr_q[8:0], plan_left_q);
      end else if (burst_take) begin
        plan_addr_q   <= step_addr;
        plan_left_q   <= step_left;
        burst_beats_q <= step_burst;
        if (plan_left_q == BEATS_W'(burst_beats)) plan_active_q <= 1'b0;
      end
      reserved_q <= reserved_q + (burst_take ? CREDIT_W'(burst_beats) : '0) - CREDIT_W'(buf_pop);
    end
  end

  // BEAT BUFFER
  // Past the wrapper's flop limit the buffer sits in a RAM. A word with a
  // double-bit error is delivered as a failed beat, and fault_o rises at
  // least one cycle before the done of its command, so the job ends with
  // FAULT rather than a bus error.
  localparam bit USE_RAM = (BUF_BEATS * BUF_W) > 4096;

  logic                  buf_valid;
  logic [     BUF_W-1:0] buf_data;
  logic                  buf_double;
  logic                  buf_in_ready;
  logic [  CREDIT_W-1:0] buf_level;
  logic [AXI_DATA_W-1:0] beat;
  logic                  beat_error;

  if (USE_RAM) begin : g_ram_buf
    cel_dma_rd_buf #(
        .WIDTH(BUF_W),
        .DEPTH(BUF_BEATS)
    ) u_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (abort_i),
        .in_valid_i  (beat_valid_i && !abort_i),
        .in_ready_o  (buf_in_ready),
        .in_data_i   ({beat_error_i, beat_data_i}),
        .out_valid_o (buf_valid),
        .out_ready_i (buf_pop),
        .out_data_o  (buf_data),
        .out_double_o(buf_double),
        .sec_o       (sec_o),
        .ded_o       (fault_o),
        .level_o     (buf_level)
    );
  end else begin : g_flop_buf
    cel_fifo #(
        .WIDTH(BUF_W),
        .DEPTH(BUF_BEATS)
    ) u_buf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (abort_i),
        .in_valid_i (beat_valid_i && !abort_i),
        .in_ready_o (buf_in_ready),
        .in_data_i  ({beat_error_i, beat_data_i}),
        .out_valid_o(buf_valid),
        .out_ready_i(buf_pop),
        .out_data_o (buf_data),
        .level_o    (buf_level)
    );

    assign buf_double = 1'b0;
    assign sec_o = 1'b0;
    assign fault_o = 1'b0;
  end

  assign beat = buf_data[AXI_DATA_W-1:0];
  assign beat_error = buf_data[AXI_DATA_W] || buf_double;

  // REALIGNMENT
  logic                            align_cmd_valid;
  align_cmd_t                      align_cmd;
  align_cmd_t                      align_cmd_in;
  logic                            align_cmd_pop;
  align_state_e                    state_q;
  logic         [  AXI_DATA_W-1:0] hold_q;
  logic                            hold_error_q;
  logic         [       LEN_W-1:0] left_q;
  logic                            sticky_q;
  logic         [       LEN_W-1:0] left;
  logic         [             3:0] hold_bytes;
  logic                            single;
  logic                            hold_only;
  logic                            produce;
  logic                            out_room;
  logic                            push;
  logic                            in_error;
  logic                            low_error;
  logic                            high_error;
  logic         [2*AXI_DATA_W-1:0] window;
  logic         [  AXI_DATA_W-1:0] shifted;
  logic         [  AXI_DATA_W-1:0] kill_mask;
  logic         [             7:0] low_lanes;
  logic                            last;
  out_entry_t                      out_in;
  out_entry_t                      out_head;
  logic         [             1:0] out_level;

  assign align_cmd_in = '{offset: cmd_i.addr[2:0], len: cmd_i.len, dst: cmd_i.dst};

  cel_fifo #(
      .WIDTH($bits(align_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_align_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_take),
      .in_ready_o (align_cmd_ready),
      .in_data_i  (align_cmd_in),
      .out_valid_o(align_cmd_valid),
      .out_ready_i(align_cmd_pop),
      .out_data_o (align_cmd),
      .level_o    ()
  );

  assign left = (state_q == ALIGN_FIRST) ? align_cmd.len : left_q;
  assign hold_bytes = 4'd8 - {1'b0, align_cmd.offset};
  assign single = (state_q == ALIGN_FIRST) && (left <= LEN_W'(hold_bytes));
  assign hold_only = (state_q == ALIGN_HOLD) && (left <= LEN_W'(hold_bytes));
  assign last = single || hold_only || (left <= LEN_W'(8));

  // A first beat that does not finish the command only fills the hold
  // register, so it moves without room at the output.
  always_comb begin
    produce = 1'b0;
    buf_pop = 1'b0;
    if (align_cmd_valid && !abort_i) begin
      if (state_q == ALIGN_FIRST) begin
        produce = buf_valid && single;
        buf_pop = buf_valid && (!single || out_room);
      end else begin
        produce = hold_only || buf_valid;
        buf_pop = !hold_only && buf_valid && out_room;
      end
    end
  end

  assign push = produce && out_room;
  assign in_error = beat_error || sticky_q;

  assign window = (state_q == ALIGN_FIRST) ? {beat, beat} : {beat, hold_q};
  assign shifted = AXI_DATA_W'(window >> {align_cmd.offset, 3'b000});
  assign low_lanes = 8'hFF >> align_cmd.offset;
  assign low_error = (state_q == ALIGN_FIRST) ? in_error : hold_error_q;
  assign high_error = in_error;

  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      kill_mask[8*b+:8] = (low_lanes[b] ? low_error : high_error) ? 8'hFF : 8'h00;
    end
  end

  always_comb begin
    out_in = '0;
    out_in.beat.data = shifted & ~kill_mask;
    out_in.beat.nbytes = last ? left[3:0] : 4'd8;
    out_in.beat.last = last;
    out_in.dst = align_cmd.dst;
    out_in.error = last && (sticky_q || (buf_pop && beat_error) || force_error_i);
  end

  assign align_cmd_pop = push && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ALIGN_FIRST;
      hold_q       <= '0;
      hold_error_q <= 1'b0;
      left_q       <= '0;
      sticky_q     <= 1'b0;
    end else if (abort_i) begin
      state_q      <= ALIGN_FIRST;
      hold_error_q <= 1'b0;
      sticky_q     <= 1'b0;
    end else begin
      if (buf_pop) begin
        hold_q       <= beat;
        hold_error_q <= in_error;
      end
      if (push && last) begin
        state_q  <= ALIGN_FIRST;
        sticky_q <= 1'b0;
      end else begin
        if (buf_pop && state_q == ALIGN_FIRST) begin
          state_q <= ALIGN_HOLD;
          left_q  <= align_cmd.len;
        end
        if (push) left_q <= left - LEN_W'(8);
        if ((buf_pop && beat_error) || (force_error_i && align_cmd_valid)) sticky_q <= 1'b1;
      end
    end
  end

  // OUTPUT STAGE
  logic out_head_valid;

  cel_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (push),
      .in_ready_o (out_room),
      .in_data_i  (out_in),
      .out_valid_o(out_head_valid),
      .out_ready_i(out_ready_i && !abort_i),
      .out_data_o (out_head),
      .level_o    (out_level)
  );

  assign out_valid_o = out_head_valid && !abort_i;
  assign out_o = out_head.beat;
  assign out_dst_o = out_head.dst;
  assign done_o = out_valid_o && out_ready_i && out_head.beat.last;
  assign error_o = done_o && out_head.error;
  assign busy_o = align_cmd_valid;
  assign idle_o = !plan_active_q && !align_cmd_valid && (out_level == '0) && (reserved_q == '0);

  // ASSERTIONS
  `CEL_ASSERT(RdCmdLenNonZero, cmd_take |-> (cmd_i.len != '0))
  `CEL_ASSERT(RdBufNoOverflow, (beat_valid_i && !abort_i) |-> buf_in_ready)
  `CEL_ASSERT(RdCreditsCoverBuffer, CREDIT_W'(buf_level) <= reserved_q)
  `CEL_ASSERT(RdCreditRange, reserved_q <= CREDIT_W'(BUF_BEATS))
  `CEL_ASSERT(RdBurstRange,
              burst_valid_o |-> (burst_beats != '0 && burst_beats <= BURST_W'(AXI_MAX_BEATS)))
  `CEL_ASSERT_HANDSHAKE(RdOutHold, out_valid_o, out_ready_i, out_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(RdBurstHold, burst_valid_o, burst_ready_i, {burst_addr_o, burst_beats_o},
                        abort_i)
endmodule
