// Reset of the synthesized netlist from an unknown power-up state.
module cel_gate_reset_tb;
  import cel_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 256;
  localparam logic [APB_ADDR_W-1:0] STATUS_ADDR = 12'h00C;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic clock_run = 1'b0;
  always #5 if (clock_run) clk_i = ~clk_i;

  // APB
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_i = '0;
  logic [APB_DATA_W-1:0] pwdata_i = '0;
  logic [3:0] pstrb_i = 4'hF;
  logic [2:0] pprot_i = 3'b000;
  logic pready_o;
  logic [APB_DATA_W-1:0] prdata_o;
  logic pslverr_o;

  // AXI manager, with a subordinate that stays idle
  logic [AXI_ID_W-1:0] m_axi_awid_o;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr_o;
  logic [AXI_LEN_W-1:0] m_axi_awlen_o;
  logic [2:0] m_axi_awsize_o;
  logic [1:0] m_axi_awburst_o;
  logic m_axi_awvalid_o;
  logic m_axi_awready_i = 1'b0;
  logic [AXI_DATA_W-1:0] m_axi_wdata_o;
  logic [AXI_STRB_W-1:0] m_axi_wstrb_o;
  logic m_axi_wlast_o;
  logic m_axi_wvalid_o;
  logic m_axi_wready_i = 1'b0;
  logic [AXI_ID_W-1:0] m_axi_bid_i = '0;
  logic [1:0] m_axi_bresp_i = 2'b00;
  logic m_axi_bvalid_i = 1'b0;
  logic m_axi_bready_o;
  logic [AXI_ID_W-1:0] m_axi_arid_o;
  logic [AXI_ADDR_W-1:0] m_axi_araddr_o;
  logic [AXI_LEN_W-1:0] m_axi_arlen_o;
  logic [2:0] m_axi_arsize_o;
  logic [1:0] m_axi_arburst_o;
  logic m_axi_arvalid_o;
  logic m_axi_arready_i = 1'b0;
  logic [AXI_ID_W-1:0] m_axi_rid_i = '0;
  logic [AXI_DATA_W-1:0] m_axi_rdata_i = '0;
  logic [1:0] m_axi_rresp_i = 2'b00;
  logic m_axi_rlast_i = 1'b0;
  logic m_axi_rvalid_i = 1'b0;
  logic m_axi_rready_o;

  // TRNG, lifecycle and alarms
  logic entropy_valid_i = 1'b0;
  logic entropy_ready_o;
  logic [31:0] entropy_data_i = '0;
  logic [LC_W-1:0] lc_state_i = LC_PROD;
  logic irq_o;
  logic alarm_o;

  cel_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_data_i (entropy_data_i),
      .lc_state_i     (lc_state_i),
      .irq_o          (irq_o),
      .alarm_o        (alarm_o)
  );

  // OUTPUT GROUPS
  // outputs that are low in reset and in the first cycle after it
  logic [6:0] held_low;
  assign held_low = {
    pready_o,
    entropy_ready_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    m_axi_arvalid_o,
    m_axi_rready_o
  };

  logic [9:0] control;
  assign control = {held_low, pslverr_o, irq_o, alarm_o};

  // CHECKS
  int errors = 0;
  bit check_low = 1'b0;
  bit check_known = 1'b0;

  always @(negedge clk_i) begin
    if (check_known && $isunknown(control)) begin
      errors++;
      $error(
          "control outputs unknown at %0t: pready %b entropy_ready %b awvalid %b wvalid %b bready %b arvalid %b rready %b pslverr %b irq %b alarm %b",
          $time, pready_o, entropy_ready_o, m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
          m_axi_arvalid_o, m_axi_rready_o, pslverr_o, irq_o, alarm_o);
    end
    if (check_low && held_low !== '0) begin
      errors++;
      $error(
          "outputs not low in reset at %0t: pready %b entropy_ready %b awvalid %b wvalid %b bready %b arvalid %b rready %b",
          $time, pready_o, entropy_ready_o, m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
          m_axi_arvalid_o, m_axi_rready_o);
    end
  end

  // APB READ
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    int waits = 0;
    psel_i   = 1'b1;
    paddr_i  = addr;
    pwrite_i = 1'b0;
    @(posedge clk_i);
    #1 penable_i = 1'b1;
    @(posedge clk_i);
    while (pready_o !== 1'b1 && waits < 4) begin
      waits++;
      @(posedge clk_i);
    end
    if (pready_o !== 1'b1) begin
      errors++;
      $error("APB read of 0x%03h got no pready", addr);
    end
    data = prdata_o;
    #1 psel_i = 1'b0;
    penable_i = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    logic [APB_DATA_W-1:0] status;

    // The clock runs for a few cycles before reset, so every flop has seen an edge with an unknown input.
    rst_ni = 1'b1;
    #2 clock_run = 1'b1;
    repeat (4) @(posedge clk_i);

    #2 rst_ni = 1'b0;
    @(posedge clk_i);
    check_low   = 1'b1;
    check_known = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk_i);

    // release away from the edge, then the first cycle after it
    #2 rst_ni = 1'b1;
    @(posedge clk_i);
    #1 check_low = 1'b0;

    // an APB read from the second cycle after reset, then idle while the memories are swept
    apb_read(STATUS_ADDR, status);
    if ($isunknown(status)) begin
      errors++;
      $error("STATUS reads unknown bits after reset: %h", status);
    end
    repeat (IDLE_CYCLES) @(posedge clk_i);

    if (errors == 0)
      $display(
          "PASS cel_gate_reset_tb: control outputs known from reset, %0d idle cycles", IDLE_CYCLES
      );
    else $display("FAIL cel_gate_reset_tb: %0d errors", errors);
    $finish;
  end

endmodule
