// Bus watchdog: one bounded wait count per AXI channel and ID, and the stall it declares.
module cel_dma_watch
  import cel_pkg::*;
#(
    parameter int unsigned WAITS = 7
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // never below BOUND_FLOOR
    input  logic [BOUND_W-1:0] bound_i,
    // a transfer waits on the subordinate, and the handshake it waits for
    input  logic [  WAITS-1:0] wait_i,
    input  logic [  WAITS-1:0] move_i,
    // a count has reached the bound's floor, so a stall may come at the next edge
    output logic               at_floor_o,
    // sticky until reset
    output logic               stall_o
);
  `include "cel_assert.svh"

  // WAIT COUNTS
  // A count that fails its parity starts again from zero, so an upset never
  // declares a stall early and delays one by a bound at most.
  logic [WAITS-1:0][BOUND_W-1:0] count_q;
  logic [WAITS-1:0]              parity_q;
  logic [WAITS-1:0]              count_error;
  logic [WAITS-1:0]              at_floor;
  logic [WAITS-1:0]              expired;

  for (genvar w = 0; w < WAITS; w++) begin : gen_count
    assign count_error[w] = (^count_q[w]) != parity_q[w];
    assign expired[w] = wait_i[w] && !move_i[w] && !count_error[w] && (count_q[w] >= bound_i);
    assign at_floor[w] = (count_q[w] >= BOUND_FLOOR);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[w]  <= '0;
        parity_q[w] <= 1'b0;
      end else if (!wait_i[w] || move_i[w] || count_error[w]) begin
        count_q[w]  <= '0;
        parity_q[w] <= 1'b0;
      end else if (count_q[w] < bound_i) begin
        count_q[w]  <= count_q[w] + 1'b1;
        parity_q[w] <= ^(count_q[w] + 1'b1);
      end
    end
  end

  // STALL
  // Three copies that vote and repair, so one upset neither declares a stall
  // nor clears one.
  (* keep *)
  logic [2:0] stall_q;  // three voting copies
  logic       stall_vote;

  assign stall_vote = (stall_q[0] && stall_q[1]) || (stall_q[1] && stall_q[2]) ||
      (stall_q[0] && stall_q[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_q <= '0;
    else stall_q <= {3{stall_vote || (expired != '0)}};
  end

  assign stall_o = stall_vote;

  // The floor is compared instead of the bound itself, so the flag comes from
  // the count registers alone and not from the late bound, and it still rises
  // in every cycle before a stall, also after a write that lowers the bound.
  assign at_floor_o = (at_floor != '0);

  // ASSERTIONS
  `CEL_ASSERT(StallSticky, stall_o |=> stall_o)
  `CEL_ASSERT(BoundFloor, bound_i >= BOUND_FLOOR)
  `CEL_ASSERT(StallAfterFloor, $rose(stall_o) |-> $past(at_floor_o))
endmodule
