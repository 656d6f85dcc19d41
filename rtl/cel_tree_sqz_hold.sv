// Squeeze holding buffer of one core: squeezed words in arrival order, with parity.
module cel_tree_sqz_hold
  import cel_pkg::*;
#(
    parameter int unsigned DEPTH = 2 * DIGEST_W / 64  // words, two digests at lambda 256
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     abort_i,      // abort at the port, for the ready only
    input  logic     kill_i,       // the abort a cycle later, as the unit sees it
    input  logic     clear_i,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  bs_beat_t in_i,
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output bs_beat_t out_o,
    output logic     error_o
);
  `include "cel_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;

  // WORDS AND GUARDS
  bs_beat_t [DEPTH-1:0] word_q;
  logic [DEPTH-1:0] word_parity_q;
  logic [PTR_W-1:0] wr_q;
  logic [PTR_W-1:0] rd_q;
  logic [LEVEL_W-1:0] level_q;
  (* keep *) logic guard_parity_q;  // over the pointers and the level
  logic full;
  logic push;
  logic pop;
  logic [PTR_W-1:0] wr_d;
  logic [PTR_W-1:0] rd_d;
  logic [LEVEL_W-1:0] level_d;

  assign full = (level_q == LEVEL_W'(DEPTH));
  assign in_ready_o = abort_i || (!kill_i && !full);
  assign push = in_valid_i && !kill_i && !clear_i && !full;
  assign out_valid_o = (level_q != '0);
  assign out_o = word_q[rd_q];
  assign pop = out_valid_o && out_ready_i && !kill_i && !clear_i;

  always_comb begin
    wr_d = wr_q;
    rd_d = rd_q;
    level_d = level_q;
    if (kill_i || clear_i) begin
      wr_d = '0;
      rd_d = '0;
      level_d = '0;
    end else begin
      if (push) wr_d = wr_q + 1'b1;
      if (pop) rd_d = rd_q + 1'b1;
      level_d = level_q + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      level_q <= '0;
      guard_parity_q <= 1'b0;
    end else begin
      wr_q <= wr_d;
      rd_q <= rd_d;
      level_q <= level_d;
      guard_parity_q <= ^{wr_d, rd_d, level_d};
    end
  end

  // A clear zeroes the words as well, because a capture of seed_e passes through core 0's
  // buffer.
  always_ff @(posedge clk_i) begin
    if (kill_i || clear_i) begin
      word_q <= '0;
      word_parity_q <= '0;
    end else if (push) begin
      word_q[wr_q] <= in_i;
      word_parity_q[wr_q] <= ^in_i;
    end
  end

  // CHECKS
  // A word is checked while it lies below the level. The pointers and the level say which
  // words those are, so their parity is checked in every cycle.
  logic [DEPTH-1:0] live;
  logic [DEPTH-1:0] word_bad;

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      live[e] = ({1'b0, PTR_W'(e) - rd_q} < level_q);
      word_bad[e] = live[e] && ((^word_q[e]) != word_parity_q[e]);
    end
  end

  assign error_o = (guard_parity_q != ^{wr_q, rd_q, level_q}) || (word_bad != '0);

  // ASSERTIONS
  `CEL_ASSERT(HoldLevelBound, level_q <= LEVEL_W'(DEPTH))
  `CEL_ASSERT_DIS(HoldPointersAgree, wr_q == rd_q + PTR_W'(level_q), kill_i)
  `CEL_ASSERT_HANDSHAKE(HoldOutHold, out_valid_o, out_ready_i, out_o, kill_i || clear_i)
endmodule
