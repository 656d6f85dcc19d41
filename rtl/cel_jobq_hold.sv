// Register kept as a copy pair with parity on the first copy, repaired from the good copy.
module cel_jobq_hold #(
    parameter int unsigned             WIDTH = 8,
    parameter logic        [WIDTH-1:0] RESET = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             load_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             error_o
);
  `include "cel_assert.svh"

  // copies kept apart in synthesis
  (* keep *)
  logic [WIDTH-1:0] value_q;
  (* keep *)
  logic             parity_q;
  (* keep *)
  logic [WIDTH-1:0] copy_q;
  logic             value_bad;
  logic [WIDTH-1:0] value_d;

  // CHECK
  // The parity tells which copy to trust, so one upset in either copy or in
  // the parity bit never changes the output.
  assign value_bad = (^value_q) != parity_q;
  assign q_o = value_bad ? copy_q : value_q;
  assign error_o = value_bad || (value_q != copy_q);

  // LOAD AND REPAIR
  assign value_d = load_i ? d_i : q_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q  <= RESET;
      parity_q <= ^RESET;
      copy_q   <= RESET;
    end else if (load_i || error_o) begin
      value_q  <= value_d;
      parity_q <= ^value_d;
      copy_q   <= value_d;
    end
  end

  // ASSERTIONS
  `CEL_ASSERT(HoldRepaired, (error_o && !load_i) |=> !error_o)
  `CEL_ASSERT(HoldLoaded, load_i |=> (q_o == $past(d_i)))
endmodule
