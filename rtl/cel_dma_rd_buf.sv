// DMA read beat buffer in a two-port RAM with SECDED and a small prefetch queue.
module cel_dma_rd_buf #(
    parameter  int unsigned WIDTH   = 65,
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    // the head word had a double-bit error in the RAM
    output logic               out_double_o,
    // a word left the RAM with one bit corrected, or with two bits wrong
    output logic               sec_o,
    output logic               ded_o,
    output logic [LEVEL_W-1:0] level_o
);
  `include "cel_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CHECK_W = cel_secded_pkg::hamming_bits(WIDTH) + 1;
  localparam int unsigned CODE_W = WIDTH + CHECK_W;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PF_LEVEL_W = $clog2(PREFETCH + 1);

  // RAM PART
  logic [    ADDR_W-1:0] wr_ptr_q;
  logic [    ADDR_W-1:0] rd_ptr_q;
  logic [   LEVEL_W-1:0] ram_count_q;
  logic                  pending_q;
  logic [PF_LEVEL_W-1:0] pf_level;
  logic                  pf_room;
  logic                  push;
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;
  logic [   CHECK_W-1:0] check;
  logic [    CODE_W-1:0] ram_rdata;

  assign push = in_valid_i && in_ready_o && !clear_i;

  // A beat goes straight to the prefetch queue when nothing older is in the
  // RAM or on its way out of it, so a short read pays no RAM latency.
  assign bypass = push && (ram_count_q == '0) && !pending_q && pf_room;
  assign ram_write = push && !bypass;

  // Reads are issued against the registered queue level so the RAM address
  // does not wait on the consumer. The prefetch entries keep one beat per
  // cycle with the read in flight.
  assign ram_read = !clear_i && (ram_count_q != '0) &&
      ((PF_LEVEL_W + 1)'(pf_level) + (PF_LEVEL_W + 1)'(pending_q) < (PF_LEVEL_W + 1)'(PREFETCH));

  cel_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data_i (in_data_i),
      .check_o(check)
  );

  cel_ram_2p #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i({check, in_data_i}),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      pending_q   <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      pending_q   <= 1'b0;
    end else begin
      if (ram_write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + LEVEL_W'(ram_write) - LEVEL_W'(ram_read);
      pending_q   <= ram_read;
    end
  end

  // DECODE
  logic [WIDTH-1:0] ram_data;
  logic             ram_single;
  logic             ram_double;
  logic             sec_q;
  logic             ded_q;

  cel_secded_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .data_i  (ram_rdata[WIDTH-1:0]),
      .check_i (ram_rdata[CODE_W-1:WIDTH]),
      .data_o  (ram_data),
      .single_o(ram_single),
      .double_o(ram_double)
  );

  // ERROR REPORTS
  // A word is reported once, as it leaves the RAM. A read still in flight
  // when the buffer clears is dropped unreported, like its data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q <= 1'b0;
      ded_q <= 1'b0;
    end else begin
      sec_q <= pending_q && !clear_i && ram_single;
      ded_q <= pending_q && !clear_i && ram_double;
    end
  end

  assign sec_o = sec_q;
  assign ded_o = ded_q;

  // PREFETCH QUEUE
  logic             pf_push;
  logic [WIDTH-1:0] pf_in;
  logic             pf_in_double;

  assign pf_push = (pending_q || bypass) && !clear_i;
  assign pf_in = pending_q ? ram_data : in_data_i;
  assign pf_in_double = pending_q && ram_double;

  cel_fifo #(
      .WIDTH(WIDTH + 1),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (pf_push),
      .in_ready_o (pf_room),
      .in_data_i  ({pf_in_double, pf_in}),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o ({out_double_o, out_data_o}),
      .level_o    (pf_level)
  );

  // LEVEL
  assign level_o = ram_count_q + LEVEL_W'(pending_q) + LEVEL_W'(pf_level);
  assign in_ready_o = (level_o < LEVEL_W'(DEPTH));

  // ASSERTIONS
  `CEL_ASSERT(RdBufPrefetchRoom, pf_push |-> pf_room)
  `CEL_ASSERT(RdBufBypassInOrder, bypass |-> !pending_q)
  `CEL_ASSERT(RdBufReadWritten, ram_read |-> (ram_count_q != '0))
  `CEL_ASSERT(RdBufNoOverrun, ram_write |-> (ram_count_q < LEVEL_W'(DEPTH)))
  `CEL_ASSERT(RdBufLevelRange, level_o <= LEVEL_W'(DEPTH))
  `CEL_ASSERT(RdBufErrorsExclusive, !(sec_o && ded_o))
  `CEL_ASSERT_HANDSHAKE(RdBufOutHold, out_valid_o, out_ready_i, {out_double_o, out_data_o}, clear_i)
endmodule
