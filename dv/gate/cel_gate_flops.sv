// Flop cells of the kit with their state in a variable the simulator's VPI can write.

// The kit's models keep the state inside a primitive, where a deposit does not
// hold, so the gate-level fault build reads these in their place. Names and
// pins are those of the kit's cells, and so is the function: a rising-edge
// flop with an active-low asynchronous clear.
module sg13g2_dfrbpq_1 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B
);
  logic state_q  /*verilator public_flat_rw*/;

  always_ff @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) state_q <= 1'b0;
    else state_q <= D;
  end

  assign Q = state_q;
endmodule

module sg13g2_dfrbpq_2 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B
);
  logic state_q  /*verilator public_flat_rw*/;

  always_ff @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) state_q <= 1'b0;
    else state_q <= D;
  end

  assign Q = state_q;
endmodule
