// Parity of a register group, held beside it and compared every cycle.
module cel_par_check #(
    parameter  int unsigned             WIDTH       = 8,
    parameter  int unsigned             GROUP_W     = 8,
    parameter  logic        [WIDTH-1:0] RESET_VALUE = '0,
    localparam int unsigned             GROUPS      = (WIDTH + GROUP_W - 1) / GROUP_W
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

  localparam int unsigned PAD_W = GROUPS * GROUP_W;

  function automatic logic [GROUPS-1:0] group_parity(input logic [WIDTH-1:0] value);
    logic [ PAD_W-1:0] padded;
    logic [GROUPS-1:0] parity;
    padded = PAD_W'(value);
    for (int unsigned g = 0; g < GROUPS; g++) parity[g] = ^padded[g*GROUP_W+:GROUP_W];
    return parity;
  endfunction

  localparam logic [GROUPS-1:0] RESET_PARITY = group_parity(RESET_VALUE);

  (* keep *)
  logic [GROUPS-1:0] parity_q;

  // The group is recomputed from its own registers, so an upset survives
  // only one cycle in the parity: the compare runs in every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_q <= RESET_PARITY;
    else parity_q <= group_parity(d_i);
  end

  assign error_o = check_i && (group_parity(q_i) != parity_q);

  `CEL_ASSERT(ParCheckGroups, GROUPS >= 1)
endmodule
