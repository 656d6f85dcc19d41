// Row-broadcast pass control, the lanes and the write-back of reduced columns.
module cel_arith_mac
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             kill_i,
    // pass
    input  logic                                             start_i,
    input  pass_cfg_t                                        cfg_i,
    input  red_const_t                                       const_i,
    output logic                                             busy_o,
    output logic                                             done_o,
    // broadcast elements of the matrix rows
    input  logic                                             elem_valid_i,
    input  elem_t                                            elem_i,
    output logic                                             elem_take_o,
    output logic       [  N_W-1:0]                           row_index_o,
    // s-row element and identity row
    input  elem_t                                            s_elem_i,
    input  logic                                             id_ready_i,
    input  elem_t      [MAX_N-1:0]                           id_row_i,
    // matrix bank
    output logic                                             row_req_o,
    output logic       [      1:0][         BANK_ADDR_W-1:0] row_addr_o,
    output logic                                             row_s_o,
    input  logic                                             row_valid_i,
    input  elem_t      [      1:0][LANES*COLS_PER_GROUP-1:0] row_i,
    // reduced columns
    output logic                                             wb_valid_o,
    output logic       [MAX_N-1:0]                           wb_en_o,
    output elem_t      [MAX_N-1:0]                           wb_data_o
);
  `include "cel_assert.svh"

  localparam int unsigned HALF_COLS = LANES * COLS_PER_GROUP;
  localparam int unsigned HALF_SHIFT = $clog2(HALF_COLS);
  localparam int unsigned SLOTS = acc_slots(LANES);
  localparam int unsigned ACC_SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned DRAIN_W = COL_W + 3;
  localparam int unsigned RED_DELAY = 5;
  localparam int unsigned SETTLE = 4;

  typedef enum logic [2:0] {
    MacIdle,
    MacRows,
    MacSRow,
    MacIdRow,
    MacSettle,
    MacDrain,
    MacFlush
  } mac_state_e;

  typedef struct packed {
    logic valid;
    logic id_row;
    logic first;
    logic [2:0] slot;
    elem_t elem;
  } meta_t;

  mac_state_e state_q, state_d;
  pass_cfg_t cfg_q;
  logic [N_W-1:0] row_q;
  logic [2:0] chunk_q;
  logic [BANK_ADDR_W-1:0] addr_q;
  logic [2:0] settle_q;
  logic [DRAIN_W-1:0] drain_q;
  meta_t issue, meta1_q, meta2_q;
  logic last_chunk;
  logic drain_valid;
  logic [RED_DELAY-1:0] wb_valid_q;
  logic [RED_DELAY-1:0][DRAIN_W-1:0] wb_index_q;
  logic [1:0][ELEM_W-1:0] modulus;
  logic [1:0][RED_MU_W-1:0] mu;
  logic [1:0][2:0][ELEM_W+1:0] fold;
  elem_t [1:0][LANES*COLS_PER_GROUP-1:0] lane_row;
  logic [LANES-1:0] red_valid;
  elem_t [LANES-1:0][1:0] red;

  assign last_chunk = (chunk_q == cfg_q.chunks - 3'd1);

  // PASS SEQUENCE
  always_comb begin
    state_d = state_q;
    issue = '0;
    issue.slot = chunk_q;
    issue.first = (row_q == '0);
    issue.elem = elem_i;
    row_req_o = 1'b0;
    row_s_o = 1'b0;
    elem_take_o = 1'b0;
    drain_valid = 1'b0;
    unique case (state_q)
      MacIdle:   if (start_i) state_d = MacRows;
      MacRows: begin
        if (elem_valid_i) begin
          issue.valid = 1'b1;
          row_req_o   = 1'b1;
          elem_take_o = last_chunk;
          if (last_chunk && (row_q == cfg_q.rows - 1'b1)) begin
            state_d = cfg_q.s_row ? MacSRow : cfg_q.id_row ? MacIdRow : MacSettle;
          end
        end
      end
      MacSRow: begin
        issue.valid = 1'b1;
        issue.first = 1'b0;
        issue.elem = s_elem_i;
        row_req_o = 1'b1;
        row_s_o = 1'b1;
        if (last_chunk) state_d = cfg_q.id_row ? MacIdRow : MacSettle;
      end
      MacIdRow: begin
        if (id_ready_i) begin
          issue.valid  = 1'b1;
          issue.id_row = 1'b1;
          issue.first  = 1'b0;
          issue.elem   = ELEM_W'(1);
          if (last_chunk) state_d = MacSettle;
        end
      end
      MacSettle: if (settle_q == 3'(SETTLE - 1)) state_d = MacDrain;
      MacDrain: begin
        drain_valid = 1'b1;
        if (drain_q == {cfg_q.chunks - 3'd1, {COL_W{1'b1}}}) state_d = MacFlush;
      end
      MacFlush:  if (wb_valid_q == '0) state_d = MacIdle;
      default:   state_d = MacIdle;
    endcase
    if (kill_i) begin
      state_d = MacIdle;
      issue.valid = 1'b0;
      row_req_o = 1'b0;
      elem_take_o = 1'b0;
      drain_valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MacIdle;
      cfg_q <= '0;
      row_q <= '0;
      chunk_q <= '0;
      addr_q <= '0;
      settle_q <= '0;
      drain_q <= '0;
      meta1_q <= '0;
      meta2_q <= '0;
      wb_valid_q <= '0;
    end else begin
      state_q <= state_d;
      meta1_q <= issue;
      meta2_q <= meta1_q;
      wb_valid_q <= {wb_valid_q[RED_DELAY-2:0], drain_valid};
      if ((state_q == MacIdle) && start_i) begin
        cfg_q   <= cfg_i;
        row_q   <= '0;
        chunk_q <= '0;
        addr_q  <= '0;
      end
      if (issue.valid) begin
        chunk_q <= last_chunk ? '0 : chunk_q + 3'd1;
        if (state_q == MacRows) begin
          addr_q <= addr_q + 1'b1;
          if (last_chunk) row_q <= row_q + 1'b1;
        end
      end
      settle_q <= (state_q == MacSettle) ? settle_q + 3'd1 : '0;
      drain_q  <= drain_valid ? drain_q + 1'b1 : '0;
      if (kill_i) begin
        meta1_q <= '0;
        meta2_q <= '0;
        wb_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wb_index_q <= {wb_index_q[RED_DELAY-2:0], drain_q};
  end

  assign row_addr_o = {2{row_s_o ? BANK_ADDR_W'(chunk_q) : addr_q}};
  assign row_index_o = row_q;
  assign busy_o = (state_q != MacIdle);
  assign done_o = (state_q == MacFlush) && (wb_valid_q == '0) && !kill_i;

  // CONSTANTS PER HALF
  always_comb begin
    modulus[0] = cfg_q.reduce_z ? const_i.z : const_i.p;
    modulus[1] = const_i.p;
    mu[0] = cfg_q.reduce_z ? const_i.mu_z : const_i.mu_p;
    mu[1] = const_i.mu_p;
    for (int unsigned h = 0; h < 2; h++) begin
      logic [ELEM_W-1:0] base;
      base = ((h == 0) && cfg_q.reduce_z) ? const_i.fold_z : const_i.fold_p;
      fold[h][0] = (ELEM_W + 2)'(base);
      fold[h][1] = (ELEM_W + 2)'({base, 1'b0});
      fold[h][2] = (ELEM_W + 2)'({base, 1'b0}) + (ELEM_W + 2)'(base);
    end
  end

  // ROW SOURCE: the bank, or the identity part held by the caller
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned c = 0; c < HALF_COLS; c++) begin
        int unsigned index;
        if (cfg_q.dual) index = (32'(meta2_q.slot) << (HALF_SHIFT + 1)) + (h << HALF_SHIFT) + c;
        else index = (32'(meta2_q.slot) << HALF_SHIFT) + c;
        lane_row[h][c] = (index < 32'(cfg_q.cols)) ? id_row_i[index[7:0]] : '0;
        if (!meta2_q.id_row) lane_row[h][c] = row_i[h][c];
      end
    end
  end

  // LANES
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    elem_t [1:0][COLS_PER_GROUP-1:0] lane_chunk;
    for (genvar h = 0; h < 2; h++) begin : g_half
      assign lane_chunk[h] = lane_row[h][l*COLS_PER_GROUP+:COLS_PER_GROUP];
    end

    cel_arith_lane #(
        .SLOTS(SLOTS)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .mac_valid_i  (meta2_q.valid),
        .mac_half_i   (cfg_q.half),
        .mac_first_i  (meta2_q.first),
        .mac_slot_i   (ACC_SLOT_W'(meta2_q.slot)),
        .mac_elem_i   (meta2_q.elem),
        .mac_row_i    (lane_chunk),
        .fold_i       (fold),
        .drain_valid_i(drain_valid),
        .drain_half_i (cfg_q.half),
        .drain_slot_i (ACC_SLOT_W'(drain_q >> COL_W)),
        .drain_col_i  (drain_q[COL_W-1:0]),
        .modulus_i    (modulus),
        .mu_i         (mu),
        .red_valid_o  (red_valid[l]),
        .red_o        (red[l])
    );
  end

  // WRITE-BACK: column c of the result from its lane, half and slot
  always_comb begin
    logic [DRAIN_W-1:0] index;
    index = wb_index_q[RED_DELAY-1];
    for (int unsigned c = 0; c < MAX_N; c++) begin
      int unsigned lane;
      int unsigned half;
      int unsigned slot;
      lane = (c >> COL_W) % LANES;
      if (cfg_q.dual) begin
        half = (c >> HALF_SHIFT) % 2;
        slot = c >> (HALF_SHIFT + 1);
      end else begin
        half = cfg_q.half[1] ? 1 : 0;
        slot = c >> HALF_SHIFT;
      end
      wb_en_o[c] = wb_valid_q[RED_DELAY-1] && (c < 32'(cfg_q.cols)) &&
          (32'(index >> COL_W) == slot) && (32'(index[COL_W-1:0]) == (c % COLS_PER_GROUP));
      wb_data_o[c] = red[lane][half];
    end
  end
  assign wb_valid_o = wb_valid_q[RED_DELAY-1];

  // ASSERTIONS
  `CEL_ASSERT(MacRowLatency, (meta2_q.valid && !meta2_q.id_row) |-> row_valid_i)
  `CEL_ASSERT(MacRowUnexpected,
              row_valid_i |-> (meta2_q.valid && !meta2_q.id_row) || kill_i || $past(kill_i)
              || $past(kill_i, 2))
  `CEL_ASSERT(MacReduceAligned, wb_valid_q[RED_DELAY-1] |-> red_valid[0])
  `CEL_ASSERT(MacLanesInStep, (red_valid == '0) || (red_valid == '1))
  `CEL_ASSERT(
      MacChunks,
      start_i |-> (cfg_i.chunks != '0) && (32'(cfg_i.chunks) <= SLOTS) && (cfg_i.rows != '0))
  `CEL_ASSERT(MacStartIdle, start_i |-> (state_q == MacIdle))
endmodule
