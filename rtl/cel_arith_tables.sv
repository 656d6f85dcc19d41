// Per-set reduction constants and g^x tables, with their load and the sweep after reset.
module cel_arith_tables
  import cel_pkg::*;
  import cel_arith_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // descriptor load from cel_csr
    input  logic                                            load_valid_i,
    output logic                                            load_ready_o,
    input  logic       [        SET_W-1:0]                  load_set_i,
    input  set_desc_t                                       load_desc_i,
    output logic                                            load_done_o,
    output logic                                            load_ok_o,
    // zero sweep after reset, also used by the chall1 memory
    output logic                                            sweep_done_o,
    output logic       [CHALL1_ADDR_W-1:0]                  sweep_addr_o,
    // constants of one set
    input  logic       [        SET_W-1:0]                  const_set_i,
    output red_const_t                                      const_o,
    // g^x lookups, one per table copy
    input  logic       [              1:0]                  tab_re_i,
    input  logic       [              1:0][GTAB_ADDR_W-1:0] tab_addr_i,
    output logic       [              1:0][GTAB_WORD_W-1:0] tab_word_o
);
  `include "cel_assert.svh"

  localparam int unsigned SWEEP_W = GTAB_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // SWEEP
  // ---------------------------------------------------------------------------
  logic [SWEEP_W-1:0] sweep_q;
  logic sweep_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      sweep_done_q <= 1'b0;
    end else if (!sweep_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == SWEEP_W'(PARAM_SETS * GTAB_DEPTH - 1)) sweep_done_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR LOAD
  // ---------------------------------------------------------------------------
  logic load_busy;
  logic load_const_we;
  logic [SET_W-1:0] load_const_set;
  red_const_t load_const;
  logic load_tab_we;
  logic [GTAB_ADDR_W-1:0] load_tab_addr;
  elem_t load_tab_data;
  red_const_t const_q[PARAM_SETS];

  assign load_ready_o = sweep_done_q && !load_busy;

  cel_arith_load u_load (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (load_valid_i && load_ready_o),
      .set_i      (load_set_i),
      .desc_i     (load_desc_i),
      .busy_o     (load_busy),
      .const_we_o (load_const_we),
      .const_set_o(load_const_set),
      .const_o    (load_const),
      .tab_we_o   (load_tab_we),
      .tab_addr_o (load_tab_addr),
      .tab_data_o (load_tab_data),
      .done_o     (load_done_o),
      .ok_o       (load_ok_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < PARAM_SETS; s++) const_q[s] <= '0;
    end else if (load_const_we) begin
      const_q[load_const_set] <= load_const;
    end
  end

  assign const_o = const_q[const_set_i];

  // ---------------------------------------------------------------------------
  // G^X TABLES: two copies, written together
  // ---------------------------------------------------------------------------
  logic tab_we;
  logic [GTAB_ADDR_W-1:0] tab_waddr;
  logic [GTAB_WORD_W-1:0] tab_wword;
  logic [GTAB_CHECK_W-1:0] tab_check;

  cel_secded_enc #(
      .DATA_W(ELEM_W)
  ) u_tab_enc (
      .data_i (load_tab_data),
      .check_o(tab_check)
  );

  assign tab_we = !sweep_done_q || load_tab_we;
  assign tab_waddr = sweep_done_q ? load_tab_addr : GTAB_ADDR_W'(sweep_q);
  assign tab_wword = sweep_done_q ? {tab_check, load_tab_data} : '0;

  for (genvar copy = 0; copy < 2; copy++) begin : g_tab
    cel_ram_2p #(
        .WIDTH(GTAB_WORD_W),
        .DEPTH(PARAM_SETS * GTAB_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (tab_we),
        .waddr_i(tab_waddr),
        .wdata_i(tab_wword),
        .re_i   (tab_re_i[copy]),
        .raddr_i(tab_addr_i[copy]),
        .rdata_o(tab_word_o[copy])
    );
  end

  assign sweep_done_o = sweep_done_q;
  assign sweep_addr_o = CHALL1_ADDR_W'(sweep_q);

  `CEL_ASSERT(TablesLoadOrder, load_valid_i && load_ready_o |-> !load_busy)
  `CEL_ASSERT(TablesNoReadInSweep, (tab_re_i != '0) |-> sweep_done_q)
endmodule
