// Complement of a register group, held beside it and compared every cycle.
module cel_cpl_check #(
    parameter int unsigned             WIDTH       = 8,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // next value of the group, taken every cycle
    input  logic [WIDTH-1:0] d_i,
    // the group's registers
    input  logic [WIDTH-1:0] q_i,
    input  logic             check_i,
    output logic             error_o
);
  `include "cel_assert.svh"

  (* keep *)
  logic [WIDTH-1:0] copy_q;

  // The copy takes the inverted next value, so no logic sits behind the next
  // value of the group and the copy can never be merged with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) copy_q <= ~RESET_VALUE;
    else copy_q <= ~d_i;
  end

  assign error_o = check_i && (q_i != ~copy_q);

  `CEL_ASSERT(CplCheckWidth, WIDTH >= 1)
endmodule
