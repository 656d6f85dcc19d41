// One lane: two groups of 16 multiply-accumulate columns and their reducers.
module cel_arith_lane
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned ACC_SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    parameter bit PAIRS = 1'b0  // drain adds the upper lane's sum in a row-pair pass
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // row chunk and broadcast element, registered here
    input  logic  [1:0]                                 mac_valid_i,
    input  logic  [1:0]                                 mac_first_i,
    input  elem_t [1:0]                                 mac_elem_i,
    input  elem_t [1:0][COLS_PER_GROUP-1:0]             mac_row_i,
    // row chunks per row, 2^20 mod q times 1, 2 and 3, per half
    input  logic  [1:0][               2:0]             chunks_i,
    input  logic  [1:0][               2:0][ELEM_W+1:0] fold_i,
    // drain of one column of every group
    input  logic  [1:0]                                 drain_valid_i,
    input  logic  [1:0][    ACC_SLOT_W-1:0]             drain_slot_i,
    input  logic  [1:0][         COL_W-1:0]             drain_col_i,
    // row pairs: this lane's drained sums, the upper lane's, and the pair mode per half
    output logic  [1:0][      RED_IN_W-1:0]             drain_value_o,
    input  logic  [1:0][      RED_IN_W-1:0]             partner_i,
    input  logic  [1:0]                                 pair_i,
    input  logic  [1:0][        ELEM_W-1:0]             modulus_i,
    input  logic  [1:0][      RED_MU_W-1:0]             mu_i,
    output logic  [1:0]                                 red_valid_o,
    output elem_t [1:0]                                 red_o
);
  localparam int unsigned FOLD_W = ELEM_W + 2;
  localparam int unsigned COPY_COLS = 4;  // accumulator columns per copy of the first-row flag
  localparam int unsigned COPIES = COLS_PER_GROUP / COPY_COLS;

  logic  [1:0]                                                       row_valid_q;
  logic  [1:0]                                                       row_first_q;
  elem_t [1:0]                                                       row_elem_q;
  elem_t [1:0][COLS_PER_GROUP-1:0]                                   row_q;

  logic  [1:0]                                                       prod_valid_q;
  logic  [1:0][COLS_PER_GROUP-1:0][        PROD_W-1:0]               prod_q;

  // One copy of the first-row flag per four columns of a half. They are kept apart because
  // synthesis joined the equal copies of all lanes into one net.
  (* keep *)logic  [1:0][        COPIES-1:0]                                   prod_first_q;

  // Local copies of the pass constants, kept apart for the same reason.
  (* keep *)logic  [1:0][               2:0][        FOLD_W-1:0]               fold_q;
  (* keep *)logic  [1:0][        ELEM_W-1:0]                                   modulus_q;
  (* keep *)logic  [1:0][      RED_MU_W-1:0]                                   mu_q;
  (* keep *)logic  [1:0][               2:0]                                   chunks_q;

  // The accumulators of a half rotate by one slot at every row chunk, so the chunk being
  // accumulated is always in slot 0 and the add reads no slot select. The rotation runs over
  // the chunks of a row alone, so every pass ends with chunk c back in slot c for the drain.
  logic  [1:0][         SLOTS-1:0][COLS_PER_GROUP-1:0][RED_IN_W-1:0] acc_q;

  logic  [1:0]                                                       drain_valid_q;
  logic  [1:0][      RED_IN_W-1:0]                                   drain_value_q;

  // CONTROL PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q   <= '0;
      prod_valid_q  <= '0;
      drain_valid_q <= '0;
    end else begin
      row_valid_q   <= mac_valid_i;
      prod_valid_q  <= row_valid_q;
      drain_valid_q <= drain_valid_i;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    // ROW REGISTER
    always_ff @(posedge clk_i) begin
      if (mac_valid_i[h]) begin
        row_first_q[h] <= mac_first_i[h];
        row_elem_q[h]  <= mac_elem_i[h];
        row_q[h]       <= mac_row_i[h];
      end
    end

    // MULTIPLY
    always_ff @(posedge clk_i) begin
      if (row_valid_q[h]) begin
        prod_first_q[h] <= {COPIES{row_first_q[h]}};
        for (int unsigned c = 0; c < COLS_PER_GROUP; c++) begin
          prod_q[h][c] <= row_elem_q[h] * row_q[h][c];
        end
      end
    end

    // ACCUMULATE
    // Bits 21:20 of an accumulator are folded back as multiples of 2^20 mod q,
    // which keeps every accumulator below 2^21 + 3 * 2^10.
    always_ff @(posedge clk_i) begin
      if (prod_valid_q[h]) begin
        for (int unsigned c = 0; c < COLS_PER_GROUP; c++) begin
          logic [RED_IN_W-1:0] old;
          logic [RED_IN_W-1:0] sum;
          logic [  FOLD_W-1:0] fold;
          old = acc_q[h][0][c];
          unique case (old[RED_IN_W-1:FOLD_SHIFT])
            2'd1: fold = fold_q[h][0];
            2'd2: fold = fold_q[h][1];
            2'd3: fold = fold_q[h][2];
            default: fold = '0;
          endcase
          if (prod_first_q[h][c/COPY_COLS]) begin
            sum = RED_IN_W'(prod_q[h][c]);
          end else begin
            sum = RED_IN_W'(prod_q[h][c]) + RED_IN_W'(old[FOLD_SHIFT-1:0]) + RED_IN_W'(fold);
          end
          for (int unsigned j = 0; j < SLOTS; j++) begin
            if (32'(chunks_q[h]) == j + 1) acc_q[h][j][c] <= sum;
            else if (j + 1 < 32'(chunks_q[h])) acc_q[h][j][c] <= acc_q[h][(j+1)%SLOTS][c];
          end
        end
      end
    end

    // DRAIN
    if (SLOTS > 1) begin : g_drain_slots
      always_ff @(posedge clk_i) begin
        if (drain_valid_i[h]) drain_value_q[h] <= acc_q[h][drain_slot_i[h]][drain_col_i[h]];
      end
    end else begin : g_drain_one
      // A one-slot build keeps a one-bit select that is always zero.
      always_ff @(posedge clk_i) begin
        if (drain_valid_i[h]) drain_value_q[h] <= acc_q[h][0][drain_col_i[h]];
      end
    end
  end

  // CONSTANTS
  // They are stable from the cycle after a pass starts, and the first accumulate comes later.
  always_ff @(posedge clk_i) begin
    fold_q <= fold_i;
    modulus_q <= modulus_i;
    mu_q <= mu_i;
    chunks_q <= chunks_i;
  end

  assign drain_value_o = drain_value_q;

  // PAIR ADD
  // Both values are below 2^21 + 3 * 2^10, so their low bits and the folds of bits 21:20 stay
  // inside the reducer's input.
  function automatic logic [RED_IN_W-1:0] pair_sum(input logic [RED_IN_W-1:0] own,
                                                   input logic [RED_IN_W-1:0] partner,
                                                   input logic [2:0][FOLD_W-1:0] fold);
    logic [1:0][  FOLD_W-1:0] high;
    logic [1:0][RED_IN_W-1:0] value;
    value = {partner, own};
    for (int unsigned i = 0; i < 2; i++) begin
      unique case (value[i][RED_IN_W-1:FOLD_SHIFT])
        2'd1: high[i] = fold[0];
        2'd2: high[i] = fold[1];
        2'd3: high[i] = fold[2];
        default: high[i] = '0;
      endcase
    end
    return RED_IN_W'(own[FOLD_SHIFT-1:0]) + RED_IN_W'(partner[FOLD_SHIFT-1:0]) +
        RED_IN_W'(high[0]) + RED_IN_W'(high[1]);
  endfunction

  logic [1:0] red_in_valid;
  logic [1:0][RED_IN_W-1:0] red_in;

  if (PAIRS) begin : g_pair_add
    logic [1:0] own_valid_q, sum_valid_q;
    logic [1:0][RED_IN_W-1:0] own_q, partner_q, sum_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        own_valid_q <= '0;
        sum_valid_q <= '0;
      end else begin
        own_valid_q <= drain_valid_q;
        sum_valid_q <= own_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      own_q <= drain_value_q;
      partner_q <= partner_i;
      for (int unsigned h = 0; h < 2; h++) sum_q[h] <= pair_sum(own_q[h], partner_q[h], fold_q[h]);
    end

    // The one-row mode skips the two stages, so its drain keeps its cycles. The mode of a half
    // holds from the pass start until its last column is written back.
    for (genvar h = 0; h < 2; h++) begin : g_pick
      assign red_in_valid[h] = pair_i[h] ? sum_valid_q[h] : drain_valid_q[h];
      assign red_in[h] = pair_i[h] ? sum_q[h] : drain_value_q[h];
    end
  end else begin : g_no_pair_add
    logic unused_pair;
    assign unused_pair = ^{partner_i, pair_i};
    assign red_in_valid = drain_valid_q;
    assign red_in = drain_value_q;
  end

  for (genvar h = 0; h < 2; h++) begin : g_reduce
    cel_arith_barrett #(
        .TAG_W(1)
    ) u_reduce (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (red_in_valid[h]),
        .value_i  (red_in[h]),
        .modulus_i(modulus_q[h]),
        .mu_i     (mu_q[h]),
        .tag_i    (1'b0),
        .valid_o  (red_valid_o[h]),
        .value_o  (red_o[h]),
        .tag_o    ()
    );
  end

endmodule
