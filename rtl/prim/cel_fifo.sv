// Synchronous FIFO in flops with registered full and empty.
module cel_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 4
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
    output logic [$clog2(DEPTH+1)-1:0] level_o
);
  `include "cel_assert.svh"

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LVL_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q, wr_ptr_d;
  logic [PTR_W-1:0] rd_ptr_q, rd_ptr_d;
  logic [LVL_W-1:0] level_q, level_d;
  logic push;
  logic pop;

  assign in_ready_o = (level_q != LVL_W'(DEPTH));
  assign out_valid_o = (level_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign level_o = level_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) return '0;
    return ptr + 1'b1;
  endfunction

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
    if (push && !clear_i) mem_q[wr_ptr_q] <= in_data_i;
  end

  `CEL_ASSERT(FifoNoOverflow, in_valid_i |-> (in_ready_o || !push))
  `CEL_ASSERT(FifoLevelRange, level_q <= LVL_W'(DEPTH))
  `CEL_ASSERT(FifoPtrLevel, 32'(wr_ptr_q) == (32'(rd_ptr_q) + 32'(level_q)) % DEPTH)
`ifndef SYNTHESIS
  logic out_held;  // a word offered and not taken, with no clear
  assign out_held = out_valid_o && !out_ready_i && !clear_i;
`endif
  `CEL_ASSERT(FifoOutHold, out_held |=> $stable({out_valid_o, out_data_o}))
endmodule
