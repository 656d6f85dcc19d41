// One lane: two groups of 16 multiply-accumulate columns and their reducers.
module cel_arith_lane
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned ACC_SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // row chunk and broadcast element, registered here
    input  logic                                                   mac_valid_i,
    input  logic  [           1:0]                                 mac_half_i,
    input  logic                                                   mac_first_i,
    input  logic  [ACC_SLOT_W-1:0]                                 mac_slot_i,
    input  elem_t                                                  mac_elem_i,
    input  elem_t [           1:0][COLS_PER_GROUP-1:0]             mac_row_i,
    // 2^20 mod q times 1, 2 and 3, per half
    input  logic  [           1:0][               2:0][ELEM_W+1:0] fold_i,
    // drain of one column of every group
    input  logic                                                   drain_valid_i,
    input  logic  [           1:0]                                 drain_half_i,
    input  logic  [ACC_SLOT_W-1:0]                                 drain_slot_i,
    input  logic  [     COL_W-1:0]                                 drain_col_i,
    input  logic  [           1:0][        ELEM_W-1:0]             modulus_i,
    input  logic  [           1:0][      RED_MU_W-1:0]             mu_i,
    output logic                                                   red_valid_o,
    output elem_t [           1:0]                                 red_o
);
  localparam int unsigned FOLD_W = ELEM_W + 2;
  localparam int unsigned COPY_COLS = 4;  // accumulator columns per copy of the slot select
  localparam int unsigned COPIES = COLS_PER_GROUP / COPY_COLS;

  logic                                                                         row_valid_q;
  logic  [           1:0]                                                       row_half_q;
  logic                                                                         row_first_q;
  logic  [ACC_SLOT_W-1:0]                                                       row_slot_q;
  elem_t                                                                        row_elem_q;
  elem_t [           1:0][COLS_PER_GROUP-1:0]                                   row_q;

  logic                                                                         prod_valid_q;
  logic  [           1:0]                                                       prod_half_q;
  logic  [           1:0][COLS_PER_GROUP-1:0][        PROD_W-1:0]               prod_q;

  // One copy of the slot and first-row flags per four columns of a half. They are kept
  // apart because synthesis joined the equal copies of all lanes into one net.
  (* keep *)logic  [           1:0][        COPIES-1:0]                                   prod_first_q;
  (* keep *)logic  [           1:0][        COPIES-1:0][    ACC_SLOT_W-1:0]               prod_slot_q;

  // Local copies of the reduction constants, kept apart for the same reason.
  (* keep *)logic  [           1:0][               2:0][        FOLD_W-1:0]               fold_q;
  (* keep *)logic  [           1:0][        ELEM_W-1:0]                                   modulus_q;
  (* keep *)logic  [           1:0][      RED_MU_W-1:0]                                   mu_q;

  logic  [           1:0][         SLOTS-1:0][COLS_PER_GROUP-1:0][RED_IN_W-1:0] acc_q;

  logic  [           1:0]                                                       drain_valid_q;
  logic  [           1:0][      RED_IN_W-1:0]                                   drain_value_q;
  logic  [           1:0]                                                       red_valid;

  // CONTROL PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q   <= 1'b0;
      prod_valid_q  <= 1'b0;
      drain_valid_q <= '0;
    end else begin
      row_valid_q   <= mac_valid_i;
      prod_valid_q  <= row_valid_q;
      drain_valid_q <= {2{drain_valid_i}} & drain_half_i;
    end
  end

  // ROW REGISTER
  always_ff @(posedge clk_i) begin
    if (mac_valid_i) begin
      row_half_q <= mac_half_i;
      row_first_q <= mac_first_i;
      row_slot_q <= mac_slot_i;
      row_elem_q <= mac_elem_i;
      row_q <= mac_row_i;
    end
  end

  // MULTIPLY
  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      prod_half_q  <= row_half_q;
      prod_first_q <= {2 * COPIES{row_first_q}};
      prod_slot_q  <= {2 * COPIES{row_slot_q}};
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned c = 0; c < COLS_PER_GROUP; c++) begin
          prod_q[h][c] <= row_elem_q * row_q[h][c];
        end
      end
    end
  end

  // ACCUMULATE
  // Bits 21:20 of an accumulator are folded back as multiples of 2^20 mod q,
  // which keeps every accumulator below 2^21 + 3 * 2^10.
  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (prod_half_q[h]) begin
          for (int unsigned c = 0; c < COLS_PER_GROUP; c++) begin
            logic [RED_IN_W-1:0] old;
            logic [  FOLD_W-1:0] fold;
            old = acc_q[h][prod_slot_q[h][c/COPY_COLS]][c];
            unique case (old[RED_IN_W-1:FOLD_SHIFT])
              2'd1: fold = fold_q[h][0];
              2'd2: fold = fold_q[h][1];
              2'd3: fold = fold_q[h][2];
              default: fold = '0;
            endcase
            if (prod_first_q[h][c/COPY_COLS]) begin
              acc_q[h][prod_slot_q[h][c/COPY_COLS]][c] <= RED_IN_W'(prod_q[h][c]);
            end else begin
              acc_q[h][prod_slot_q[h][c/COPY_COLS]][c] <= RED_IN_W'(prod_q[h][c]) +
                  RED_IN_W'(old[FOLD_SHIFT-1:0]) + RED_IN_W'(fold);
            end
          end
        end
      end
    end
  end

  // CONSTANTS
  // They are stable from the cycle after a pass starts, and the first accumulate comes later.
  always_ff @(posedge clk_i) begin
    fold_q <= fold_i;
    modulus_q <= modulus_i;
    mu_q <= mu_i;
  end

  // DRAIN
  always_ff @(posedge clk_i) begin
    if (drain_valid_i) begin
      for (int unsigned h = 0; h < 2; h++) begin
        drain_value_q[h] <= acc_q[h][drain_slot_i][drain_col_i];
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_reduce
    cel_arith_barrett #(
        .TAG_W(1)
    ) u_reduce (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (drain_valid_q[h]),
        .value_i  (drain_value_q[h]),
        .modulus_i(modulus_q[h]),
        .mu_i     (mu_q[h]),
        .tag_i    (1'b0),
        .valid_o  (red_valid[h]),
        .value_o  (red_o[h]),
        .tag_o    ()
    );
  end

  assign red_valid_o = |red_valid;
endmodule
