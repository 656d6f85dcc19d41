// Sign-side tree builder: SeedLeaves and TreeRoot through pipelined sponge calls.
module cel_tree_build
  import cel_pkg::*;
  import cel_tree_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 abort_i,
    input  logic                                 start_i,
    input  logic                                 merkle_i,           // TreeRoot, else SeedLeaves
    input  logic                                 fast_i,
    input  logic                                 shake256_i,
    input  logic       [           5:0]          lb_i,
    input  logic       [       T_W-1:0]          t_i,
    input  logic       [           4:0][T_W-1:0] bound_i,            // fast tree groups
    input  logic       [    SEED_W-1:0]          root_seed_i,
    input  logic       [  DIGEST_W-1:0]          salt_i,
    output logic                                 busy_o,
    output logic                                 done_o,
    // own sponge commands
    output logic                                 shake_cmd_valid_o,
    input  logic                                 shake_cmd_ready_i,
    output shake_cmd_t                           shake_cmd_o,
    output logic                                 shake_core_o,
    output logic                                 split_o,            // steps on both cores
    input  logic       [     PATHS-1:0]          shake_done_i,
    output logic                                 ff_valid_o,
    input  logic                                 ff_ready_i,
    output ff_beat_t                             ff_o,
    output logic                                 abs_valid_o,
    input  logic                                 abs_ready_i,
    output bs_beat_t                             abs_o,
    input  logic                                 sqz_valid_i,
    output logic                                 sqz_ready_o,
    input  bs_beat_t                             sqz_i,
    input  logic                                 split_sqz_valid_i,  // from core 1
    output logic                                 split_sqz_ready_o,
    input  bs_beat_t                             split_sqz_i,
    // node memory of the tree being built
    output logic                                 mem_req_o,
    output logic                                 mem_we_o,
    output logic       [NODE_IDX_W-1:0]          mem_addr_o,
    output logic       [  DIGEST_W-1:0]          mem_wdata_o,
    input  logic                                 mem_rvalid_i,
    input  logic       [  DIGEST_W-1:0]          mem_rdata_i,
    // the Merkle root as it is written
    output logic                                 root_we_o,
    output logic                                 error_o             // capture state check
);
  `include "cel_assert.svh"

  localparam int unsigned STEP_W = T_W;
  localparam int unsigned FAST_STEPS = 5;

  typedef enum logic [1:0] {
    IP_CMD,
    IP_DATA,
    IP_END
  } issue_phase_e;

  // SIZES
  logic [WCNT_W-1:0] seed_words;
  logic [WCNT_W-1:0] dig_words;
  logic [7:0] lb8;
  logic [NODE_IDX_W-1:0] t_ext;
  logic [STEP_W-1:0] steps;

  assign lb8 = 8'(lb_i);
  assign seed_words = WCNT_W'(lb_i >> 3);
  assign dig_words = WCNT_W'(lb_i >> 2);
  assign t_ext = NODE_IDX_W'(t_i);

  // rounds of group g times LB, as shift-adds of LB / 8 in {2, 3, 4}
  function automatic logic [BUDGET_W-1:0] group_bytes(input logic [T_W-1:0] count,
                                                      input logic [5:0] lb);
    logic [BUDGET_W-1:0] c;
    c = BUDGET_W'(count);
    unique case (lb)
      6'd16:   return c << 4;
      6'd24:   return (c << 4) + (c << 3);
      default: return c << 5;
    endcase
  endfunction

  // CONTROL STATE
  logic active_q;
  logic merkle_q;
  logic fast_q;
  logic [STEP_W-1:0] iss_step_q;
  issue_phase_e iss_phase_q;
  logic [NODE_IDX_W-1:0] iss_node_q;  // truncated: node j of the step
  logic [NODE_IDX_W-1:0] iss_tok_q;  // abs tokens fed in this step
  logic [WCNT_W-1:0] iss_word_q;
  logic [STEP_W-1:0] rd_step_q;
  logic [NODE_IDX_W-1:0] rd_addr_q;
  logic rd_tok_q;  // truncated Merkle: right child next
  logic rd_done_q;
  logic [1:0] inflight_q;
  logic [1:0] fifo_count_q;
  logic [DIGEST_W-1:0] fifo_q[2];
  logic fifo_head_q;  // entry of the oldest node
  logic [DIGEST_W-1:0] fifo_first, fifo_second;
  logic cap_active_q;
  logic [NODE_IDX_W-1:0] cap_addr_q;
  logic [NODE_IDX_W-1:0] cap_last_q;
  logic [WCNT_W-1:0] cap_word_q;
  logic [WCNT_W-1:0] cap_chunk_q;
  logic [DIGEST_W-1:0] asm_q;
  logic wr_valid_q;
  logic [NODE_IDX_W-1:0] wr_addr_q;
  logic [DIGEST_W-1:0] wr_data_q;
  logic [BUDGET_W-1:0] owed_q;  // sponge commands without their done

  assign steps  = fast_q ? STEP_W'(FAST_STEPS) : STEP_W'(t_i) - 1'b1;
  assign busy_o = active_q;

  // STEP OF THE ISSUER
  // SeedLeaves, truncated: step j absorbs seed[j] || salt, squeezes the
  // children 2j+1, 2j+2. Fast: step 0 makes the four middle seeds, step
  // 1+g the leaves of group g. TreeRoot, truncated: step s hashes the
  // children of node t-2-s. Fast: steps 0 to 3 hash the leaves of a group,
  // step 4 the four middle nodes.
  logic [1:0] iss_group;
  logic [T_W-1:0] iss_count;
  logic [NODE_IDX_W-1:0] iss_tokens;  // memory nodes absorbed by the step
  logic step_ff;
  shake_cmd_t step_cmd;
  logic [NODE_IDX_W-1:0] step_first;
  logic [NODE_IDX_W-1:0] step_last;
  logic [WCNT_W-1:0] step_chunk;

  always_comb begin
    iss_group = merkle_q ? 2'(iss_step_q) : 2'(iss_step_q - 1'b1);
    iss_count = bound_i[3'(iss_group)+3'd1] - bound_i[3'(iss_group)];
    iss_tokens = '0;
    step_ff = 1'b1;
    step_cmd = '0;
    step_first = '0;
    step_last = '0;
    step_chunk = merkle_q ? dig_words : seed_words;
    if (!merkle_q && !fast_q) begin
      step_cmd =
          sponge(shake256_i, 1'b0, DS_W'(iss_node_q), ABS_TREE_FF, 1'b1, BUDGET_W'(lb8) << 1);
      step_first = (iss_node_q << 1) + 1'b1;
      step_last = (iss_node_q << 1) + NODE_IDX_W'(2);
    end else if (!merkle_q) begin
      if (iss_step_q == '0) begin
        step_cmd   = sponge(shake256_i, 1'b0, '0, ABS_TREE_FF, 1'b1, BUDGET_W'(lb8) << 2);
        step_first = NODE_IDX_W'(1);
        step_last  = NODE_IDX_W'(4);
      end else begin
        step_cmd = sponge(shake256_i, 1'b0, DS_W'(iss_step_q), ABS_TREE_FF, 1'b1,
                          group_bytes(iss_count, lb_i));
        step_first = NODE_IDX_W'(FAST_LEAF_BASE) + NODE_IDX_W'(bound_i[3'(iss_group)]);
        step_last = NODE_IDX_W'(FAST_LEAF_BASE - 1) + NODE_IDX_W'(bound_i[3'(iss_group)+3'd1]);
      end
    end else if (!fast_q) begin
      step_cmd = sponge(shake256_i, 1'b1, DS_W'(iss_node_q) + 1'b1, ABS_TREE_FF, 1'b1,
                        BUDGET_W'(lb8) << 1);
      step_first = iss_node_q;
      step_last = iss_node_q;
    end else begin
      step_ff = 1'b0;
      if (iss_step_q == STEP_W'(FAST_STEPS - 1)) begin
        step_cmd   = sponge(shake256_i, 1'b1, DS_W'(1), ABS_TREE, 1'b1, BUDGET_W'(lb8) << 1);
        iss_tokens = NODE_IDX_W'(4);
      end else begin
        step_cmd = sponge(shake256_i, 1'b1, DS_W'(2) + DS_W'(iss_group), ABS_TREE, 1'b1,
                          BUDGET_W'(lb8) << 1);
        step_first = NODE_IDX_W'(1) + NODE_IDX_W'(iss_group);
        iss_tokens = NODE_IDX_W'(iss_count);
      end
      step_last = step_first;
    end
  end

  // HANDSHAKES
  logic cmd_fire;
  logic ff_fire;
  logic abs_fire;
  logic sqz_fire;
  logic need_two;
  logic node_end;  // last word of an absorbed node
  logic step_end;
  logic pop_one;
  logic pop_two;

  // STEP REGISTERS
  // The step's command, kind and token count are registered from the step counters, and the
  // command is offered from the second cycle of IP_CMD, so the sponge command and the stream
  // controls leave the unit from flops. The sponge is still busy with the previous step then.
  shake_cmd_t cmd_q;
  logic step_ff_q;
  logic [NODE_IDX_W-1:0] tokens_q;
  logic cmd_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_loaded_q <= 1'b0;
    else if (abort_i || start_i) cmd_loaded_q <= 1'b0;
    else cmd_loaded_q <= active_q && (iss_phase_q == IP_CMD) && !cmd_fire;
  end

  always_ff @(posedge clk_i) begin
    if (!cmd_loaded_q) begin
      cmd_q <= step_cmd;
      step_ff_q <= step_ff;
      tokens_q <= iss_tokens;
    end
  end

  // CORE OF A STEP
  // With two paths SeedLeaves alternates its steps between the cores: truncated step j runs on
  // core j mod 2, and fast group g on core g mod 2 after the middle seeds on core 0. TreeRoot
  // stays on core 0. Core 1's output arrives on a stream of its own and has its own capture and
  // write slot, so a beat goes to the oldest step of the core that squeezed it.
  logic step_core;
  logic cmd_core;  // core of the offered command
  logic core0_hold;  // the write slot of core 1 takes the memory port first
  logic core0_write;
  logic split_mem_write;
  logic [NODE_IDX_W-1:0] split_mem_addr;
  logic [DIGEST_W-1:0] split_mem_data;
  logic split_hazard;
  logic split_busy;

  assign need_two = merkle_q && !fast_q;
  assign shake_cmd_valid_o = active_q && (iss_phase_q == IP_CMD) && cmd_loaded_q && !abort_i;
  assign shake_core_o = cmd_core;
  // every Sign-side sponge call runs with the shadow state
  always_comb begin
    shake_cmd_o = cmd_q;
    shake_cmd_o.secret = 1'b1;
  end
  assign cmd_fire = shake_cmd_valid_o && shake_cmd_ready_i;

  assign ff_valid_o = active_q && (iss_phase_q == IP_DATA) && step_ff_q && !abort_i &&
      (fifo_count_q >= (need_two ? 2'd2 : 2'd1));
  assign ff_fire = ff_valid_o && ff_ready_i;

  always_comb begin
    ff_o = '0;
    if (merkle_q) begin
      ff_o.data   = join_digests(fifo_first, fifo_second, lb_i);
      ff_o.nbytes = lb8 << 2;
    end else begin
      ff_o.data   = join_seed_salt(fifo_first[SEED_W-1:0], salt_i, lb_i);
      ff_o.nbytes = (lb8 << 1) + lb8;
    end
  end

  assign node_end = (iss_word_q + 1'b1 == dig_words);
  assign step_end = node_end && (iss_tok_q + 1'b1 == tokens_q);
  assign abs_valid_o = active_q && (iss_phase_q == IP_DATA) && !step_ff_q && !abort_i &&
      (fifo_count_q != '0);
  assign abs_fire = abs_valid_o && abs_ready_i;

  always_comb begin
    abs_o = '0;
    abs_o.data = fifo_first[iss_word_q[2:0]*WORD_W+:WORD_W];
    abs_o.nbytes = 4'd8;
    abs_o.last = step_end;
  end

  assign pop_one = (ff_fire && !need_two) || (abs_fire && node_end);
  assign pop_two = ff_fire && need_two;

  // ISSUER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      merkle_q <= 1'b0;
      fast_q <= 1'b0;
      iss_step_q <= '0;
      iss_phase_q <= IP_CMD;
      iss_node_q <= '0;
      iss_tok_q <= '0;
      iss_word_q <= '0;
    end else if (abort_i) begin
      active_q <= 1'b0;
      iss_phase_q <= IP_CMD;
    end else if (start_i) begin
      active_q <= 1'b1;
      merkle_q <= merkle_i;
      fast_q <= fast_i;
      iss_step_q <= '0;
      iss_phase_q <= IP_CMD;
      iss_node_q <= merkle_i ? t_ext - NODE_IDX_W'(2) : '0;
      iss_tok_q <= '0;
      iss_word_q <= '0;
    end else begin
      if (done_o) active_q <= 1'b0;
      unique case (iss_phase_q)
        IP_CMD:  if (cmd_fire) iss_phase_q <= IP_DATA;
        IP_DATA: begin
          if (abs_fire) begin
            iss_word_q <= node_end ? '0 : iss_word_q + 1'b1;
            if (node_end) iss_tok_q <= iss_tok_q + 1'b1;
          end
          if (ff_fire || (abs_fire && step_end)) begin
            iss_tok_q   <= '0;
            iss_step_q  <= iss_step_q + 1'b1;
            iss_node_q  <= merkle_q ? iss_node_q - 1'b1 : iss_node_q + 1'b1;
            iss_phase_q <= (iss_step_q + 1'b1 == steps) ? IP_END : IP_CMD;
          end
        end
        default: ;
      endcase
    end
  end

  // READER
  // Operands are read in absorb order into a two-node queue. A read waits
  // until the commands of every earlier step are accepted and while the
  // node is still owed by the squeeze in flight, so a child is never read
  // before its parent's output has reached the memory.
  logic [STEP_W-1:0] accepted;
  logic [NODE_IDX_W-1:0] rd_next_addr;
  logic [STEP_W-1:0] rd_next_step;
  logic rd_next_done;
  logic [T_W-1:0] rd_group_end;  // last round of the group after rd_step_q
  logic rd_hazard;
  logic rd_issue;
  logic mem_write;

  assign accepted = iss_step_q + STEP_W'(iss_phase_q != IP_CMD);
  assign rd_hazard = (wr_valid_q && (rd_addr_q == wr_addr_q)) ||
      (cap_active_q && (rd_addr_q >= cap_addr_q) && (rd_addr_q <= cap_last_q)) || split_hazard;
  assign core0_write = wr_valid_q && !core0_hold;
  assign mem_write = core0_write || split_mem_write;
  assign rd_issue = active_q && !abort_i && !rd_done_q && !mem_write && !rd_hazard &&
      (rd_step_q <= accepted) && (({1'b0, fifo_count_q} + {1'b0, inflight_q}) < 3'd2);

  always_comb begin
    rd_group_end = bound_i[4];
    for (int unsigned g = 1; g < 5; g++) begin
      if (3'(rd_step_q) + 3'd1 == 3'(g)) rd_group_end = bound_i[g];
    end
  end

  always_comb begin
    rd_next_addr = rd_addr_q + 1'b1;
    rd_next_step = rd_step_q + 1'b1;
    rd_next_done = 1'b0;
    if (!merkle_q) begin
      rd_next_done = (rd_next_step == steps);
    end else if (!fast_q) begin
      rd_next_step = rd_tok_q ? rd_step_q + 1'b1 : rd_step_q;
      rd_next_addr = rd_tok_q ? rd_addr_q - NODE_IDX_W'(3) : rd_addr_q + 1'b1;
      rd_next_done = rd_tok_q && (rd_next_step == steps);
    end else if (rd_step_q == STEP_W'(FAST_STEPS - 1)) begin
      rd_next_step = rd_step_q;
      rd_next_done = (rd_addr_q == NODE_IDX_W'(4));
    end else begin
      rd_next_step = rd_step_q;
      if (rd_next_addr == NODE_IDX_W'(FAST_LEAF_BASE) + NODE_IDX_W'(rd_group_end)) begin
        rd_next_step = rd_step_q + 1'b1;
      end
      if (rd_next_addr == t_ext + NODE_IDX_W'(FAST_LEAF_BASE)) rd_next_addr = NODE_IDX_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_step_q  <= '0;
      rd_addr_q  <= '0;
      rd_tok_q   <= 1'b0;
      rd_done_q  <= 1'b1;
      inflight_q <= '0;
    end else if (abort_i) begin
      rd_done_q  <= 1'b1;
      inflight_q <= '0;
    end else if (start_i) begin
      rd_step_q  <= '0;
      rd_tok_q   <= 1'b0;
      rd_done_q  <= 1'b0;
      inflight_q <= '0;
      if (!merkle_i) rd_addr_q <= '0;
      else if (!fast_i) rd_addr_q <= (t_ext << 1) - NODE_IDX_W'(3);
      else rd_addr_q <= NODE_IDX_W'(FAST_LEAF_BASE);
    end else begin
      if (active_q) inflight_q <= inflight_q + 2'(rd_issue) - 2'(mem_rvalid_i);
      if (rd_issue) begin
        rd_addr_q <= rd_next_addr;
        rd_step_q <= rd_next_step;
        rd_tok_q  <= merkle_q && !fast_q && !rd_tok_q;
        rd_done_q <= rd_next_done;
      end
    end
  end

  // OPERAND QUEUE
  logic [1:0] fifo_after_pop;

  assign fifo_after_pop = fifo_count_q - (pop_two ? 2'd2 : 2'(pop_one));

  // The two entries stay in place and a pop moves the head, so the stream readies reach
  // only the count and head and no node register. A node read back goes behind the held
  // ones, whatever leaves in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
      fifo_head_q  <= 1'b0;
    end else if (abort_i || start_i) begin
      fifo_count_q <= '0;
      fifo_head_q  <= 1'b0;
    end else begin
      fifo_count_q <= fifo_after_pop + 2'(mem_rvalid_i && active_q);
      fifo_head_q  <= fifo_head_q ^ pop_one;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rvalid_i) fifo_q[fifo_head_q^fifo_count_q[0]] <= mem_rdata_i;
  end

  assign fifo_first  = fifo_q[fifo_head_q];
  assign fifo_second = fifo_q[!fifo_head_q];

  // CAPTURE
  logic [DIGEST_W-1:0] asm_word_in;
  logic cap_chunk_end;
  logic [DIGEST_W-1:0] cap_mask;

  assign sqz_ready_o = abort_i || (active_q && cap_active_q);
  assign sqz_fire = sqz_valid_i && active_q && cap_active_q && !abort_i;
  assign cap_chunk_end = (cap_word_q + 1'b1 == cap_chunk_q);
  assign cap_mask = merkle_q ? dig_mask(lb_i) : DIGEST_W'(seed_mask(lb_i));

  always_comb begin
    asm_word_in = asm_q;
    asm_word_in[cap_word_q[2:0]*WORD_W+:WORD_W] = sqz_i.data;
  end

  logic cap_active_d;
  logic [NODE_IDX_W-1:0] cap_addr_d;
  logic [NODE_IDX_W-1:0] cap_last_d;
  logic [WCNT_W-1:0] cap_word_d;
  logic [WCNT_W-1:0] cap_chunk_d;
  logic wr_valid_d;
  logic [NODE_IDX_W-1:0] wr_addr_d;
  logic [BUDGET_W-1:0] owed_d;

  always_comb begin
    cap_active_d = cap_active_q;
    cap_addr_d = cap_addr_q;
    cap_last_d = cap_last_q;
    cap_word_d = cap_word_q;
    cap_chunk_d = cap_chunk_q;
    wr_valid_d = wr_valid_q;
    wr_addr_d = wr_addr_q;
    owed_d = owed_q;
    if (abort_i) begin
      cap_active_d = 1'b0;
      wr_valid_d = 1'b0;
      owed_d = '0;
    end else if (start_i) begin
      cap_active_d = 1'b0;
      cap_word_d = '0;
      owed_d = '0;
      // SeedLeaves first writes the root seed into node 0
      wr_valid_d = !merkle_i;
      wr_addr_d = '0;
    end else begin
      owed_d = owed_q + BUDGET_W'(cmd_fire && !cmd_core) -
          BUDGET_W'(shake_done_i[0] && active_q && owed_q != '0);
      if (core0_write) wr_valid_d = 1'b0;
      if (sqz_fire) begin
        cap_word_d = cap_chunk_end ? '0 : cap_word_q + 1'b1;
        if (cap_chunk_end) begin
          wr_valid_d = 1'b1;
          wr_addr_d  = cap_addr_q;
          cap_addr_d = cap_addr_q + 1'b1;
          if (cap_addr_q == cap_last_q) cap_active_d = 1'b0;
        end
      end
      // The last beat of a step reaches the capture through the unit's port register a cycle
      // after the sponge hands it over, and the sponge may take the next command in that
      // cycle. The next step's capture then starts as the last beat is written.
      if (cmd_fire && !cmd_core) begin
        cap_active_d = 1'b1;
        cap_addr_d   = step_first;
        cap_last_d   = step_last;
        cap_word_d   = '0;
        cap_chunk_d  = step_chunk;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_active_q <= 1'b0;
      cap_addr_q <= '0;
      cap_last_q <= '0;
      cap_word_q <= '0;
      cap_chunk_q <= '0;
      wr_valid_q <= 1'b0;
      wr_addr_q <= '0;
      owed_q <= '0;
    end else begin
      cap_active_q <= cap_active_d;
      cap_addr_q <= cap_addr_d;
      cap_last_q <= cap_last_d;
      cap_word_q <= cap_word_d;
      cap_chunk_q <= cap_chunk_d;
      wr_valid_q <= wr_valid_d;
      wr_addr_q <= wr_addr_d;
      owed_q <= owed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) wr_data_q <= DIGEST_W'(root_seed_i);
    else if (sqz_fire && cap_chunk_end) wr_data_q <= asm_word_in & cap_mask;
    if (sqz_fire) asm_q <= asm_word_in;
  end

  // MEMORY PORT
  assign mem_req_o = mem_write || rd_issue;
  assign mem_we_o = mem_write;
  assign mem_addr_o = split_mem_write ? split_mem_addr : (mem_write ? wr_addr_q : rd_addr_q);
  assign mem_wdata_o = split_mem_write ? split_mem_data : wr_data_q;
  assign root_we_o = core0_write && merkle_q && (wr_addr_q == '0);

  // SECOND CORE
  if (PATHS > 1) begin : g_split
    logic core_q;
    logic active1_q;
    logic [NODE_IDX_W-1:0] addr1_q;
    logic [NODE_IDX_W-1:0] last1_q;
    logic [WCNT_W-1:0] word1_q;
    logic [SEED_W-1:0] asm1_q;
    logic [BUDGET_W-1:0] owed1_q;  // core 1's sponge commands without their done
    logic slot1_q;  // core 1's write slot holds a node
    logic [NODE_IDX_W-1:0] slot1_addr_q;
    logic [SEED_W-1:0] slot1_data_q;
    logic turn1_q;  // core 1's slot goes first when both slots wait
    logic fire1;
    logic chunk_end1;
    logic [SEED_W-1:0] asm1_in;

    assign step_core = !merkle_q &&
        (fast_q ? ((iss_step_q != '0) && !iss_step_q[0]) : iss_step_q[0]);

    always_ff @(posedge clk_i) begin
      if (!cmd_loaded_q) core_q <= step_core;
    end

    assign cmd_core = core_q;
    assign split_o = active_q && !merkle_q;

    // capture of core 1
    assign split_sqz_ready_o = abort_i || (active_q && active1_q);
    assign fire1 = split_sqz_valid_i && active_q && active1_q && !abort_i;
    assign chunk_end1 = (word1_q + 1'b1 == seed_words);

    always_comb begin
      asm1_in = asm1_q;
      asm1_in[word1_q[1:0]*WORD_W+:WORD_W] = split_sqz_i.data;
    end

    // Both slots fill at most every second cycle, because a seed has two words or more, so a
    // slot that waits one cycle for the other is written before it fills again.
    assign core0_hold = slot1_q && (!wr_valid_q || turn1_q);
    assign split_mem_write = slot1_q && core0_hold;
    assign split_mem_addr = slot1_addr_q;
    assign split_mem_data = DIGEST_W'(slot1_data_q);

    logic active1_d;
    logic [NODE_IDX_W-1:0] addr1_d;
    logic [NODE_IDX_W-1:0] last1_d;
    logic [WCNT_W-1:0] word1_d;
    logic [BUDGET_W-1:0] owed1_d;
    logic slot1_d;
    logic [NODE_IDX_W-1:0] slot1_addr_d;
    logic turn1_d;

    always_comb begin
      active1_d = active1_q;
      addr1_d = addr1_q;
      last1_d = last1_q;
      word1_d = word1_q;
      owed1_d = owed1_q;
      slot1_d = slot1_q;
      slot1_addr_d = slot1_addr_q;
      turn1_d = turn1_q;
      if (abort_i) begin
        active1_d = 1'b0;
        owed1_d   = '0;
        slot1_d   = 1'b0;
      end else if (start_i) begin
        active1_d = 1'b0;
        word1_d   = '0;
        owed1_d   = '0;
        slot1_d   = 1'b0;
        turn1_d   = 1'b0;
      end else begin
        owed1_d = owed1_q + BUDGET_W'(cmd_fire && cmd_core) -
            BUDGET_W'(shake_done_i[PATHS-1] && active_q && owed1_q != '0);
        if (slot1_q && wr_valid_q) turn1_d = !turn1_q;
        if (split_mem_write) slot1_d = 1'b0;
        if (fire1) begin
          word1_d = chunk_end1 ? '0 : word1_q + 1'b1;
          if (chunk_end1) begin
            slot1_d = 1'b1;
            slot1_addr_d = addr1_q;
            addr1_d = addr1_q + 1'b1;
            if (addr1_q == last1_q) active1_d = 1'b0;
          end
        end
        // as on core 0, the next step's capture may start with the last beat of the step before
        if (cmd_fire && cmd_core) begin
          active1_d = 1'b1;
          addr1_d   = step_first;
          last1_d   = step_last;
          word1_d   = '0;
        end
      end
    end

    // CAPTURE STATE CHECK
    // One parity bit per core over its capture, write slot and owed count, written from the
    // next state. A flip shows for one cycle, in which the side's fault flag takes it.
    logic [PATHS-1:0] cap_parity_d;
    logic [PATHS-1:0] cap_parity_q;

    assign cap_parity_d[0] = ^{cap_active_d, cap_addr_d, cap_last_d, cap_word_d, cap_chunk_d,
                               wr_valid_d, wr_addr_d, owed_d};
    assign cap_parity_d[PATHS-1] = ^{active1_d, addr1_d, last1_d, word1_d, owed1_d, slot1_d,
                                     slot1_addr_d, turn1_d};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active1_q <= 1'b0;
        addr1_q <= '0;
        last1_q <= '0;
        word1_q <= '0;
        owed1_q <= '0;
        slot1_q <= 1'b0;
        slot1_addr_q <= '0;
        turn1_q <= 1'b0;
        cap_parity_q <= '0;
      end else begin
        active1_q <= active1_d;
        addr1_q <= addr1_d;
        last1_q <= last1_d;
        word1_q <= word1_d;
        owed1_q <= owed1_d;
        slot1_q <= slot1_d;
        slot1_addr_q <= slot1_addr_d;
        turn1_q <= turn1_d;
        cap_parity_q <= cap_parity_d;
      end
    end

    assign error_o = (cap_parity_q[0] != ^{cap_active_q, cap_addr_q, cap_last_q, cap_word_q,
                                           cap_chunk_q, wr_valid_q, wr_addr_q, owed_q}) ||
        (cap_parity_q[PATHS-1] != ^{active1_q, addr1_q, last1_q, word1_q, owed1_q, slot1_q,
                                    slot1_addr_q, turn1_q});

    always_ff @(posedge clk_i) begin
      if (fire1) asm1_q <= asm1_in;
      if (fire1 && chunk_end1) slot1_data_q <= asm1_in & seed_mask(lb_i);
    end

    assign split_hazard = (active1_q && (rd_addr_q >= addr1_q) && (rd_addr_q <= last1_q)) ||
        (slot1_q && (rd_addr_q == slot1_addr_q));
    assign split_busy = active1_q || slot1_q || (owed1_q != '0);

    `CEL_ASSERT_DIS(BuildSplitSeedsOnly, (cmd_fire && cmd_core) |-> !merkle_q, abort_i)
    `CEL_ASSERT_DIS(BuildSplitNoStrayDone, shake_done_i[PATHS-1] && active_q |-> (owed1_q != '0),
                    abort_i)
    `CEL_ASSERT_DIS(BuildSplitFullBeats, fire1 |-> (split_sqz_i.nbytes == 4'd8), abort_i)
    `CEL_ASSERT_DIS(BuildSplitSqzLast,
                    fire1 |-> (split_sqz_i.last == (chunk_end1 && addr1_q == last1_q)), abort_i)
    `CEL_ASSERT_DIS(BuildSplitSlotFree, (fire1 && chunk_end1) |-> !slot1_q || split_mem_write,
                    abort_i)
    `CEL_ASSERT_DIS(BuildSplitSlotsApart, !(slot1_q && wr_valid_q && (slot1_addr_q == wr_addr_q)),
                    abort_i)
    `CEL_ASSERT(BuildSplitCmdAtCaptureEnd,
                (!abort_i && cmd_fire && cmd_core && active1_q &&
                 !(fire1 && chunk_end1 && (addr1_q == last1_q))) |=> abort_i)
  end else begin : g_one_core
    logic unused_split;

    assign step_core = 1'b0;
    assign cmd_core = 1'b0;
    assign split_o = 1'b0;
    assign split_sqz_ready_o = 1'b0;
    assign core0_hold = 1'b0;
    assign split_mem_write = 1'b0;
    assign split_mem_addr = '0;
    assign split_mem_data = '0;
    assign split_hazard = 1'b0;
    assign split_busy = 1'b0;
    assign error_o = 1'b0;
    assign unused_split = split_sqz_valid_i ^ (^split_sqz_i);
  end

  // COMPLETION
  assign done_o = active_q && !abort_i && !start_i && (iss_phase_q == IP_END) && !cap_active_q &&
      !wr_valid_q && (owed_q == '0) && !split_busy && (shake_done_i == '0);

  // ASSERTIONS
  `CEL_ASSERT_DIS(
      BuildStepSettled,
      (iss_phase_q == IP_DATA) |-> (cmd_q == step_cmd) && (step_ff_q == step_ff) && (tokens_q == iss_tokens) && (cmd_core == step_core),
      abort_i || !active_q)
  `CEL_ASSERT_HANDSHAKE(BuildCmdHold, shake_cmd_valid_o, shake_cmd_ready_i, shake_cmd_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(BuildFfHold, ff_valid_o, ff_ready_i, ff_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(BuildAbsHold, abs_valid_o, abs_ready_i, abs_o, abort_i)
  `CEL_ASSERT_DIS(BuildQueueBound, ({1'b0, fifo_count_q} + {1'b0, inflight_q}) <= 3'd2,
                  abort_i || !active_q)
  `CEL_ASSERT_DIS(BuildReadOrdered, mem_rvalid_i |-> (inflight_q != '0), abort_i || !active_q)
  // a command taken during a capture meets its last beat, or is the unit's abort cycle, in
  // which the sponge port shows ready and the unit is killed a cycle later
  `CEL_ASSERT(
      BuildCmdAtCaptureEnd,
      (!abort_i && cmd_fire && !cmd_core && cap_active_q && !(sqz_fire && cap_chunk_end && (cap_addr_q == cap_last_q))) |=> abort_i)
  `CEL_ASSERT_DIS(BuildSqzFullBeats, sqz_fire |-> (sqz_i.nbytes == 4'd8), abort_i)
  `CEL_ASSERT_DIS(BuildSqzLast,
                  sqz_fire |-> (sqz_i.last == (cap_chunk_end && cap_addr_q == cap_last_q)), abort_i)
  `CEL_ASSERT_DIS(BuildNoStrayDone, shake_done_i[0] && active_q |-> (owed_q != '0), abort_i)
  `CEL_ASSERT_DIS(BuildWriteSlotFree, (sqz_fire && cap_chunk_end) |-> !wr_valid_q || core0_write,
                  abort_i)
  `CEL_ASSERT_DIS(BuildEmptyAtEnd,
                  done_o |-> (fifo_count_q == '0) && (inflight_q == '0) && rd_done_q, abort_i)
endmodule
