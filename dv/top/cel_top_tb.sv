// Harness shell around cel_top with the SHAKE busy and round loop probes.
module cel_top_tb
  import cel_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned KECCAK_ROUNDS = KECCAK_ROUNDS_DEFAULT,
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT,
    parameter int unsigned DESC_PREFETCH = DESC_PREFETCH_DEFAULT,
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic                  entropy_valid_i,
    output logic                  entropy_ready_o,
    input  logic [          31:0] entropy_data_i,
    input  logic [      LC_W-1:0] lc_state_i,
    output logic                  irq_o,
    output logic                  alarm_o,
    output logic                  shake_busy_o,
    output logic                  shake1_busy_o,
    output logic                  shake_perm_o,
    output logic                  seq_loop_o,
    output logic                  seq_shake_issue_o,
    output logic                  seq_shake_done_o,
    output logic                  seq_shake1_issue_o,
    output logic                  seq_shake1_done_o,
    output logic [           1:0] paths_o,
    input  logic                  hold_path0_i,
    input  logic                  hold_tree0_i,
    output logic                  tree0_late_o
);

  cel_top #(
`ifndef CEL_NETLIST
      .PATHS        (PATHS),
`endif
      .LANES        (LANES),
      .KECCAK_ROUNDS(KECCAK_ROUNDS),
      .KEY_SLOTS    (KEY_SLOTS),
      .DESC_PREFETCH(DESC_PREFETCH)
  ) u_dut (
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

  assign paths_o = 2'(PATHS);

  // the internal signals the testbench may observe, absent from a netlist
`ifdef CEL_NETLIST
  assign shake_busy_o = 1'b0;
  assign shake1_busy_o = 1'b0;
  assign shake_perm_o = 1'b0;
  assign seq_loop_o = 1'b0;
  assign seq_shake_issue_o = 1'b0;
  assign seq_shake_done_o = 1'b0;
  assign seq_shake1_issue_o = 1'b0;
  assign seq_shake1_done_o = 1'b0;
  assign tree0_late_o = 1'b0;
`else
  assign shake_busy_o = u_dut.u_shake.busy_o;
  assign shake1_busy_o = u_dut.shake1_busy;
  assign shake_perm_o = u_dut.u_shake.core_step;
  assign seq_loop_o = (u_dut.u_seq.loop_q != cel_seq_pkg::LOOP_OFF);
  assign seq_shake_issue_o = u_dut.u_seq.issue && (u_dut.u_seq.word.unit == cel_seq_pkg::UNIT_SHAKE);
  assign seq_shake_done_o = u_dut.u_seq.done[cel_seq_pkg::UNIT_SHAKE];
  assign seq_shake1_issue_o = u_dut.u_seq.issue && (u_dut.u_seq.word.unit == cel_seq_pkg::UNIT_SHAKE1);
  if (PATHS > 1) begin : g_shake1_done
    assign seq_shake1_done_o = u_dut.u_seq.done[cel_seq_pkg::UNIT_SHAKE1];
  end else begin : g_shake1_done
    assign seq_shake1_done_o = 1'b0;
  end

  // HOLD OF PATH 0
  // The handshake of core 0's squeeze stream into the tree is forced idle
  // while the harness asks, a stall that no port of the engine can cause:
  // the tree sees no beat and core 0 sees no ready, so core 0 waits with its
  // cmt_1 or cmt_0 while path 1 goes on. A hold starts only after a cycle in
  // which core 0 offered nothing, so neither side sees a beat withdrawn.
  logic hold_q;
  logic path0_offer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= hold_path0_i && (hold_q || !path0_offer);
  end

  if (PATHS > 1) begin : g_hold
    assign path0_offer = u_dut.u_tree.sqz_valid_i[0];
    always @(hold_q) begin
      if (hold_q) begin
        force u_dut.u_tree.sqz_valid_i[0] = 1'b0;
        force u_dut.u_tree.sqz_ready_o[0] = 1'b0;
      end else begin
        release u_dut.u_tree.sqz_valid_i[0];
        release u_dut.u_tree.sqz_ready_o[0];
      end
    end
  end else begin : g_hold
    assign path0_offer = u_dut.u_tree.sqz_valid_i;
    always @(hold_q) begin
      if (hold_q) begin
        force u_dut.u_tree.sqz_valid_i = '0;
        force u_dut.u_tree.sqz_ready_o = '0;
      end else begin
        release u_dut.u_tree.sqz_valid_i;
        release u_dut.u_tree.sqz_ready_o;
      end
    end
  end

  // HOLD OF THE TREE'S SPONGE COMMANDS TO CORE 0
  // While the harness asks, the handshake of the tree's own sponge commands with core 0 is
  // forced idle for TREE0_HOLD cycles from the start of the last pair of an odd t's round loop,
  // once per loop. Core 0 then runs out of sequencer work before the tree's leaf absorb reaches
  // it. A hold starts only in a cycle in which the tree offers core 0 nothing.
  localparam int unsigned TREE0_HOLD = 1500;

  if (PATHS > 1) begin : g_tree0_hold
    logic tree0_hold_q;
    logic tree0_used_q;
    int unsigned tree0_count_q;
    logic tree0_start;

    assign tree0_start = hold_tree0_i && !tree0_used_q && u_dut.u_seq.pair && u_dut.u_seq.beyond &&
        !u_dut.u_tree.shake_cmd_valid_o[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tree0_hold_q  <= 1'b0;
        tree0_used_q  <= 1'b0;
        tree0_count_q <= 0;
      end else begin
        if (tree0_start) begin
          tree0_hold_q  <= 1'b1;
          tree0_used_q  <= 1'b1;
          tree0_count_q <= 0;
        end else if (tree0_hold_q) begin
          tree0_count_q <= tree0_count_q + 1;
          if (tree0_count_q + 1 >= TREE0_HOLD) tree0_hold_q <= 1'b0;
        end
        if (!u_dut.u_seq.pair && !tree0_hold_q) tree0_used_q <= 1'b0;
      end
    end

    always @(tree0_hold_q) begin
      if (tree0_hold_q) begin
        force u_dut.u_shake.tree_cmd_valid_i = 1'b0;
        force u_dut.u_tree.shake_cmd_ready_i[0] = 1'b0;
      end else begin
        release u_dut.u_shake.tree_cmd_valid_i;
        release u_dut.u_tree.shake_cmd_ready_i[0];
      end
    end

    // the Verify side offers a command to core 0 while core 0 has no command at all
    assign tree0_late_o = tree0_hold_q && u_dut.u_tree.verify_shake_valid &&
        (u_dut.u_tree.verify_shake_cmd.src == ABS_TREE) &&
        (u_dut.u_shake.u_ctrl.phase_q == cel_shake_pkg::PH_IDLE);
  end else begin : g_tree0_hold
    assign tree0_late_o = 1'b0;
  end
`endif

endmodule
