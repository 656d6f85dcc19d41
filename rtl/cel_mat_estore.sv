// e' store: every round's e' as F_z exponents, four to a word with a written flag.
module cel_mat_estore
  import cel_pkg::*;
  import cel_arith_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     kill_i,
    input  logic     [      N_W-1:0] count_i,
    // sweep after reset and on clear
    input  logic                     clear_i,
    output logic                     sweep_busy_o,
    // one vector: its round and direction
    input  logic                     start_i,
    input  logic                     start_read_i,
    input  logic     [  ROUND_W-1:0] round_i,
    input  logic                     round_parity_i,
    // elements to store, in order and never across a word boundary
    input  logic                     wr_valid_i,
    input  logic     [    EPB_W-1:0] wr_count_i,
    input  elem_t    [EST_ELEMS-1:0] wr_elem_i,
    // stored elements, one word per beat
    output logic                     rd_valid_o,
    input  logic                     rd_ready_i,
    output es_beat_t                 rd_o,
    output logic                     busy_o,
    output logic                     sec_o,
    output logic                     fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned SEL_W = EST_ADDR_W - EST_LOCAL_W;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_W = EST_DATA_W + EPB_W + 1;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [EST_CHECK_W-1:0] check;  // overall parity, then Hamming bits
    logic [EST_ADDR_W-1:0] addr;  // where the word was written
    logic flag;
    logic [EST_DATA_W-1:0] data;
  } word_t;

  // ---------------------------------------------------------------------------
  // SWEEP
  // ---------------------------------------------------------------------------
  logic [EST_LOCAL_W:0] sweep_q;
  logic sweep_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      sweep_busy_q <= 1'b1;
    end else if (sweep_busy_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == (EST_LOCAL_W + 1)'(EST_MACRO_DEPTH - 1)) sweep_busy_q <= 1'b0;
    end else if (clear_i) begin
      sweep_q <= '0;
      sweep_busy_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE COLLECTOR
  // ---------------------------------------------------------------------------
  logic [N_W-1:0] pos_q;
  logic [ROUND_W-1:0] round_q;
  logic [ROUND_W-1:0] round_d;
  logic round_error;
  logic start_error;
  logic reading_q;
  elem_t [EST_ELEMS-1:0] collect_q, collect_d;
  logic word_full;
  logic wr_go_q;
  logic [EST_ADDR_W-1:0] wr_addr_q;
  logic [EST_DATA_W-1:0] wr_data_q;
  logic [N_W-1:0] words;

  assign words = (count_i + N_W'(EST_ELEMS - 1)) >> $clog2(EST_ELEMS);

  always_comb begin
    logic [1:0] lane;
    lane = pos_q[1:0];
    collect_d = collect_q;
    for (int unsigned i = 0; i < EST_ELEMS; i++) begin
      for (int unsigned j = 0; j < EST_ELEMS; j++) begin
        if ((j < 32'(wr_count_i)) && (i == 32'(lane) + j)) collect_d[i] = wr_elem_i[j];
      end
    end
    word_full = wr_valid_i && ((32'(lane) + 32'(wr_count_i) == EST_ELEMS) ||
                               (pos_q + N_W'(wr_count_i) == count_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      round_q <= '0;
      reading_q <= 1'b0;
      wr_go_q <= 1'b0;
    end else begin
      wr_go_q <= word_full && !kill_i;
      round_q <= round_d;
      if (start_i) begin
        pos_q <= '0;
        reading_q <= start_read_i;
      end else if (wr_valid_i) begin
        pos_q <= pos_q + N_W'(wr_count_i);
      end
      if (kill_i) begin
        pos_q <= '0;
        reading_q <= 1'b0;
      end
    end
  end

  assign round_d = start_i ? round_i : round_q;

  // The round arrives with the parity taken where the command was still checked,
  // so a round changed in cel_arith's command register is caught as it starts.
  assign start_error = start_i && ((^round_i) != round_parity_i);

  // VECTOR IN USE
  // The round register and the read word index hold data from a vector's start until its
  // last word is written or its last read is issued, and their parity is compared only then.
  // An upset between vectors is overwritten by the next start and is no fault. The flag that
  // enables the compare is held as a complementary pair, checked in every cycle.
  logic [N_W-1:0] rd_word_q;
  logic rd_issue;
  logic use_q, use_n_q, use_d;
  logic use_error;
  logic vector_end;

  assign vector_end = (word_full && (pos_q + N_W'(wr_count_i) == count_i)) ||
      (rd_issue && (rd_word_q + 1'b1 == words));

  always_comb begin
    use_d = use_q;
    if (start_i) use_d = 1'b1;
    else if (vector_end) use_d = 1'b0;
    if (kill_i) use_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q   <= 1'b0;
      use_n_q <= 1'b1;
    end else begin
      use_q   <= use_d;
      use_n_q <= !use_d;
    end
  end

  assign use_error = (use_q == use_n_q);

  // The round register gives both the macro address and the address stored
  // with each word, so an upset in it would read or write another round's
  // words with matching addresses.
  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (ROUND_W),
      .GROUP_W(ROUND_W)
  ) u_round_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (round_d),
      .q_i    (round_q),
      .check_i(use_q),
      .error_o(round_error)
  );

  always_ff @(posedge clk_i) begin
    if (start_i || word_full) collect_q <= '0;
    else if (wr_valid_i) collect_q <= collect_d;
    if (word_full) begin
      wr_addr_q <= {round_q, pos_q[EST_WORD_IDX_W+1:2]};
      wr_data_q <= collect_d;
    end
  end

  // The written address is stored with the word and compared with the read
  // address after correction, so a word read at any other address is a fault.
  function automatic word_t encode(input logic [EST_CHECK_W-1:0] check,
                                   input logic [EST_ADDR_W-1:0] addr, input logic flag,
                                   input logic [EST_DATA_W-1:0] data);
    word_t word;
    word.check = check;
    word.addr  = addr;
    word.flag  = flag;
    word.data  = data;
    return word;
  endfunction

  logic [EST_CHECK_W-1:0] wr_check;
  word_t wr_word;

  cel_secded_enc #(
      .DATA_W(EST_CODE_W)
  ) u_enc (
      .data_i ({wr_addr_q, 1'b1, wr_data_q}),
      .check_o(wr_check)
  );

  assign wr_word = encode(wr_check, wr_addr_q, 1'b1, wr_data_q);

  // ---------------------------------------------------------------------------
  // READ ISSUE
  // ---------------------------------------------------------------------------
  logic [N_W-1:0] rd_word_d;
  logic rd_word_error;
  logic rd_active_q;
  logic [1:0] rd_stage_q;
  logic [1:0][EST_ADDR_W-1:0] rd_addr_q;
  (* keep *)
  logic [1:0][N_W-1:0] rd_index_q;
  logic [LEVEL_W-1:0] fifo_level;
  logic fifo_push, fifo_ready;
  logic [FIFO_W-1:0] fifo_wdata, fifo_rdata;
  logic [EST_ADDR_W-1:0] rd_addr;

  assign rd_addr = {round_q, EST_WORD_IDX_W'(rd_word_q)};
  assign rd_issue = rd_active_q && !sweep_busy_q && !kill_i && (rd_word_q < words) &&
      (32'(fifo_level) + 32'(rd_stage_q[0]) + 32'(rd_stage_q[1]) < FIFO_DEPTH);

  always_comb begin
    rd_word_d = rd_word_q;
    if (start_i) rd_word_d = '0;
    else if (rd_issue) rd_word_d = rd_word_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q   <= '0;
      rd_active_q <= 1'b0;
      rd_stage_q  <= '0;
    end else begin
      rd_stage_q <= {rd_stage_q[0], rd_issue};
      rd_word_q  <= rd_word_d;
      if (start_i) rd_active_q <= start_read_i;
      else if (rd_issue && (rd_word_q + 1'b1 == words)) rd_active_q <= 1'b0;
      if (kill_i) begin
        rd_active_q <= 1'b0;
        rd_stage_q  <= '0;
      end
    end
  end

  // The read word index also gives both addresses, so it is checked the same way.
  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (N_W),
      .GROUP_W(N_W)
  ) u_word_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (rd_word_d),
      .q_i    (rd_word_q),
      .check_i(use_q),
      .error_o(rd_word_error)
  );

  always_ff @(posedge clk_i) begin
    rd_addr_q  <= {rd_addr_q[0], rd_addr};
    rd_index_q <= {rd_index_q[0], rd_word_q};
  end

  // ---------------------------------------------------------------------------
  // MACROS
  // ---------------------------------------------------------------------------
  logic [EST_MACROS-1:0][EST_WORD_W-1:0] rdata;
  logic [EST_WORD_W-1:0] rdata_q;
  logic [SEL_W-1:0] wr_sel, rd_sel;

  assign wr_sel = wr_addr_q[EST_ADDR_W-1-:SEL_W];
  assign rd_sel = rd_addr[EST_ADDR_W-1-:SEL_W];

  for (genvar b = 0; b < EST_MACROS; b++) begin : g_macro
    logic [EST_CHECK_W-1:0] zero_check;
    logic write, read;
    logic [EST_LOCAL_W-1:0] addr;
    word_t wdata;

    // the sweep word of this macro: flag clear, data zero, valid check bits
    cel_secded_enc #(
        .DATA_W(EST_CODE_W)
    ) u_zero_enc (
        .data_i ({SEL_W'(b), sweep_q[EST_LOCAL_W-1:0], 1'b0, EST_DATA_W'(0)}),
        .check_o(zero_check)
    );

    assign write = sweep_busy_q || (wr_go_q && (wr_sel == SEL_W'(b)));
    assign read = rd_issue && (rd_sel == SEL_W'(b));
    assign addr = sweep_busy_q ? sweep_q[EST_LOCAL_W-1:0] :
        write ? wr_addr_q[EST_LOCAL_W-1:0] : rd_addr[EST_LOCAL_W-1:0];
    assign wdata = sweep_busy_q ? encode(
        zero_check, {SEL_W'(b), sweep_q[EST_LOCAL_W-1:0]}, 1'b0, '0
    ) : wr_word;

    cel_ram_1p #(
        .WIDTH(EST_WORD_W),
        .DEPTH(EST_MACRO_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata[b])
    );
  end

  // macro output registered ahead of the decoder
  always_ff @(posedge clk_i) begin
    if (rd_stage_q[0]) rdata_q <= rdata[rd_addr_q[0][EST_ADDR_W-1-:SEL_W]];
  end

  // ---------------------------------------------------------------------------
  // DECODE AND CHECK
  // ---------------------------------------------------------------------------
  word_t stored;
  logic [EST_CODE_W-1:0] decoded;
  logic single, double;
  logic addr_bad, unwritten, index_bad, word_fault;
  logic [N_W-1:0] remain;
  logic sec_q, fault_q;

  assign stored = rdata_q;

  cel_secded_dec #(
      .DATA_W(EST_CODE_W)
  ) u_dec (
      .data_i  ({stored.addr, stored.flag, stored.data}),
      .check_i (stored.check),
      .data_o  (decoded),
      .single_o(single),
      .double_o(double)
  );

  assign addr_bad = (decoded[EST_CODE_W-1-:EST_ADDR_W] != rd_addr_q[1]);
  assign unwritten = !decoded[EST_DATA_W];

  // The index that sets the beat's count and last flag is a second copy of the
  // word index, so it must match the address just checked against the stored one.
  assign index_bad = (rd_index_q[1] != N_W'(rd_addr_q[1][EST_WORD_IDX_W-1:0]));
  assign word_fault = double || addr_bad || unwritten || index_bad;
  assign remain = count_i - (rd_index_q[1] << $clog2(EST_ELEMS));

  always_comb begin
    logic [EPB_W-1:0] count;
    count = (remain > N_W'(EST_ELEMS)) ? EPB_W'(EST_ELEMS) : EPB_W'(remain);
    fifo_wdata = {decoded[EST_DATA_W-1:0], count, rd_index_q[1] == words - 1'b1};
  end

  assign fifo_push = rd_stage_q[1] && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q   <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      sec_q <= rd_stage_q[1] && single && !word_fault;
      fault_q <= (rd_stage_q[1] && word_fault) || round_error || rd_word_error || start_error ||
          use_error;
    end
  end

  cel_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (kill_i || start_i),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_wdata),
      .out_valid_o(rd_valid_o),
      .out_ready_i(rd_ready_i),
      .out_data_o (fifo_rdata),
      .level_o    (fifo_level)
  );

  always_comb begin
    rd_o = '0;
    for (int unsigned i = 0; i < EST_ELEMS; i++) begin
      rd_o.elem[i] = fifo_rdata[EPB_W+1+i*ELEM_W+:ELEM_W];
    end
    rd_o.count = fifo_rdata[EPB_W:1];
    rd_o.last  = fifo_rdata[0];
  end

  assign sweep_busy_o = sweep_busy_q;
  assign busy_o = rd_active_q || (rd_stage_q != '0) || rd_valid_o;
  assign sec_o = sec_q;
  assign fault_o = fault_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT_HANDSHAKE(EstoreReadHold, rd_valid_o, rd_ready_i, rd_o, kill_i)
  `CEL_ASSERT_DIS(EstoreFifoSpace, fifo_push |-> fifo_ready, kill_i)
  `CEL_ASSERT(EstoreNoWriteWhileReading, wr_valid_i |-> !reading_q)
  `CEL_ASSERT(EstoreNoAccessInSweep, (wr_valid_i || start_i) |-> !sweep_busy_q)
  `CEL_ASSERT(
      EstoreWriteInWord,
      wr_valid_i |-> (32'(pos_q[1:0]) + 32'(wr_count_i) <= EST_ELEMS) && (pos_q + N_W'(wr_count_i) <= count_i) && (wr_count_i != '0))
  `CEL_ASSERT(EstoreNoClearInUse, clear_i |-> !busy_o)
  `CEL_ASSERT(EstoreInUseWhileReading, rd_active_q |-> use_q)
  `CEL_ASSERT(EstoreInUseWhileWriting, wr_valid_i |-> use_q)
endmodule
