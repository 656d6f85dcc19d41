// Single-port RAM wrapper: flops up to 4 Kbit, SG13G2 macros above.
module cel_ram_1p #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);
  `include "cel_assert.svh"
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
  localparam int unsigned TILE_DEPTH = (DEPTH <= 256) ? 256 :
                                       (DEPTH <= 512) ? 512 :
                                       (DEPTH <= 1024) ? 1024 : 2048;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned TILES = (WIDTH + 63) / 64;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [BANKS-1:0][TILES*64-1:0] bank_rdata;
    logic [TILES*64-1:0] wdata_wide;
    logic [BANK_W-1:0] bank_sel;
    logic [BANK_W-1:0] bank_sel_q;
    logic [TILE_ADDR_W-1:0] tile_addr;

    assign wdata_wide = (TILES * 64)'(wdata_i);
    assign tile_addr  = TILE_ADDR_W'(addr_i);
    if (BANKS > 1) begin : g_banks
      assign bank_sel = BANK_W'(addr_i >> TILE_ADDR_W);
    end else begin : g_one_bank
      assign bank_sel = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar w = 0; w < TILES; w++) begin : g_tile
        cel_sram_1p_tile #(
            .DEPTH(TILE_DEPTH)
        ) u_tile (
            .clk_i  (clk_i),
            .req_i  (req_i && (bank_sel == BANK_W'(b))),
            .we_i   (we_i),
            .addr_i (tile_addr),
            .wdata_i(wdata_wide[w*64+:64]),
            .rdata_o(bank_rdata[b][w*64+:64])
        );
      end
    end

    // bank select follows the macro's one-cycle read latency
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) bank_sel_q <= bank_sel;
    end

    // A select past the last bank reads zero, so no read leaves the array.
    logic [WIDTH-1:0] bank_word;

    always_comb begin
      bank_word = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_sel_q == BANK_W'(b)) bank_word = WIDTH'(bank_rdata[b]);
      end
    end

    assign rdata_o = bank_word;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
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

  `CEL_ASSERT(RamCtrlKnown, req_i |-> !$isunknown({we_i, addr_i}))
  `CEL_ASSERT(RamAddrRange, req_i |-> (32'(addr_i) < DEPTH))
endmodule
