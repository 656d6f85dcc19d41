// Two row-broadcast passes over the lanes and the write-back of their reduced columns.
module cel_arith_mac
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            kill_i,
    // pass A: half A alone, F_z (e'_G W and the other W products)
    input  logic                                            a_start_i,
    input  pass_cfg_t                                       a_cfg_i,
    input  pass_red_t                                       a_red_i,
    output logic                                            a_busy_o,
    output logic                                            a_done_o,
    input  logic                                            a_elem_valid_i,
    input  elem_t                                           a_elem_i,
    input  elem_t                                           a_elem_hi_i,
    output logic                                            a_elem_take_o,
    output logic      [  N_W-1:0]                           a_row_index_o,
    // pass B: half B, or both halves with dual set (the H^T products)
    input  logic                                            b_start_i,
    input  pass_cfg_t                                       b_cfg_i,
    input  pass_red_t                                       b_red_i,
    output logic                                            b_busy_o,
    output logic                                            b_done_o,
    output logic                                            b_dual_o,
    input  logic                                            b_elem_valid_i,
    input  elem_t                                           b_elem_i,
    output logic                                            b_elem_take_o,
    // s-row element and identity row of pass B
    input  elem_t                                           s_elem_i,
    input  logic                                            id_ready_i,
    input  elem_t     [MAX_N-1:0]                           id_row_i,
    // matrix bank
    output logic                                            row_req_o,
    output logic      [      1:0][         BANK_ADDR_W-1:0] row_addr_o,
    output logic                                            row_s_o,
    input  logic                                            row_valid_i,
    input  elem_t     [      1:0][LANES*COLS_PER_GROUP-1:0] row_i,
    // reduced columns of each pass
    output logic      [MAX_N-1:0]                           a_wb_en_o,
    output elem_t     [MAX_N-1:0]                           a_wb_data_o,
    output logic      [MAX_N-1:0]                           b_wb_en_o,
    output elem_t     [MAX_N-1:0]                           b_wb_data_o
);
  `include "cel_assert.svh"

  localparam int unsigned HALF_COLS = LANES * COLS_PER_GROUP;
  localparam int unsigned HALF_SHIFT = $clog2(HALF_COLS);
  localparam int unsigned SLOTS = acc_slots(LANES);
  localparam int unsigned ACC_SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // ---------------------------------------------------------------------------
  // PASSES
  // ---------------------------------------------------------------------------
  logic [2:0] a_chunks, b_chunks;
  logic [N_W-1:0] a_cols, b_cols;
  logic b_dual;
  pass_meta_t a_meta, b_meta;
  logic a_req, b_req, b_row_s;
  logic [BANK_ADDR_W-1:0] a_addr, b_addr;
  logic a_drain, b_drain;
  logic [DRAIN_W-1:0] a_drain_index, b_drain_index;
  logic a_wb_valid, b_wb_valid;
  logic [DRAIN_W-1:0] a_wb_index, b_wb_index;
  pass_red_t a_red_q, b_red_q;
  logic half0_b;  // pass B owns half A
  logic a_pair, b_pair;

  // Pass A waits while pass B reads the s row, because the s-row offset applies to both halves.
  cel_arith_pass #(
      .LANES(LANES)
  ) u_pass_a (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .start_i      (a_start_i),
      .cfg_i        (a_cfg_i),
      .chunks_o     (a_chunks),
      .cols_o       (a_cols),
      .dual_o       (),
      .reduce_z_o   (),
      .pair_o       (a_pair),
      .busy_o       (a_busy_o),
      .done_o       (a_done_o),
      .hold_i       (b_row_s),
      .elem_valid_i (a_elem_valid_i),
      .elem_i       (a_elem_i),
      .elem_hi_i    (a_elem_hi_i),
      .elem_take_o  (a_elem_take_o),
      .row_index_o  (a_row_index_o),
      .s_elem_i     ('0),
      .id_ready_i   (1'b0),
      .row_req_o    (a_req),
      .row_addr_o   (a_addr),
      .row_s_o      (),
      .meta_o       (a_meta),
      .drain_valid_o(a_drain),
      .drain_index_o(a_drain_index),
      .wb_valid_o   (a_wb_valid),
      .wb_index_o   (a_wb_index)
  );

  cel_arith_pass #(
      .LANES(LANES)
  ) u_pass_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .start_i      (b_start_i),
      .cfg_i        (b_cfg_i),
      .chunks_o     (b_chunks),
      .cols_o       (b_cols),
      .dual_o       (b_dual),
      .reduce_z_o   (),
      .pair_o       (b_pair),
      .busy_o       (b_busy_o),
      .done_o       (b_done_o),
      .hold_i       (1'b0),
      .elem_valid_i (b_elem_valid_i),
      .elem_i       (b_elem_i),
      .elem_hi_i    ('0),
      .elem_take_o  (b_elem_take_o),
      .row_index_o  (),
      .s_elem_i     (s_elem_i),
      .id_ready_i   (id_ready_i),
      .row_req_o    (b_req),
      .row_addr_o   (b_addr),
      .row_s_o      (b_row_s),
      .meta_o       (b_meta),
      .drain_valid_o(b_drain),
      .drain_index_o(b_drain_index),
      .wb_valid_o   (b_wb_valid),
      .wb_index_o   (b_wb_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_red_q <= '0;
      b_red_q <= '0;
    end else begin
      if (a_start_i) a_red_q <= a_red_i;
      if (b_start_i) b_red_q <= b_red_i;
    end
  end

  assign half0_b = b_busy_o && b_dual;
  assign b_dual_o = half0_b;
  assign row_req_o = a_req || b_req;
  assign row_s_o = b_row_s;
  assign row_addr_o[0] = half0_b ? b_addr : a_addr;
  assign row_addr_o[1] = b_addr;

  // ---------------------------------------------------------------------------
  // HALVES
  // ---------------------------------------------------------------------------
  pass_meta_t [1:0] meta;
  logic [1:0][2:0] chunks;
  logic [1:0] drain_valid;
  logic [1:0][DRAIN_W-1:0] drain_index;
  logic [1:0][ELEM_W-1:0] modulus;
  logic [1:0][RED_MU_W-1:0] mu;
  logic [1:0][2:0][ELEM_W+1:0] fold;
  elem_t [1:0][HALF_COLS-1:0] lane_row;
  logic [LANES-1:0][1:0] red_valid;
  elem_t [LANES-1:0][1:0] red;
  logic [LANES-1:0][1:0][RED_IN_W-1:0] drain_value;
  logic [1:0] half_pair;

  always_comb begin
    meta[0] = half0_b ? b_meta : a_meta;
    meta[1] = b_meta;
    chunks[0] = half0_b ? b_chunks : a_chunks;
    chunks[1] = b_chunks;
    drain_valid[0] = half0_b ? b_drain : a_drain;
    drain_valid[1] = b_drain;
    drain_index[0] = half0_b ? b_drain_index : a_drain_index;
    drain_index[1] = b_drain_index;
    half_pair[0] = half0_b ? b_pair : a_pair;
    half_pair[1] = b_pair;
    for (int unsigned h = 0; h < 2; h++) begin
      pass_red_t half_red;
      half_red = ((h == 1) || half0_b) ? b_red_q : a_red_q;
      modulus[h] = half_red.modulus;
      mu[h] = half_red.mu;
      fold[h][0] = (ELEM_W + 2)'(half_red.fold);
      fold[h][1] = (ELEM_W + 2)'({half_red.fold, 1'b0});
      fold[h][2] = (ELEM_W + 2)'({half_red.fold, 1'b0}) + (ELEM_W + 2)'(half_red.fold);
    end
  end

  // ROW SOURCE: the bank, or the identity part held by the caller
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned c = 0; c < HALF_COLS; c++) begin
        int unsigned index;
        if (b_dual) index = (32'(meta[h].slot) << (HALF_SHIFT + 1)) + (h << HALF_SHIFT) + c;
        else index = (32'(meta[h].slot) << HALF_SHIFT) + c;
        lane_row[h][c] = (index < 32'(b_cols)) ? id_row_i[index[7:0]] : '0;
        if (!meta[h].id_row) lane_row[h][c] = row_i[h][c];
      end
    end
  end

  // LANES
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    elem_t [1:0][COLS_PER_GROUP-1:0] lane_chunk;
    logic [1:0] lane_valid, lane_first;
    elem_t [1:0] lane_elem;
    logic [1:0][ACC_SLOT_W-1:0] lane_drain_slot;
    logic [1:0][COL_W-1:0] lane_drain_col;
    logic [1:0][RED_IN_W-1:0] lane_partner;
    for (genvar h = 0; h < 2; h++) begin : g_half
      assign lane_chunk[h] = lane_row[h][l*COLS_PER_GROUP+:COLS_PER_GROUP];
      assign lane_valid[h] = meta[h].valid;
      assign lane_first[h] = meta[h].first;
      // the upper lanes of a pair take the next row's element
      if (pairs_built(LANES) && (l >= LANES / 2)) begin : g_upper
        assign lane_elem[h] = meta[h].pair ? meta[h].elem_hi : meta[h].elem;
        assign lane_partner[h] = '0;
      end else if (pairs_built(LANES)) begin : g_lower
        assign lane_elem[h] = meta[h].elem;
        assign lane_partner[h] = drain_value[l+LANES/2][h];
      end else begin : g_single
        assign lane_elem[h] = meta[h].elem;
        assign lane_partner[h] = '0;
      end
      assign lane_drain_slot[h] = ACC_SLOT_W'(drain_index[h] >> COL_W);
      assign lane_drain_col[h]  = drain_index[h][COL_W-1:0];
    end

    cel_arith_lane #(
        .SLOTS(SLOTS),
        .PAIRS(pairs_built(LANES))
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .mac_valid_i  (lane_valid),
        .mac_first_i  (lane_first),
        .mac_elem_i   (lane_elem),
        .mac_row_i    (lane_chunk),
        .chunks_i     (chunks),
        .fold_i       (fold),
        .drain_valid_i(drain_valid),
        .drain_slot_i (lane_drain_slot),
        .drain_col_i  (lane_drain_col),
        .drain_value_o(drain_value[l]),
        .partner_i    (lane_partner),
        .pair_i       (half_pair),
        .modulus_i    (modulus),
        .mu_i         (mu),
        .red_valid_o  (red_valid[l]),
        .red_o        (red[l])
    );
  end

  if (!pairs_built(LANES)) begin : g_no_pairs
    logic unused_drain;
    assign unused_drain = ^drain_value;
  end

  // ---------------------------------------------------------------------------
  // WRITE-BACK: column c of a result from its lane, half and slot
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < MAX_N; c++) begin
      int unsigned lane;
      int unsigned half;
      int unsigned slot;
      lane = (c >> COL_W) % LANES;

      // pass A: half A alone
      slot = c >> HALF_SHIFT;
      a_wb_en_o[c] = a_wb_valid && (c < 32'(a_cols)) && (32'(a_wb_index >> COL_W) == slot) &&
          (32'(a_wb_index[COL_W-1:0]) == (c % COLS_PER_GROUP));
      a_wb_data_o[c] = red[lane][0];

      // pass B: both halves, or half B alone
      if (b_dual) begin
        half = (c >> HALF_SHIFT) % 2;
        slot = c >> (HALF_SHIFT + 1);
      end else begin
        half = 1;
        slot = c >> HALF_SHIFT;
      end
      b_wb_en_o[c] = b_wb_valid && (c < 32'(b_cols)) && (32'(b_wb_index >> COL_W) == slot) &&
          (32'(b_wb_index[COL_W-1:0]) == (c % COLS_PER_GROUP));
      b_wb_data_o[c] = red[lane][half];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic a_reads, b_reads, lanes_in_step;

  assign a_reads = a_meta.valid && !a_meta.id_row;
  assign b_reads = b_meta.valid && !b_meta.id_row;
  assign lanes_in_step = (red_valid == '0) || (red_valid == {LANES{2'b01}}) ||
      (red_valid == {LANES{2'b10}}) || (red_valid == '1);

  `CEL_ASSERT(MacRowLatencyA, a_reads |-> row_valid_i)
  `CEL_ASSERT(MacRowLatencyB, b_reads |-> row_valid_i)
  `CEL_ASSERT(MacRowUnexpected, row_valid_i |-> a_reads || b_reads || kill_i || $past(kill_i)
                                || $past(kill_i, 2) || $past(kill_i, 3))
  `CEL_ASSERT(MacReduceAlignedA, a_wb_valid |-> red_valid[0][0])
  `CEL_ASSERT(MacReduceAlignedB, b_wb_valid |-> red_valid[0][1] && (!b_dual || red_valid[0][0]))
  `CEL_ASSERT(MacLanesInStep, lanes_in_step)
  `CEL_ASSERT(MacHalfAOwner, !(a_busy_o && half0_b))
  `CEL_ASSERT(MacStartA, a_start_i |-> !half0_b && !a_cfg_i.dual && a_cfg_i.reduce_z)
  `CEL_ASSERT(MacStartB, b_start_i |-> !b_cfg_i.reduce_z)
  `CEL_ASSERT(MacStartDual, (b_start_i && b_cfg_i.dual) |-> !a_busy_o)
endmodule
