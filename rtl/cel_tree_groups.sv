// Round groups of the fast tree: bounds, and the group of one round.
module cel_tree_groups
  import cel_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        load_i,   // take the bounds of t_i
    input  logic [    T_W-1:0]          t_i,
    input  logic [ROUND_W-1:0]          round_i,
    output logic [        4:0][T_W-1:0] bound_o,  // first round of each group, bound 4 is t
    output logic [        1:0]          group_o,
    output logic                        first_o,  // round_i is the first of its group
    output logic                        last_o    // round_i is the last of its group
);
  `include "cel_assert.svh"

  logic [4:0][T_W-1:0] bound_q;
  logic [T_W-1:0] round_ext;
  logic [T_W-1:0] quarter;
  logic [T_W-1:0] rest;

  assign round_ext = T_W'(round_i);
  assign quarter = t_i >> 2;
  assign rest = T_W'(t_i[1:0]);

  // group g has floor(t/4) rounds, plus one for g < t mod 4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else if (load_i) begin
      bound_q[0] <= '0;
      bound_q[1] <= quarter + T_W'(rest != '0);
      bound_q[2] <= (quarter << 1) + (rest[1] ? T_W'(2) : T_W'(rest[0]));
      bound_q[3] <= quarter + (quarter << 1) + rest;
      bound_q[4] <= t_i;
    end
  end

  always_comb begin
    group_o = 2'd0;
    for (int unsigned g = 1; g < 4; g++) begin
      if (round_ext >= bound_q[g]) group_o = 2'(g);
    end
    first_o = (round_ext == bound_q[3'(group_o)]);
    last_o  = (round_ext + 1'b1 == bound_q[3'(group_o)+3'd1]);
  end

  assign bound_o = bound_q;

  // ASSERTIONS
  `CEL_ASSERT(GroupBoundsOrdered, (bound_q[1] <= bound_q[2]) && (bound_q[2] <= bound_q[3]))
endmodule
