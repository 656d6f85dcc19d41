// Two-port RAM wrapper (one write, one read port): flops up to 4 Kbit, SG13G2 macros above.
module cel_ram_2p #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);
  `include "cel_assert.svh"
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
  localparam int unsigned TILE_W = (WIDTH <= 16) ? 16 : 32;
  localparam int unsigned TILE_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [BANKS-1:0][TILES*TILE_W-1:0] bank_rdata;
    logic [TILES*TILE_W-1:0] wdata_wide;
    logic [BANK_W-1:0] wbank;
    logic [BANK_W-1:0] rbank;
    logic [BANK_W-1:0] rbank_q;

    assign wdata_wide = (TILES * TILE_W)'(wdata_i);
    if (BANKS > 1) begin : g_banks
      assign wbank = BANK_W'(waddr_i >> TILE_ADDR_W);
      assign rbank = BANK_W'(raddr_i >> TILE_ADDR_W);
    end else begin : g_one_bank
      assign wbank = '0;
      assign rbank = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar w = 0; w < TILES; w++) begin : g_tile
        cel_sram_2p_tile #(
            .WIDTH(TILE_W),
            .DEPTH(TILE_DEPTH)
        ) u_tile (
            .clk_i  (clk_i),
            .we_i   (we_i && (wbank == BANK_W'(b))),
            .waddr_i(TILE_ADDR_W'(waddr_i)),
            .wdata_i(wdata_wide[w*TILE_W+:TILE_W]),
            .re_i   (re_i && (rbank == BANK_W'(b))),
            .raddr_i(TILE_ADDR_W'(raddr_i)),
            .rdata_o(bank_rdata[b][w*TILE_W+:TILE_W])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rbank_q <= rbank;
    end

    // A select past the last bank reads zero, so no read leaves the array.
    logic [WIDTH-1:0] bank_word;

    always_comb begin
      bank_word = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (rbank_q == BANK_W'(b)) bank_word = WIDTH'(bank_rdata[b]);
      end
    end

    assign rdata_o = bank_word;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The wrapper has no reset port. This flag stands in for the reset that the
  // assertion macros expect, so the checks start after the first clock edge,
  // once the callers' own reset has taken effect.
  logic rst_ni;
  always_ff @(posedge clk_i) rst_ni <= 1'b1;
`endif

  `CEL_ASSERT(RamWriteKnown, we_i |-> !$isunknown(waddr_i))
  `CEL_ASSERT(RamReadKnown, re_i |-> !$isunknown(raddr_i))
  `CEL_ASSERT(RamWriteRange, we_i |-> (32'(waddr_i) < DEPTH))
  `CEL_ASSERT(RamReadRange, re_i |-> (32'(raddr_i) < DEPTH))
  // The macros have no conflict handling, so a read of the word written in
  // the same cycle would return undefined data there.
  `CEL_ASSERT(RamNoCollision, !(we_i && re_i && (waddr_i == raddr_i)))
endmodule
