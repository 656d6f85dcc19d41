// Sequence of one row-broadcast pass: row issue, accumulator settle and column drain.
module cel_arith_pass
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         kill_i,
    // pass
    input  logic                         start_i,
    input  pass_cfg_t                    cfg_i,
    // shape of the running pass
    output logic       [            2:0] chunks_o,
    output logic       [        N_W-1:0] cols_o,
    output logic                         dual_o,
    output logic                         reduce_z_o,
    output logic                         pair_o,
    output logic                         busy_o,
    output logic                         done_o,
    // no row issue in this cycle
    input  logic                         hold_i,
    // broadcast elements of the matrix rows
    input  logic                         elem_valid_i,
    input  elem_t                        elem_i,
    input  elem_t                        elem_hi_i,
    output logic                         elem_take_o,
    output logic       [        N_W-1:0] row_index_o,
    // s-row element and identity row
    input  elem_t                        s_elem_i,
    input  logic                         id_ready_i,
    // matrix bank
    output logic                         row_req_o,
    output logic       [BANK_ADDR_W-1:0] row_addr_o,
    output logic                         row_s_o,
    // issued row, aligned with the bank data three cycles later
    output pass_meta_t                   meta_o,
    // drain of one column of every group
    output logic                         drain_valid_o,
    output logic       [    DRAIN_W-1:0] drain_index_o,
    // reduced column ready, with its drain index
    output logic                         wb_valid_o,
    output logic       [    DRAIN_W-1:0] wb_index_o
);
  `include "cel_assert.svh"

  localparam int unsigned SLOTS = acc_slots(LANES);
  localparam int unsigned SETTLE = 5;
  localparam int unsigned WB_DELAY = RED_DELAY + pair_stages(LANES);  // drain to write-back

  typedef enum logic [2:0] {
    PassIdle,
    PassRows,
    PassSRow,
    PassIdRow,
    PassSettle,
    PassDrain,
    PassFlush
  } pass_state_e;

  pass_state_e state_q, state_d;
  pass_cfg_t cfg_q;
  logic [N_W-1:0] row_q;
  logic [2:0] chunk_q;
  logic [BANK_ADDR_W-1:0] addr_q;
  logic [2:0] settle_q;
  logic [DRAIN_W-1:0] drain_q;
  pass_meta_t issue, meta1_q, meta2_q, meta3_q;
  logic last_chunk;
  logic last_row;
  logic pair;
  logic wb_pending;  // drained columns not yet written back
  logic drain_valid;
  logic [WB_DELAY-1:0] wb_valid_q;
  logic [WB_DELAY-1:0][DRAIN_W-1:0] wb_index_q;

  assign last_chunk = (chunk_q == cfg_q.chunks - 3'd1);
  assign pair = pairs_built(LANES) && cfg_q.pair;
  assign last_row = pair ? (row_q + N_W'(2) >= cfg_q.rows) : (row_q == cfg_q.rows - 1'b1);
  // a one-row pass writes back from the shorter delay line, so its flush does not wait longer
  assign wb_pending = pair ? (wb_valid_q != '0) : (wb_valid_q[RED_DELAY-1:0] != '0);

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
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
      PassIdle: if (start_i) state_d = PassRows;
      PassRows: begin
        if (elem_valid_i && !hold_i) begin
          issue.valid = 1'b1;
          issue.pair  = pair;
          // the last pair of an odd row count leaves the upper lanes at zero
          if (pair && (row_q + 1'b1 < cfg_q.rows)) issue.elem_hi = elem_hi_i;
          row_req_o   = 1'b1;
          elem_take_o = last_chunk;
          if (last_chunk && last_row) begin
            state_d = cfg_q.s_row ? PassSRow : cfg_q.id_row ? PassIdRow : PassSettle;
          end
        end
      end
      PassSRow: begin
        issue.valid = 1'b1;
        issue.first = 1'b0;
        issue.elem = s_elem_i;
        row_req_o = 1'b1;
        row_s_o = 1'b1;
        if (last_chunk) state_d = cfg_q.id_row ? PassIdRow : PassSettle;
      end
      PassIdRow: begin
        if (id_ready_i) begin
          issue.valid  = 1'b1;
          issue.id_row = 1'b1;
          issue.first  = 1'b0;
          issue.elem   = ELEM_W'(1);
          if (last_chunk) state_d = PassSettle;
        end
      end
      PassSettle: if (settle_q == 3'(SETTLE - 1)) state_d = PassDrain;
      PassDrain: begin
        drain_valid = 1'b1;
        if (drain_q == {cfg_q.chunks - 3'd1, {COL_W{1'b1}}}) state_d = PassFlush;
      end
      PassFlush: if (!wb_pending) state_d = PassIdle;
      default: state_d = PassIdle;
    endcase
    if (kill_i) begin
      state_d = PassIdle;
      issue.valid = 1'b0;
      row_req_o = 1'b0;
      elem_take_o = 1'b0;
      drain_valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PassIdle;
      cfg_q <= '0;
      row_q <= '0;
      chunk_q <= '0;
      addr_q <= '0;
      settle_q <= '0;
      drain_q <= '0;
      meta1_q <= '0;
      meta2_q <= '0;
      meta3_q <= '0;
      wb_valid_q <= '0;
    end else begin
      state_q <= state_d;
      meta1_q <= issue;
      meta2_q <= meta1_q;
      meta3_q <= meta2_q;
      wb_valid_q <= {wb_valid_q[WB_DELAY-2:0], drain_valid};
      if ((state_q == PassIdle) && start_i) begin
        cfg_q   <= cfg_i;
        row_q   <= '0;
        chunk_q <= '0;
        addr_q  <= '0;
      end
      if (issue.valid) begin
        chunk_q <= last_chunk ? '0 : chunk_q + 3'd1;
        if (state_q == PassRows) begin
          addr_q <= addr_q + 1'b1;
          if (last_chunk) row_q <= row_q + (pair ? N_W'(2) : N_W'(1));
        end
      end
      settle_q <= (state_q == PassSettle) ? settle_q + 3'd1 : '0;
      drain_q  <= drain_valid ? drain_q + 1'b1 : '0;
      if (kill_i) begin
        meta1_q <= '0;
        meta2_q <= '0;
        meta3_q <= '0;
        wb_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wb_index_q <= {wb_index_q[WB_DELAY-2:0], drain_q};
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign chunks_o = cfg_q.chunks;
  assign cols_o = cfg_q.cols;
  assign dual_o = cfg_q.dual;
  assign reduce_z_o = cfg_q.reduce_z;
  assign pair_o = pair;
  assign row_addr_o = row_s_o ? BANK_ADDR_W'(chunk_q) : addr_q;
  assign row_index_o = row_q;
  assign busy_o = (state_q != PassIdle);
  assign done_o = (state_q == PassFlush) && !wb_pending && !kill_i;
  assign meta_o = meta3_q;
  assign drain_valid_o = drain_valid;
  assign drain_index_o = drain_q;
  // a pair pass adds the two stages of the lanes' pair add to its drain
  assign wb_valid_o = pair ? wb_valid_q[WB_DELAY-1] : wb_valid_q[RED_DELAY-1];
  assign wb_index_o = pair ? wb_index_q[WB_DELAY-1] : wb_index_q[RED_DELAY-1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(
      PassChunks,
      start_i |-> (cfg_i.chunks != '0) && (32'(cfg_i.chunks) <= SLOTS) && (cfg_i.rows != '0))
  `CEL_ASSERT(PassStartIdle, start_i |-> (state_q == PassIdle))
  if (pairs_built(LANES)) begin : g_pair_check
    `CEL_ASSERT(PassPairShape,
                (start_i && cfg_i.pair) |-> (cfg_i.chunks == 3'd1) && !cfg_i.s_row
                               && !cfg_i.id_row && !cfg_i.dual)
  end else begin : g_pair_check
    `CEL_ASSERT(PassNoPairs, start_i |-> !cfg_i.pair)
  end
endmodule
