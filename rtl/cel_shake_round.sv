// One Keccak-f[1600] round, lane x + 5y at bits [64(x + 5y) +: 64].
module cel_shake_round
  import cel_shake_pkg::*;
(
    input  logic [    STATE_W-1:0] state_i,
    input  logic [ROUND_IDX_W-1:0] round_i,
    output logic [    STATE_W-1:0] state_o
);

  logic [LANE_W-1:0] lane    [KECCAK_LANES];
  logic [LANE_W-1:0] column  [           5];
  logic [LANE_W-1:0] mix     [           5];
  logic [LANE_W-1:0] theta   [KECCAK_LANES];
  logic [LANE_W-1:0] permuted[KECCAK_LANES];
  logic [LANE_W-1:0] chi     [KECCAK_LANES];

  function automatic logic [LANE_W-1:0] rotate(input logic [LANE_W-1:0] value,
                                               input int unsigned amount);
    if (amount == 0) return value;
    return (value << amount) | (value >> (LANE_W - amount));
  endfunction

  always_comb begin
    for (int i = 0; i < KECCAK_LANES; i++) lane[i] = state_i[LANE_W*i+:LANE_W];

    // THETA
    for (int x = 0; x < 5; x++) begin
      column[x] = lane[x] ^ lane[x+5] ^ lane[x+10] ^ lane[x+15] ^ lane[x+20];
    end
    for (int x = 0; x < 5; x++) begin
      mix[x] = column[(x+4)%5] ^ rotate(column[(x+1)%5], 1);
    end
    for (int i = 0; i < KECCAK_LANES; i++) theta[i] = lane[i] ^ mix[i%5];

    // RHO AND PI
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        permuted[y+5*((2*x+3*y)%5)] = rotate(theta[x+5*y], KECCAK_RHO[x+5*y]);
      end
    end

    // CHI
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        chi[x+5*y] = permuted[x+5*y] ^ (~permuted[(x+1)%5+5*y] & permuted[(x+2)%5+5*y]);
      end
    end

    // IOTA
    for (int r = 0; r < KECCAK_ROUNDS_TOTAL; r++) begin
      if (round_i == ROUND_IDX_W'(r)) chi[0] = chi[0] ^ KECCAK_RC[r];
    end

    for (int i = 0; i < KECCAK_LANES; i++) state_o[LANE_W*i+:LANE_W] = chi[i];
  end

endmodule
