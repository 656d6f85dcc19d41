// Squeeze, fast-forward and sponge command ports of each core for the tree unit with two paths.
module cel_tree_cores
  import cel_pkg::*;
#(
    parameter int unsigned PATHS = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 abort_i,
    input  logic                 kill_i,
    input  logic                 clear_i,
    // a command starts, with the cores of its captures and fast-forward beats
    input  logic                 start_i,
    input  logic                 start_core_i,
    input  logic                 start_ff_core_i,
    // the Sign-side builder's steps alternate between the cores
    input  logic                 split_i,
    input  logic                 split_core_i,
    output logic                 split_sqz_valid_o,     // core 1's own output
    input  logic                 split_sqz_ready_i,
    output bs_beat_t             split_sqz_o,
    // towards the sides and the cmt_1 registers
    output logic                 side_sqz_valid_o,
    input  logic                 side_sqz_ready_i,
    output bs_beat_t             side_sqz_o,
    input  logic                 side_ff_valid_i,
    output logic                 side_ff_ready_o,
    input  ff_beat_t             side_ff_i,
    input  logic                 side_shake_valid_i,
    input  logic                 side_shake_core_i,
    input  logic                 side_shake_squeeze_i,  // its output goes to the tree
    output logic                 side_shake_ready_o,
    // cores
    input  logic     [PATHS-1:0] sqz_valid_i,
    output logic     [PATHS-1:0] sqz_ready_o,
    input  bs_beat_t [PATHS-1:0] sqz_i,
    output logic     [PATHS-1:0] ff_valid_o,
    input  logic     [PATHS-1:0] ff_ready_i,
    output ff_beat_t [PATHS-1:0] ff_o,
    output logic     [PATHS-1:0] shake_cmd_valid_o,
    input  logic     [PATHS-1:0] shake_cmd_ready_i,
    output logic                 error_o
);
  `include "cel_assert.svh"

  // CORES OF THE RUNNING COMMAND
  // The abort returns them to core 0 with a matching parity, so an upset between commands
  // raises one fault and the abort that follows it ends the fault. A clear needs no term of its
  // own, because TR_CLEAR starts as a tree command and reloads them.
  logic run_core_q;
  logic ff_core_q;
  (* keep *)logic core_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_core_q <= 1'b0;
      ff_core_q <= 1'b0;
      core_parity_q <= 1'b0;
    end else if (kill_i) begin
      run_core_q <= 1'b0;
      ff_core_q <= 1'b0;
      core_parity_q <= 1'b0;
    end else if (start_i) begin
      run_core_q <= start_core_i;
      ff_core_q <= start_ff_core_i;
      core_parity_q <= start_core_i ^ start_ff_core_i;
    end
  end

  // OWN SPONGE OUTPUT
  // A core takes one of the tree's own sponge commands only once every earlier output has
  // left it, so the beats that follow the command, up to the last beat of its output, are
  // the tree's own. They pass a port register to the side that waits for them. Every other
  // squeezed beat enters the holding buffer, and captures read it in program order.
  logic [PATHS-1:0] own_q;
  (* keep *) logic [PATHS-1:0] own_n_q;  // complement of own_q
  logic [PATHS-1:0] own_d;
  logic [PATHS-1:0] own_take;
  logic [PATHS-1:0] own_end;
  logic [PATHS-1:0] own_in_ready;
  logic [PATHS-1:0] own_valid;
  bs_beat_t [PATHS-1:0] own_beat;
  logic [PATHS-1:0] own_sel;
  logic [PATHS-1:0] hold_in_ready;
  logic [PATHS-1:0] hold_valid;
  bs_beat_t [PATHS-1:0] hold_beat;
  logic [PATHS-1:0] hold_sel;
  logic [PATHS-1:0] hold_error;
  logic [PATHS-1:0] ff_empty;
  logic [PATHS-1:0] ff_hold_valid;
  logic [PATHS-1:0] ff_error;
  logic any_own;
  logic own_core;
  logic ff_core;  // core whose register takes the side's beat
  logic [PATHS-1:0] split_own;  // an own output that bypasses the side stream

  for (genvar c = 0; c < PATHS; c++) begin : g_core
    assign own_take[c] = shake_cmd_valid_o[c] && shake_cmd_ready_i[c] && side_shake_squeeze_i;
    assign own_end[c]  = sqz_valid_i[c] && sqz_ready_o[c] && own_q[c] && sqz_i[c].last;

    always_comb begin
      own_d[c] = own_q[c];
      if (kill_i) own_d[c] = 1'b0;
      else if (own_take[c]) own_d[c] = 1'b1;
      else if (own_end[c]) own_d[c] = 1'b0;
    end

    cel_tree_port #(
        .WIDTH($bits(bs_beat_t))
    ) u_own_port (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .abort_i(abort_i),
        .kill_i(kill_i),
        .in_valid_i(sqz_valid_i[c] && own_q[c]),
        .in_ready_o(own_in_ready[c]),
        .in_i(sqz_i[c]),
        .out_valid_o(own_valid[c]),
        .out_ready_i(split_own[c] ? split_sqz_ready_i :
                     (side_sqz_ready_i && own_sel[c] && (own_core == 1'(c)))),
        .out_o(own_beat[c])
    );

    cel_tree_sqz_hold u_hold (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .abort_i    (abort_i),
        .kill_i     (kill_i),
        .clear_i    (clear_i),
        .in_valid_i (sqz_valid_i[c] && !own_q[c]),
        .in_ready_o (hold_in_ready[c]),
        .in_i       (sqz_i[c]),
        .out_valid_o(hold_valid[c]),
        .out_ready_i(side_sqz_ready_i && hold_sel[c]),
        .out_o      (hold_beat[c]),
        .error_o    (hold_error[c])
    );

    assign sqz_ready_o[c] = own_q[c] ? own_in_ready[c] : hold_in_ready[c];
    assign split_own[c] = split_i && (c == PATHS - 1);
    assign own_sel[c] = (own_q[c] || own_valid[c]) && !split_own[c];
    assign hold_sel[c] = !any_own && (run_core_q == 1'(c));

    // FAST-FORWARD REGISTER
    cel_tree_ff_hold u_ff (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .kill_i     (kill_i),
        .clear_i    (clear_i),
        .load_i     (side_ff_valid_i && (ff_core == 1'(c)) && ff_empty[c] && !kill_i),
        .in_i       (side_ff_i),
        .empty_o    (ff_empty[c]),
        .out_valid_o(ff_hold_valid[c]),
        .out_ready_i(ff_ready_i[c] && !abort_i),
        .out_o      (ff_o[c]),
        .error_o    (ff_error[c])
    );

    assign ff_valid_o[c] = ff_hold_valid[c] && !abort_i;

    // A sponge command of the tree waits while the core's fast-forward register is full. The
    // beat there belongs to a sequencer command that the core has not taken yet, and the core
    // takes the tree's command first.
    assign shake_cmd_valid_o[c] = side_shake_valid_i && (side_shake_core_i == 1'(c)) &&
        ff_empty[c] && !abort_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q   <= '0;
      own_n_q <= '1;
    end else begin
      own_q   <= own_d;
      own_n_q <= ~own_d;
    end
  end

  // SIDE STREAMS
  always_comb begin
    any_own  = 1'b0;
    own_core = 1'b0;
    for (int c = PATHS - 1; c >= 0; c--) begin
      if (own_sel[c]) begin
        any_own  = 1'b1;
        own_core = 1'(c);
      end
    end
  end

  assign side_sqz_valid_o = any_own ? own_valid[own_core] : hold_valid[run_core_q];
  assign side_sqz_o = any_own ? own_beat[own_core] : hold_beat[run_core_q];
  assign ff_core = split_i ? split_core_i : ff_core_q;
  assign side_ff_ready_o = ff_empty[ff_core];

  // While the builder splits its steps, core 1's own output goes straight to the builder's
  // second capture, so the two cores squeeze at full rate at once.
  assign split_sqz_valid_o = split_i && own_valid[PATHS-1];
  assign split_sqz_o = own_beat[PATHS-1];
  assign side_shake_ready_o = shake_cmd_ready_i[side_shake_core_i] && ff_empty[side_shake_core_i];

  // CHECKS
  assign error_o = (hold_error != '0) || (ff_error != '0) || (own_q != ~own_n_q) ||
      (core_parity_q != (run_core_q ^ ff_core_q));

  // ASSERTIONS
  `CEL_ASSERT(CoresOneOwn, $onehot0(own_q) || split_i)
  `CEL_ASSERT_DIS(CoresFfToEmpty, (side_ff_valid_i && side_ff_ready_o) |-> ff_empty[ff_core],
                  kill_i)
  // the split ends only once core 1's last own beat has been captured
  `CEL_ASSERT_DIS(CoresSplitDrained, $fell(split_i) |-> !own_q[PATHS-1] && !own_valid[PATHS-1],
                  kill_i)
  `CEL_ASSERT(CoresNoStartInKill, !(kill_i && start_i))
  `CEL_ASSERT(CoresClearStarts, clear_i |-> start_i)
endmodule
