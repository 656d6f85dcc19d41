// Flags a state register whose value is not a distance-three code word.
module cel_d3_check
  import cel_pkg::*;
#(
    parameter int unsigned STATES = 16
) (
    input  logic [D3_W-1:0] state_i,
    output logic            illegal_o
);
  always_comb begin
    illegal_o = 1'b1;
    for (int unsigned i = 1; i < STATES; i++) begin
      if (state_i == D3_CODE[i]) illegal_o = 1'b0;
    end
  end
endmodule
