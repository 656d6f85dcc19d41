// Keccak-f[1600] state register with its absorb XOR and round datapath.
module cel_shake_core
  import cel_shake_pkg::*;
#(
    parameter int unsigned KECCAK_ROUNDS = 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  logic                   load_i,
    input  logic [    STATE_W-1:0] load_state_i,
    input  logic                   step_i,
    input  logic [ROUND_IDX_W-1:0] cycle_i,       // cycle within the permutation
    input  logic [ RATE_MAX_W-1:0] absorb_i,      // XORed into the rate lanes
    output logic [    STATE_W-1:0] state_o
);
  `include "cel_assert.svh"

  logic [STATE_W-1:0] state_q;
  logic [STATE_W-1:0] state_d;
  logic [STATE_W-1:0] rounds_out;

  // ROUNDS
  for (genvar r = 0; r < KECCAK_ROUNDS; r++) begin : g_round
    logic [ROUND_IDX_W-1:0] round_index;
    logic [    STATE_W-1:0] round_in;
    logic [    STATE_W-1:0] round_out;

    assign round_index = ROUND_IDX_W'(cycle_i * KECCAK_ROUNDS + r);
    if (r == 0) begin : g_first
      assign round_in = state_q ^ STATE_W'(absorb_i);
    end else begin : g_next
      assign round_in = g_round[r-1].round_out;
    end

    cel_shake_round u_round (
        .state_i(round_in),
        .round_i(round_index),
        .state_o(round_out)
    );
  end

  assign rounds_out = g_round[KECCAK_ROUNDS-1].round_out;

  // STATE
  always_comb begin
    state_d = state_q;
    if (load_i) state_d = load_state_i;
    else if (step_i) state_d = rounds_out;
  end

  // The state is data and is loaded at the start of every command, so it
  // carries no reset.
  always_ff @(posedge clk_i) begin
    if (enable_i) state_q <= state_d;
  end

  assign state_o = state_q;

  `CEL_ASSERT(CoreRoundsLegal, (KECCAK_ROUNDS == 1) || (KECCAK_ROUNDS == 2))
  `CEL_ASSERT(CoreCycleRange, step_i |-> (32'(cycle_i) < KECCAK_ROUNDS_TOTAL / KECCAK_ROUNDS))
endmodule
