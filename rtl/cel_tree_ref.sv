// One-bit reference tree with parity and a cover walker.
module cel_tree_ref
  import cel_pkg::*;
  import cel_tree_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    abort_i,
    input  logic                    clear_i,
    input  logic                    check_i,        // a command of the side runs
    input  logic                    fast_i,         // leaves in the linear layout, no walk
    input  logic [         T_W-1:0] t_i,
    input  logic [TREE_DEPTH_W-1:0] depth_i,
    input  logic [       MAX_T-1:0] chall2_i,
    // build
    input  logic                    build_i,
    output logic                    build_done_o,
    // cover query of one round
    input  logic                    query_i,
    input  logic [     ROUND_W-1:0] query_round_i,
    output logic                    query_done_o,
    output logic                    revealed_o,
    output logic                    starts_o,
    output logic [  NODE_IDX_W-1:0] cover_o,
    output logic [  NODE_IDX_W-1:0] leaf_o,
    output logic [  NODE_IDX_W-1:0] round_leaf_o,   // leaf of query_round_i, without a query
    // one node bit, for release checks
    input  logic [  NODE_IDX_W-1:0] probe_idx_i,
    output logic                    probe_o,
    output logic                    fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned NODES = 2 ** NODE_IDX_W;  // 2048, node 2047 unused
  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = NODES / GROUP_W;
  localparam int unsigned INTERNAL_MAX = MAX_T - 1;

  typedef enum logic [2:0] {
    B_IDLE,
    B_LEAVES,
    B_INTERNAL,
    B_DONE
  } build_state_e;

  typedef enum logic [1:0] {
    Q_IDLE,
    Q_LEAF,
    Q_UP
  } query_state_e;

  // TREE SHAPE
  // The set's t and depth are registered, and the shape derived from them is
  // registered again, both held through a build. A command must therefore
  // come two cycles after the set is steady, which every job start gives.
  logic [T_W-1:0] t_q;
  logic [TREE_DEPTH_W-1:0] depth_q;
  logic fast_q;
  logic [NODE_IDX_W-1:0] t_ext;
  logic [NODE_IDX_W-1:0] q_nodes;  // 2^D
  logic [NODE_IDX_W-1:0] split_round;  // c = 2t - 2^D, all ones when fast
  logic [NODE_IDX_W-1:0] first_leaf;  // t - 1
  logic [NODE_IDX_W-1:0] high_base;  // leaf of round 0 below the split
  logic [NODE_IDX_W-1:0] low_base;  // leaf of round 0 above the split
  logic [NODE_IDX_W-1:0] split_round_q;
  logic [NODE_IDX_W-1:0] first_leaf_q;
  logic [NODE_IDX_W-1:0] high_base_q;
  logic [NODE_IDX_W-1:0] low_base_q;
  logic shape_load;

  assign t_ext = NODE_IDX_W'(t_q);
  assign q_nodes = NODE_IDX_W'(1) << depth_q;
  assign first_leaf = t_ext - 1'b1;
  assign split_round = fast_q ? '1 : (t_ext << 1) - q_nodes;
  assign high_base = fast_q ? NODE_IDX_W'(FAST_LEAF_BASE) : q_nodes - 1'b1;
  assign low_base = q_nodes - 1'b1 - t_ext;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_q <= '0;
      depth_q <= '0;
      fast_q <= 1'b0;
      split_round_q <= '0;
      first_leaf_q <= '0;
      high_base_q <= '0;
      low_base_q <= '0;
    end else if (shape_load) begin
      t_q <= t_i;
      depth_q <= depth_i;
      fast_q <= fast_i;
      split_round_q <= split_round;
      first_leaf_q <= first_leaf;
      high_base_q <= high_base;
      low_base_q <= low_base;
    end
  end

  function automatic logic [NODE_IDX_W-1:0] leaf_of(
      input logic [ROUND_W-1:0] round, input logic [NODE_IDX_W-1:0] split,
      input logic [NODE_IDX_W-1:0] high, input logic [NODE_IDX_W-1:0] low);
    logic [NODE_IDX_W-1:0] r;
    r = NODE_IDX_W'(round);
    return r + ((r < split) ? high : low);
  endfunction

  // NODE BITS AND PARITY
  logic [NODES-1:0] node_q;
  logic [NODES-1:0] node_d;
  logic [GROUPS-1:0] parity_q;
  logic parity_valid_q;
  logic parity_valid_n_q;  // complement of parity_valid_q
  logic [GROUPS-1:0] group_parity;
  logic [GROUPS-1:0] next_parity;
  logic node_wipe;

  build_state_e build_state_q;
  logic [ROUND_W-1:0] build_round_q;
  logic [TREE_DEPTH_W-1:0] build_pass_q;
  logic leaf_we;
  logic [NODE_IDX_W-1:0] leaf_addr;
  logic leaf_bit;
  logic internal_we;

  assign leaf_addr = leaf_of(build_round_q, split_round_q, high_base_q, low_base_q);
  assign leaf_bit = chall2_i[build_round_q];
  assign leaf_we = (build_state_q == B_LEAVES);
  assign internal_we = (build_state_q == B_INTERNAL);
  assign node_wipe = clear_i || (build_i && build_state_q == B_IDLE);
  assign shape_load = (build_state_q == B_IDLE);

  // Internal nodes are refreshed in parallel, one level of height per pass,
  // so D passes settle the root.
  always_comb begin
    node_d = node_q;
    for (int unsigned j = 0; j < INTERNAL_MAX; j++) begin
      if (internal_we && (NODE_IDX_W'(j) < first_leaf_q)) begin
        node_d[j] = node_q[2*j+1] & node_q[2*j+2];
      end
    end
    if (leaf_we) node_d[leaf_addr] = leaf_bit;
  end

  always_ff @(posedge clk_i) begin
    if (node_wipe) node_q <= '0;
    else node_q <= node_d;
  end

  // Each group's parity follows every write as it happens, by the change of
  // the group's bits, so an upset during the build stays visible.
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_parity[g] = ^node_q[g*GROUP_W+:GROUP_W];
      next_parity[g]  = parity_q[g] ^ group_parity[g] ^ (^node_d[g*GROUP_W+:GROUP_W]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_wipe) parity_q <= '0;
    else parity_q <= next_parity;
  end

  // BUILD SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_state_q <= B_IDLE;
      build_round_q <= '0;
      build_pass_q  <= '0;
    end else if (abort_i || clear_i) begin
      build_state_q <= B_IDLE;
      build_round_q <= '0;
      build_pass_q  <= '0;
    end else begin
      unique case (build_state_q)
        B_IDLE: begin
          if (build_i) begin
            build_state_q <= B_LEAVES;
            build_round_q <= '0;
          end
        end
        B_LEAVES: begin
          build_round_q <= build_round_q + 1'b1;
          if (NODE_IDX_W'(build_round_q) == first_leaf_q) begin
            build_state_q <= fast_q ? B_DONE : B_INTERNAL;
            build_pass_q  <= '0;
          end
        end
        B_INTERNAL: begin
          build_pass_q <= build_pass_q + 1'b1;
          if (build_pass_q + 1'b1 >= depth_q) build_state_q <= B_DONE;
        end
        B_DONE:  build_state_q <= B_IDLE;
        default: build_state_q <= B_IDLE;
      endcase
    end
  end

  assign build_done_o = (build_state_q == B_DONE);

  // PARITY CHECK
  // The node bits are compared with their parity only while a command of the side runs. The
  // parity follows writes alone, so an upset between commands stays visible to the next one,
  // and an upset between jobs is wiped by the next build or clear and is no fault. The flag
  // that says the tree holds a build is held with its complement, checked in every cycle. A
  // fault stays until the next abort or clear.
  logic fault_q;
  logic valid_error;
  logic parity_valid_d;

  always_comb begin
    parity_valid_d = parity_valid_q;
    if (abort_i || clear_i) parity_valid_d = 1'b0;
    else if (build_i && (build_state_q == B_IDLE)) parity_valid_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_valid_q   <= 1'b0;
      parity_valid_n_q <= 1'b1;
    end else begin
      parity_valid_q   <= parity_valid_d;
      parity_valid_n_q <= !parity_valid_d;
    end
  end

  assign valid_error = (parity_valid_q == parity_valid_n_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fault_q <= 1'b0;
    else if (abort_i || clear_i) fault_q <= 1'b0;
    else if (valid_error || (check_i && parity_valid_q && (group_parity != parity_q))) begin
      fault_q <= 1'b1;
    end
  end

  assign fault_o = fault_q;

  // COVER WALK
  // Walk up from the leaf while the parent is full. The last full node is the
  // cover node, and the leaf starts it when every step came from a left child.
  query_state_e query_state_q;
  logic [NODE_IDX_W-1:0] walk_q;
  logic [NODE_IDX_W-1:0] cover_q;
  logic [NODE_IDX_W-1:0] leaf_q;
  logic starts_q;
  logic revealed_q;
  logic done_q;
  logic [NODE_IDX_W-1:0] parent;
  logic parent_full;

  logic [NODE_IDX_W-1:0] query_leaf;

  assign query_leaf = leaf_of(query_round_i, split_round_q, high_base_q, low_base_q);
  assign parent = (walk_q - 1'b1) >> 1;
  assign parent_full = node_q[parent];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_state_q <= Q_IDLE;
      walk_q <= '0;
      cover_q <= '0;
      leaf_q <= '0;
      starts_q <= 1'b0;
      revealed_q <= 1'b0;
      done_q <= 1'b0;
    end else if (abort_i || clear_i) begin
      query_state_q <= Q_IDLE;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (query_state_q)
        Q_IDLE: begin
          if (query_i) begin
            query_state_q <= Q_LEAF;
            leaf_q <= query_leaf;
            walk_q <= query_leaf;
            cover_q <= query_leaf;
          end
        end
        Q_LEAF: begin
          revealed_q <= node_q[walk_q];
          starts_q   <= node_q[walk_q];
          if (node_q[walk_q] && (walk_q != '0) && !fast_q) begin
            query_state_q <= Q_UP;
          end else begin
            query_state_q <= Q_IDLE;
            done_q <= 1'b1;
          end
        end
        Q_UP: begin
          if (parent_full) begin
            cover_q  <= parent;
            walk_q   <= parent;
            starts_q <= starts_q && walk_q[0];
          end
          if (!parent_full || (parent == '0)) begin
            query_state_q <= Q_IDLE;
            done_q <= 1'b1;
          end
        end
        default: query_state_q <= Q_IDLE;
      endcase
    end
  end

  assign query_done_o = done_q;
  assign revealed_o = revealed_q;
  assign starts_o = starts_q;
  assign cover_o = cover_q;
  assign leaf_o = leaf_q;
  assign round_leaf_o = query_leaf;
  assign probe_o = node_q[probe_idx_i];

  // ASSERTIONS
  `CEL_ASSERT(
      RefShapeSettled,
      query_i |-> (split_round_q == split_round) && (high_base_q == high_base) && (low_base_q == low_base))
  `CEL_ASSERT_DIS(RefBuildIdle, build_i |-> (build_state_q == B_IDLE), abort_i || clear_i)
  `CEL_ASSERT_DIS(RefQueryIdle, query_i |-> (query_state_q == Q_IDLE), abort_i || clear_i)
  `CEL_ASSERT_DIS(
      RefLeafInTree,
      leaf_we && !fast_q |-> (leaf_addr >= first_leaf_q) && (leaf_addr <= (t_ext << 1) - 2),
      abort_i || clear_i)
  `CEL_ASSERT_DIS(
      RefFastLeafInTree,
      leaf_we && fast_q |-> (leaf_addr >= NODE_IDX_W'(FAST_LEAF_BASE)) && (leaf_addr < t_ext + NODE_IDX_W'(FAST_LEAF_BASE)),
      abort_i || clear_i)
endmodule
