// Wait bound register held in three copies that repair one another.
module cel_csr_bound
  import cel_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               write_i,
    input  logic [BOUND_W-1:0] wdata_i,
    output logic [BOUND_W-1:0] bound_o,
    // a copy differed from the other two and was written back
    output logic               corrected_o
);
  `include "cel_assert.svh"

  // three copies, kept apart so that synthesis does not merge them
  (* keep *)
  logic [2:0][BOUND_W-1:0] copy_q;
  logic [BOUND_W-1:0] vote;
  logic [BOUND_W-1:0] written;

  // bitwise majority of the three copies
  assign vote = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);
  assign written = (wdata_i < BOUND_FLOOR) ? BOUND_FLOOR : wdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= {3{BOUND_RESET}};
    end else if (write_i) begin
      copy_q <= {3{written}};
    end else begin
      copy_q <= {3{vote}};
    end
  end

  // A write in the cycle of a repair still counts the repair, because the
  // upset happened before the write replaced it.
  assign corrected_o = (copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2]);

  // Two copies upset in the same bit can pull the vote below the floor, so
  // the value in use is held at the floor as well.
  assign bound_o = (vote < BOUND_FLOOR) ? BOUND_FLOOR : vote;

  // ASSERTIONS
  `CEL_ASSERT(BoundAtLeastFloor, bound_o >= BOUND_FLOOR)
endmodule
