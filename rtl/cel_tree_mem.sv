// Tree node memory with SECDED over data, a written flag and the word's address.
module cel_tree_mem
  import cel_pkg::*;
#(
    parameter int unsigned HALVES = 1,  // 256-bit codewords per node
    parameter int unsigned DATA_W = HALVES * SEED_W
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,   // sweep every word back to unwritten
    output logic                  ready_o,   // no sweep running
    output logic                  swept_o,   // the sweep after reset has finished
    // access, one per cycle, never while sweeping
    input  logic                  req_i,
    input  logic                  we_i,
    input  logic [NODE_IDX_W-1:0] addr_i,
    input  logic [    DATA_W-1:0] wdata_i,
    output logic                  rvalid_o,  // two cycles after the read request
    output logic [    DATA_W-1:0] rdata_o,
    output logic                  fault_o,   // double error, unwritten or misaddressed word
    output logic                  sec_o      // one bit corrected
);
  `include "cel_assert.svh"

  localparam int unsigned DEPTH = TREE_NODES;
  localparam int unsigned CW_W = NODE_IDX_W + 2 + SEED_W;  // address, half, flag, data
  localparam int unsigned CHECK_W = cel_secded_pkg::hamming_bits(CW_W) + 1;
  localparam int unsigned HALF_W = CHECK_W + CW_W;  // stored: check and codeword
  localparam int unsigned WORD_W = HALVES * HALF_W;

  // SWEEP
  logic sweeping_q;
  logic swept_q;
  logic [NODE_IDX_W-1:0] sweep_addr_q;
  logic sweep_last;

  assign sweep_last = (sweep_addr_q == NODE_IDX_W'(DEPTH - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q <= 1'b1;
      swept_q <= 1'b0;
      sweep_addr_q <= '0;
    end else if (clear_i) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweeping_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_last) begin
        sweeping_q <= 1'b0;
        swept_q <= 1'b1;
      end
    end
  end

  assign ready_o = !sweeping_q;
  assign swept_o = swept_q;

  // WRITE ENCODING
  // Every codeword stores its own address and half index beside the data.
  // Folding the address into the check bits alone lets an address that
  // differs in three bits pass as a corrected data bit, so it is stored in
  // spare macro bits, where the check bits cover it and a compare on read is
  // exact. A swept word holds zero data with the flag clear, so reading it
  // reports unwritten.
  logic ram_req;
  logic ram_we;
  logic [NODE_IDX_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  logic write_flag;

  assign ram_req = sweeping_q || req_i;
  assign ram_we = sweeping_q || we_i;
  assign ram_addr = sweeping_q ? sweep_addr_q : addr_i;
  assign write_flag = !sweeping_q;

  for (genvar h = 0; h < HALVES; h++) begin : g_enc
    logic [ SEED_W-1:0] half_data;
    logic [CHECK_W-1:0] check;

    assign half_data = sweeping_q ? '0 : wdata_i[h*SEED_W+:SEED_W];

    cel_secded_enc #(
        .DATA_W(CW_W)
    ) u_enc (
        .data_i ({ram_addr, 1'(h), write_flag, half_data}),
        .check_o(check)
    );

    assign ram_wdata[h*HALF_W+:HALF_W] = {check, ram_addr, 1'(h), write_flag, half_data};
  end

  cel_ram_1p #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // READ PIPELINE
  // The macro output is registered ahead of the decoder.
  logic read_q;
  logic valid_q;
  logic [NODE_IDX_W-1:0] read_addr_q;
  logic [NODE_IDX_W-1:0] check_addr_q;
  logic [WORD_W-1:0] raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      read_q  <= req_i && !we_i && !sweeping_q;
      valid_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) read_addr_q <= addr_i;
    if (read_q) begin
      raw_q <= ram_rdata;
      check_addr_q <= read_addr_q;
    end
  end

  // DECODE AND CHECK
  logic [HALVES-1:0] half_single;
  logic [HALVES-1:0] half_bad;

  for (genvar h = 0; h < HALVES; h++) begin : g_dec
    logic [HALF_W-1:0] stored;
    logic [CW_W-1:0] fixed;
    logic single;
    logic double;

    assign stored = raw_q[h*HALF_W+:HALF_W];

    cel_secded_dec #(
        .DATA_W(CW_W)
    ) u_dec (
        .data_i  (stored[CW_W-1:0]),
        .check_i (stored[HALF_W-1-:CHECK_W]),
        .data_o  (fixed),
        .single_o(single),
        .double_o(double)
    );

    // a stored address other than the one read is a misdirected word
    assign half_bad[h] = double || !fixed[SEED_W] ||
        (fixed[CW_W-1-:NODE_IDX_W+1] != {check_addr_q, 1'(h)});
    assign half_single[h] = single;
    assign rdata_o[h*SEED_W+:SEED_W] = fixed[SEED_W-1:0];
  end

  assign rvalid_o = valid_q;

  logic fault_q;
  logic sec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
      sec_q   <= 1'b0;
    end else begin
      fault_q <= valid_q && (|half_bad);
      sec_q   <= valid_q && (|half_single) && !(|half_bad);
    end
  end

  assign fault_o = fault_q;
  assign sec_o   = sec_q;

  // ASSERTIONS
  `CEL_ASSERT(MemNoAccessWhileSweeping, req_i |-> !sweeping_q)
  `CEL_ASSERT(MemClearWhenIdle, clear_i |-> !req_i)
endmodule
