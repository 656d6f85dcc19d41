// One-entry register at a stream input of cel_tree, with the ready of its consumer taken from flops.
module cel_tree_port #(
    parameter int unsigned WIDTH = 8,
    parameter bit          AHEAD = 1'b1  // take a beat while empty, before the consumer is ready
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             abort_i,      // abort at the port, for the ready only
    input  logic             kill_i,       // the abort a cycle later, as the unit sees it
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_o
);
  `include "cel_assert.svh"

  logic             valid_q;
  logic [WIDTH-1:0] data_q;
  logic             open;
  logic             take;

  // The register is open when it is empty or its beat leaves, so the port reaches only its
  // valid flop through one gate and the data register through none. Without AHEAD it opens
  // only while the consumer is ready, so the port's ready still says that the consumer waits
  // for a beat. A beat offered in the abort cycle is taken and then dropped with the
  // register's contents.
  assign open = AHEAD ? (!valid_q || out_ready_i) : out_ready_i;
  assign take = in_valid_i && open && !kill_i;
  assign in_ready_o = abort_i || (open && !kill_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= !kill_i && (take || (valid_q && !out_ready_i));
  end

  always_ff @(posedge clk_i) begin
    if (open) data_q <= in_i;
  end

  assign out_valid_o = valid_q;
  assign out_o = data_q;

  // ASSERTIONS
  `CEL_ASSERT_HANDSHAKE(PortOutHold, out_valid_o, out_ready_i, out_o, kill_i)
endmodule
