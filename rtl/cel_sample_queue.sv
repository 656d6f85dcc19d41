// FIFO in flops whose words carry parity checked at the head and whose control carries parity.
module cel_sample_queue #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned GROUP_W = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          WIDTH-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          WIDTH-1:0] out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] level_o,
    // a held word or the pointers and level failed their parity
    output logic                       error_o
);
  `include "cel_assert.svh"

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LVL_W = $clog2(DEPTH + 1);
  localparam int unsigned GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned CTRL_W = 2 * PTR_W + LVL_W;

  function automatic logic [GROUPS-1:0] word_parity(input logic [WIDTH-1:0] word);
    logic [GROUPS*GROUP_W-1:0] padded;
    logic [GROUPS-1:0] parity;
    padded = (GROUPS * GROUP_W)'(word);
    for (int unsigned g = 0; g < GROUPS; g++) parity[g] = ^padded[g*GROUP_W+:GROUP_W];
    return parity;
  endfunction

  logic [WIDTH-1:0] mem_q[DEPTH];
  // A one-bit group's parity equals its bit, so the copy is kept apart.
  (* keep *)
  logic [GROUPS-1:0] parity_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q, wr_ptr_d;
  logic [PTR_W-1:0] rd_ptr_q, rd_ptr_d;
  logic [LVL_W-1:0] level_q, level_d;
  logic push;
  logic pop;
  logic head_error;
  logic ctrl_error;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  // A head that fails its parity is never offered, so the reader stalls on
  // it until the fault aborts the job.
  assign in_ready_o = (level_q != LVL_W'(DEPTH));
  assign out_valid_o = (level_q != '0) && !head_error;
  assign out_data_o = mem_q[rd_ptr_q];
  assign level_o = level_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  always_comb begin
    wr_ptr_d = push ? next_ptr(wr_ptr_q) : wr_ptr_q;
    rd_ptr_d = pop ? next_ptr(rd_ptr_q) : rd_ptr_q;
    level_d  = level_q + LVL_W'(push) - LVL_W'(pop);
    if (clear_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      level_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
    end
  end

  // storage needs no reset, the level guards every read
  always_ff @(posedge clk_i) begin
    if (push && !clear_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
      parity_q[wr_ptr_q] <= word_parity(in_data_i);
    end
  end

  // CHECKS
  // Every word that holds data passes the head before it is read, so a word
  // is checked there, and only while the level says it holds data. A word
  // above the level is written again, parity included, before any read.
  assign head_error = (level_q != '0) && (word_parity(mem_q[rd_ptr_q]) != parity_q[rd_ptr_q]);

  // The pointers and the level say which words hold data, so they are
  // checked in every cycle, empty or not.
  (* keep_hierarchy = "yes" *)
  cel_cpl_check #(
      .WIDTH(CTRL_W)
  ) u_ctrl_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    ({wr_ptr_d, rd_ptr_d, level_d}),
      .q_i    ({wr_ptr_q, rd_ptr_q, level_q}),
      .check_i(1'b1),
      .error_o(ctrl_error)
  );

  assign error_o = head_error || ctrl_error;

  `CEL_ASSERT(QueueNoOverflow, in_valid_i |-> (in_ready_o || !push))
  `CEL_ASSERT(QueueLevelRange, level_q <= LVL_W'(DEPTH))
  `CEL_ASSERT(QueuePtrLevel, 32'(wr_ptr_q) == (32'(rd_ptr_q) + 32'(level_q)) % DEPTH)
  `CEL_ASSERT(QueueNoError, !error_o)
`ifndef SYNTHESIS
  logic out_held;  // a word offered and not taken, with no clear
  assign out_held = out_valid_o && !out_ready_i && !clear_i;
`endif
  `CEL_ASSERT(QueueOutHold, out_held |=> $stable({out_valid_o, out_data_o}))
endmodule
