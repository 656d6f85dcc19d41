// Five-stage Barrett reduction of a 22-bit value by a runtime modulus below 2^10.
module cel_arith_barrett
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic [RED_IN_W-1:0] value_i,
    input  logic [  ELEM_W-1:0] modulus_i,
    input  logic [RED_MU_W-1:0] mu_i,
    input  logic [   TAG_W-1:0] tag_i,
    output logic                valid_o,
    output logic [  ELEM_W-1:0] value_o,
    output logic [   TAG_W-1:0] tag_o
);
  `include "cel_assert.svh"

  // x mu is taken as products of 11-bit halves of x and 7-bit parts of mu, which keeps every
  // multiplier and its carry chain short.
  localparam int unsigned MU_PART_W = 7;
  localparam int unsigned MU_PARTS = RED_MU_W / MU_PART_W;
  localparam int unsigned X_PART_W = RED_IN_W / 2;
  localparam int unsigned PART_PROD_W = X_PART_W + MU_PART_W;
  localparam int unsigned PART_SUM_W = RED_IN_W + MU_PART_W;
  localparam int unsigned QUOT_W = RED_IN_W - 1;  // x / q for q >= 3
  localparam int unsigned REM_W = ELEM_W + 2;  // x - qe q < 2q
  localparam int unsigned STAGES = RED_STAGES;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][TAG_W-1:0] tag_q;
  logic [STAGES-2:0][ELEM_W-1:0] modulus_q;
  logic [STAGES-3:0][REM_W-1:0] low_q;
  logic [MU_PARTS-1:0][1:0][PART_PROD_W-1:0] prod_q;
  logic [MU_PARTS-1:0][PART_SUM_W-1:0] part_q;
  logic [QUOT_W-1:0] quot_q;
  logic [REM_W-1:0] rem_q;
  logic [ELEM_W-1:0] result_q;

  logic [RED_IN_W+RED_MU_W-1:0] prod_sum;
  logic [REM_W-1:0] quot_times_q;
  logic [REM_W-1:0] rem_d;

  // VALID AND TAG PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[STAGES-2:0], tag_i};
    modulus_q <= {modulus_q[STAGES-3:0], modulus_i};
    low_q <= {low_q[STAGES-4:0], value_i[REM_W-1:0]};
  end

  // STAGE 1: products of the parts of x and mu
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < MU_PARTS; i++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        prod_q[i][h] <= value_i[h*X_PART_W+:X_PART_W] * mu_i[i*MU_PART_W+:MU_PART_W];
      end
    end
  end

  // STAGE 2: x times each part of mu
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < MU_PARTS; i++) begin
      part_q[i] <= PART_SUM_W'(prod_q[i][0]) + (PART_SUM_W'(prod_q[i][1]) << X_PART_W);
    end
  end

  // STAGE 3: quotient estimate, at most one below floor(x / q)
  always_comb begin
    prod_sum = '0;
    for (int unsigned i = 0; i < MU_PARTS; i++) begin
      prod_sum = prod_sum + ((RED_IN_W + RED_MU_W)'(part_q[i]) << (i * MU_PART_W));
    end
  end

  always_ff @(posedge clk_i) begin
    quot_q <= prod_sum[RED_SHIFT+:QUOT_W];
  end

  // STAGE 4: remainder below 2q, so the low bits suffice
  assign quot_times_q = REM_W'(quot_q[REM_W-1:0] * modulus_q[STAGES-3]);
  assign rem_d = low_q[STAGES-3] - quot_times_q;

  always_ff @(posedge clk_i) begin
    rem_q <= rem_d;
  end

  // STAGE 5: final correction
  always_ff @(posedge clk_i) begin
    result_q <= (rem_q >= REM_W'(modulus_q[STAGES-2])) ?
        ELEM_W'(rem_q - REM_W'(modulus_q[STAGES-2])) : ELEM_W'(rem_q);
  end

  assign valid_o = valid_q[STAGES-1];
  assign value_o = result_q;
  assign tag_o   = tag_q[STAGES-1];

  `CEL_ASSERT(BarrettRemainderRange,
              valid_q[STAGES-2] |-> (rem_q < 2 * REM_W'(modulus_q[STAGES-2])))
endmodule
