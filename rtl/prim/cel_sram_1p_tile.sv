// One SG13G2 single-port SRAM macro of 64-bit words, picked by depth.
module cel_sram_1p_tile #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [      63:0] wdata_i,
    output logic [      63:0] rdata_o
);
  `include "cel_assert.svh"

  // MACRO SELECTION
  if (DEPTH == 256) begin : g_256
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({64{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (DEPTH == 512) begin : g_512
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({64{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (DEPTH == 1024) begin : g_1024
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({64{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_2048
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({64{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The tile has no reset port. This flag stands in for the reset that the
  // assertion macros expect, so the checks start after the first clock edge,
  // once the callers' own reset has taken effect.
  logic rst_ni;
  always_ff @(posedge clk_i) rst_ni <= 1'b1;
`endif

  `CEL_ASSERT(TileCtrlKnown, req_i |-> !$isunknown({we_i, addr_i}))
endmodule
