// Two-entry register slice with a skid entry and a registered ready.
module cel_skid #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);
  `include "cel_assert.svh"

  // OUTPUT AND SKID ENTRIES
  logic             out_valid_q;
  logic [WIDTH-1:0] out_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_q;
  logic             ready_q;
  logic             out_valid_d;
  logic             skid_valid_d;
  logic             out_free;
  logic             in_take;

  assign out_free = !out_valid_q || out_ready_i;
  assign in_take = in_valid_i && ready_q;

  // The input reaches each register through one multiplexer only. The
  // output entry loads the input word whenever it is free and the skid entry
  // is empty, valid or not, and the skid entry samples the input while empty.
  assign out_valid_d = skid_valid_q || in_take || (out_valid_q && !out_ready_i);
  assign skid_valid_d = !out_ready_i && (skid_valid_q || (in_take && out_valid_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      skid_q <= '0;
    end else begin
      if (out_free) out_q <= skid_valid_q ? skid_q : in_data_i;
      if (!skid_valid_q) skid_q <= in_data_i;
    end
  end

  // Ready is low during reset and in the first cycle after it.
  assign in_ready_o  = ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_q;

  // ASSERTIONS
  `CEL_ASSERT_HANDSHAKE(SkidOutHold, out_valid_o, out_ready_i, out_data_o, 1'b0)
  `CEL_ASSERT(SkidReadyMeansRoom, ready_q |-> !skid_valid_q)
  `CEL_ASSERT(SkidOnlyBehindOutput, skid_valid_q |-> out_valid_q)
  `CEL_ASSERT(SkidReadyTracksRoom, $past(rst_ni) |-> (ready_q == !skid_valid_q))
  `CEL_ASSERT(SkidHoldsWord, (skid_valid_q && !out_ready_i) |=> (skid_valid_q && $stable(skid_q)))
  `CEL_ASSERT(SkidDrainsFirst, (skid_valid_q && out_ready_i) |=> (out_q == $past(skid_q)))
endmodule
