// Random numbers and the background memory pattern shared by the DMA and job queue testbenches.
package tb_axi_pkg;

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
  endfunction

  // xorshift64*, so every simulator draws the same sequence for a seed
  function automatic int unsigned rnd();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return int'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd_range(input int unsigned lo, input int unsigned hi);
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  // bytes never written read back as a hash of their address
  function automatic logic [7:0] pattern(input logic [39:0] addr);
    logic [63:0] x;
    x = {24'h0, addr} * 64'hD6E8_FEB8_6659_FD93;
    x ^= x >> 29;
    return x[7:0] ^ x[37:30];
  endfunction

endpackage
