// Flags a state register whose value is not a distance-three code word.
module cel_d3_check
  import cel_pkg::*;
#(
    parameter int unsigned STATES = 16
) (
    input  logic [D3_W-1:0] state_i,
    output logic            illegal_o
);
  `include "cel_assert.svh"

  always_comb begin
    illegal_o = 1'b1;
    for (int unsigned i = 1; i < STATES; i++) begin
      if (state_i == D3_CODE[i]) illegal_o = 1'b0;
    end
  end

`ifndef SYNTHESIS
  // smallest distance between two legal codes
  function automatic int unsigned code_distance();
    int unsigned closest = D3_W;
    for (int unsigned i = 1; i < STATES; i++) begin
      for (int unsigned j = i + 1; j < STATES; j++) begin
        if ($countones(D3_CODE[i] ^ D3_CODE[j]) < closest) begin
          closest = $countones(D3_CODE[i] ^ D3_CODE[j]);
        end
      end
    end
    return closest;
  endfunction

  localparam int unsigned CODE_DISTANCE = code_distance();
`endif

  `CEL_ASSERT_COMB(D3CodesApart, state_i, (STATES <= $size(D3_CODE)) && (CODE_DISTANCE >= 3))
endmodule
