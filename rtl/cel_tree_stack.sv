// Shift stack of tree nodes with the top two entries in fixed places.
module cel_tree_stack
  import cel_pkg::*;
#(
    parameter int unsigned WIDTH   = SEED_W,
    parameter int unsigned DEPTH   = 10,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,         // empty and zero every entry
    input  logic                  reset_i,         // empty only
    input  logic                  push_i,
    input  logic                  pop_i,
    input  logic                  merge_i,         // pop two, push one
    input  logic [NODE_IDX_W-1:0] idx_i,
    input  logic [     WIDTH-1:0] value_i,
    output logic [NODE_IDX_W-1:0] top_idx_o,
    output logic [     WIDTH-1:0] top_value_o,
    output logic [NODE_IDX_W-1:0] second_idx_o,
    output logic [     WIDTH-1:0] second_value_o,
    output logic [   COUNT_W-1:0] count_o,
    output logic                  full_o
);
  `include "cel_assert.svh"

  logic [NODE_IDX_W-1:0] idx_q[DEPTH];
  logic [WIDTH-1:0] value_q[DEPTH];
  logic [COUNT_W-1:0] count_q;

  assign full_o = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;
  assign top_idx_o = idx_q[0];
  assign top_value_o = value_q[0];
  assign second_idx_o = idx_q[1];
  assign second_value_o = value_q[1];

  // ENTRIES
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int unsigned k = 0; k < DEPTH; k++) begin
        idx_q[k]   <= '0;
        value_q[k] <= '0;
      end
    end else if (push_i) begin
      idx_q[0]   <= idx_i;
      value_q[0] <= value_i;
      for (int unsigned k = 1; k < DEPTH; k++) begin
        idx_q[k]   <= idx_q[k-1];
        value_q[k] <= value_q[k-1];
      end
    end else if (pop_i) begin
      for (int unsigned k = 0; k + 1 < DEPTH; k++) begin
        idx_q[k]   <= idx_q[k+1];
        value_q[k] <= value_q[k+1];
      end
      idx_q[DEPTH-1]   <= '0;
      value_q[DEPTH-1] <= '0;
    end else if (merge_i) begin
      idx_q[0]   <= idx_i;
      value_q[0] <= value_i;
      for (int unsigned k = 1; k + 1 < DEPTH; k++) begin
        idx_q[k]   <= idx_q[k+1];
        value_q[k] <= value_q[k+1];
      end
      idx_q[DEPTH-1]   <= '0;
      value_q[DEPTH-1] <= '0;
    end
  end

  // FILL LEVEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i || reset_i) begin
      count_q <= '0;
    end else if (push_i && !full_o) begin
      count_q <= count_q + 1'b1;
    end else if (pop_i && (count_q != '0)) begin
      count_q <= count_q - 1'b1;
    end else if (merge_i && (count_q >= COUNT_W'(2))) begin
      count_q <= count_q - 1'b1;
    end
  end

  // ASSERTIONS
  `CEL_ASSERT(StackOneOp, $onehot0({push_i, pop_i, merge_i}))
  `CEL_ASSERT(StackCountRange, count_q <= COUNT_W'(DEPTH))
endmodule
