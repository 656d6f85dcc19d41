// chall1 memory: t elements of F_p*, two to a SECDED word.
module cel_arith_chall1
  import cel_pkg::*;
  import cel_arith_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic  [          T_W-1:0] t_i,
    // zero sweep after reset and the AR_CLEAR sweep
    input  logic                      sweep_i,
    input  logic  [CHALL1_ADDR_W-1:0] sweep_addr_i,
    input  logic                      clear_i,
    input  logic  [CHALL1_ADDR_W-1:0] clear_addr_i,
    // AR_CHALL1_LOAD: elements taken from the F_p stream, one or two a cycle
    input  logic                      start_i,
    input  logic                      load_i,
    input  logic  [        EPB_W-1:0] avail_i,
    input  elem_t [              1:0] elem_i,
    output logic  [        EPB_W-1:0] take_o,
    output logic                      load_end_o,
    // chall1[round]: read, captured two cycles later, checked one cycle after that
    input  logic                      read_i,
    input  logic  [      ROUND_W-1:0] round_i,
    input  logic                      capture_i,
    input  logic                      check_i,
    output elem_t                     chal_o,
    output logic                      single_o,
    output logic                      double_o
);
  `include "cel_assert.svh"

  logic we, we_q;
  logic [CHALL1_ADDR_W-1:0] waddr, waddr_q;
  logic [CHALL1_DATA_W-1:0] wdata, wdata_q;
  logic [CHALL1_CHECK_W-1:0] check;
  logic [CHALL1_WORD_W-1:0] rword, rword_q;
  logic [CHALL1_DATA_W-1:0] rdata;
  logic single, double;
  logic [T_W-1:0] count_q;
  logic pending_q;
  elem_t low_q;
  elem_t chal_q;
  logic check_q;
  logic [EPB_W-1:0] take;

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  cel_secded_enc #(
      .DATA_W(CHALL1_DATA_W)
  ) u_enc (
      .data_i (wdata_q),
      .check_o(check)
  );

  cel_ram_2p #(
      .WIDTH(CHALL1_WORD_W),
      .DEPTH(CHALL1_DEPTH)
  ) u_ram (
      .clk_i(clk_i),
      .we_i(sweep_i || clear_i || we_q),
      .waddr_i(sweep_i ? sweep_addr_i : clear_i ? clear_addr_i : waddr_q),
      .wdata_i((sweep_i || clear_i) ? '0 : {check, wdata_q}),
      .re_i(read_i),
      .raddr_i(CHALL1_ADDR_W'(round_i >> 1)),
      .rdata_o(rword)
  );

  cel_secded_dec #(
      .DATA_W(CHALL1_DATA_W)
  ) u_dec (
      .data_i  (rword_q[CHALL1_DATA_W-1:0]),
      .check_i (rword_q[CHALL1_WORD_W-1:CHALL1_DATA_W]),
      .data_o  (rdata),
      .single_o(single),
      .double_o(double)
  );

  // ---------------------------------------------------------------------------
  // LOAD: pairs of elements, the odd one held until its partner arrives
  // ---------------------------------------------------------------------------
  always_comb begin
    take = '0;
    if (load_i) begin
      if (pending_q) begin
        take = (avail_i != '0) ? EPB_W'(1) : '0;
      end else if ((avail_i >= EPB_W'(2)) && (count_q + T_W'(2) <= t_i)) begin
        take = EPB_W'(2);
      end else if (avail_i != '0) begin
        take = EPB_W'(1);
      end
    end

    we = 1'b0;
    waddr = CHALL1_ADDR_W'(count_q >> 1);
    wdata = '0;
    if (take != '0) begin
      if (pending_q) begin
        we = 1'b1;
        wdata = {elem_i[0], low_q};
      end else if (take == EPB_W'(2)) begin
        we = 1'b1;
        wdata = {elem_i[1], elem_i[0]};
      end else if (count_q + 1'b1 == t_i) begin
        we = 1'b1;
        wdata = {ELEM_W'(0), elem_i[0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
      count_q <= '0;
      pending_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      we_q <= we;
      check_q <= check_i;
      if (start_i) begin
        count_q   <= '0;
        pending_q <= 1'b0;
      end else if (load_i) begin
        count_q <= count_q + T_W'(take);
        if (take != '0) pending_q <= !we;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!pending_q) low_q <= elem_i[0];
    if (we) begin
      waddr_q <= waddr;
      wdata_q <= wdata;
    end
    rword_q <= rword;
    if (capture_i) chal_q <= round_i[0] ? rdata[CHALL1_DATA_W-1:ELEM_W] : rdata[ELEM_W-1:0];
  end

  assign take_o = take;
  assign load_end_o = we && (count_q + T_W'(take) == t_i);
  assign chal_o = chal_q;
  assign single_o = check_q && single;
  assign double_o = check_q && double;

  `CEL_ASSERT(Chall1TakeAvail, take <= avail_i)
  `CEL_ASSERT(Chall1NoWriteInSweep, we_q |-> !sweep_i && !clear_i)
endmodule
