// Key slot storage: seed words and syndrome words in RAMs with SECDED.
module cel_keys_mem #(
    parameter  int unsigned SEED_DEPTH  = 64,
    parameter  int unsigned S_DEPTH     = 256,
    parameter  int unsigned S_DATA_W    = 40,
    localparam int unsigned SEED_ADDR_W = $clog2(SEED_DEPTH),
    localparam int unsigned S_ADDR_W    = $clog2(S_DEPTH)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // seed words: seed_sk, then seed_pk, of every slot
    input  logic                   seed_req_i,
    input  logic                   seed_we_i,
    input  logic [SEED_ADDR_W-1:0] seed_addr_i,
    input  logic [           63:0] seed_wdata_i,
    output logic [           63:0] seed_rdata_o,
    output logic                   seed_single_o,
    output logic                   seed_double_o,
    // syndrome words of four elements
    input  logic                   s_req_i,
    input  logic                   s_we_i,
    input  logic [   S_ADDR_W-1:0] s_addr_i,
    input  logic [   S_DATA_W-1:0] s_wdata_i,
    output logic [   S_DATA_W-1:0] s_rdata_o,
    output logic                   s_single_o,
    output logic                   s_double_o
);
  `include "cel_assert.svh"

  localparam int unsigned SEED_CHECK_W = cel_secded_pkg::hamming_bits(64) + 1;
  localparam int unsigned S_CHECK_W = cel_secded_pkg::hamming_bits(S_DATA_W) + 1;

  logic [      SEED_CHECK_W-1:0] seed_wcheck;
  logic [   64+SEED_CHECK_W-1:0] seed_rword;
  logic [         S_CHECK_W-1:0] s_wcheck;
  logic [S_DATA_W+S_CHECK_W-1:0] s_rword;

  // SEED WORDS
  cel_secded_enc #(
      .DATA_W(64)
  ) u_seed_enc (
      .data_i (seed_wdata_i),
      .check_o(seed_wcheck)
  );

  cel_ram_1p #(
      .WIDTH(64 + SEED_CHECK_W),
      .DEPTH(SEED_DEPTH)
  ) u_seed_ram (
      .clk_i  (clk_i),
      .req_i  (seed_req_i),
      .we_i   (seed_we_i),
      .addr_i (seed_addr_i),
      .wdata_i({seed_wcheck, seed_wdata_i}),
      .rdata_o(seed_rword)
  );

  cel_secded_dec #(
      .DATA_W(64)
  ) u_seed_dec (
      .data_i  (seed_rword[63:0]),
      .check_i (seed_rword[64+:SEED_CHECK_W]),
      .data_o  (seed_rdata_o),
      .single_o(seed_single_o),
      .double_o(seed_double_o)
  );

  // SYNDROME WORDS
  cel_secded_enc #(
      .DATA_W(S_DATA_W)
  ) u_s_enc (
      .data_i (s_wdata_i),
      .check_o(s_wcheck)
  );

  cel_ram_1p #(
      .WIDTH(S_DATA_W + S_CHECK_W),
      .DEPTH(S_DEPTH)
  ) u_s_ram (
      .clk_i  (clk_i),
      .req_i  (s_req_i),
      .we_i   (s_we_i),
      .addr_i (s_addr_i),
      .wdata_i({s_wcheck, s_wdata_i}),
      .rdata_o(s_rword)
  );

  cel_secded_dec #(
      .DATA_W(S_DATA_W)
  ) u_s_dec (
      .data_i  (s_rword[S_DATA_W-1:0]),
      .check_i (s_rword[S_DATA_W+:S_CHECK_W]),
      .data_o  (s_rdata_o),
      .single_o(s_single_o),
      .double_o(s_double_o)
  );

  `CEL_ASSERT(KeysMemSeedAddr, seed_req_i |-> (32'(seed_addr_i) < SEED_DEPTH))
  `CEL_ASSERT(KeysMemSAddr, s_req_i |-> (32'(s_addr_i) < S_DEPTH))
endmodule
