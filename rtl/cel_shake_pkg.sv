// Keccak-f[1600] sizes, sponge phases and round constants shared by the cel_shake submodules.
package cel_shake_pkg;

  // ---------------------------------------------------------------------------
  // STATE LAYOUT
  // ---------------------------------------------------------------------------
  localparam int unsigned LANE_W = 64;
  localparam int unsigned KECCAK_LANES = 25;
  localparam int unsigned STATE_W = LANE_W * KECCAK_LANES;
  localparam int unsigned KECCAK_ROUNDS_TOTAL = 24;
  localparam int unsigned ROUND_IDX_W = 5;

  // ---------------------------------------------------------------------------
  // RATES
  // ---------------------------------------------------------------------------
  localparam int unsigned RATE128_BYTES = 168;
  localparam int unsigned RATE256_BYTES = 136;
  localparam int unsigned RATE128_WORDS = RATE128_BYTES / 8;
  localparam int unsigned RATE256_WORDS = RATE256_BYTES / 8;
  localparam int unsigned RATE_MAX_WORDS = RATE128_WORDS;
  localparam int unsigned RATE_MAX_W = RATE_MAX_WORDS * LANE_W;
  localparam int unsigned WORD_IDX_W = 5;
  localparam int unsigned ABSORB_WORDS = RATE_MAX_WORDS + 1;  // one word of overflow
  localparam int unsigned POS_W = 8;  // byte position 0..ABSORB_WORDS*8-1
  localparam int unsigned SQUEEZE_LEN_W = 17;  // len0 + len1

  // ---------------------------------------------------------------------------
  // SPONGE PHASES
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_ABSORB  = 3'd1,
    PH_TAIL    = 3'd2,  // domain value and first pad byte
    PH_FINAL   = 3'd3,  // last block waits for the core
    PH_SQUEEZE = 3'd4,
    PH_SAVE    = 3'd5   // suspend into a context
  } sponge_phase_e;

  // ---------------------------------------------------------------------------
  // PADDING
  // ---------------------------------------------------------------------------
  localparam logic [7:0] PAD_FIRST = 8'h1F;  // SHAKE suffix and first pad bit
  localparam logic [7:0] PAD_LAST = 8'h80;

  // ---------------------------------------------------------------------------
  // ROUND CONSTANTS
  // ---------------------------------------------------------------------------
  localparam logic [LANE_W-1:0] KECCAK_RC[KECCAK_ROUNDS_TOTAL] = '{
      64'h0000000000000001,
      64'h0000000000008082,
      64'h800000000000808A,
      64'h8000000080008000,
      64'h000000000000808B,
      64'h0000000080000001,
      64'h8000000080008081,
      64'h8000000000008009,
      64'h000000000000008A,
      64'h0000000000000088,
      64'h0000000080008009,
      64'h000000008000000A,
      64'h000000008000808B,
      64'h800000000000008B,
      64'h8000000000008089,
      64'h8000000000008003,
      64'h8000000000008002,
      64'h8000000000000080,
      64'h000000000000800A,
      64'h800000008000000A,
      64'h8000000080008081,
      64'h8000000000008080,
      64'h0000000080000001,
      64'h8000000080008008
  };

  // rho rotation of lane x + 5y
  localparam int unsigned KECCAK_RHO[KECCAK_LANES] = '{
      0,
      1,
      62,
      28,
      27,
      36,
      44,
      6,
      55,
      20,
      3,
      10,
      43,
      25,
      39,
      41,
      45,
      15,
      21,
      8,
      18,
      2,
      61,
      56,
      14
  };

endpackage
