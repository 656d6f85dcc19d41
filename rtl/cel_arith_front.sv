// Front end of the arithmetic unit: command intake and W products, then element issue.
module cel_arith_front
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter  int unsigned LANES        = LANES_DEFAULT,
    parameter  int unsigned PATHS        = PATHS_DEFAULT,
    parameter  int unsigned UFIFO_DEPTH  = 8,
    localparam int unsigned SLOTS        = 2 * PATHS,
    localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              kill_i,
    input  logic                                              sweep_done_i,
    input  set_cfg_t                                          cfg_i,
    // commands, with the constants of the command's set
    input  logic                                              cmd_valid_i,
    output logic                                              cmd_ready_o,
    input  arith_cmd_t                                        cmd_i,
    output logic                                              op_built_o,
    input  red_const_t                                        cmd_const_i,
    output arith_op_e                                         op_o,
    output red_const_t                                        a_const_o,
    output logic       [                SET_W-1:0]            set_o,
    output red_const_t                                        const_o,
    output elem_t                                             chal_o,
    output logic                                              done_o,
    // result slots
    input  logic                                              slot_free_i,
    input  logic       [         SLOT_INDEX_W-1:0]            slot_claim_ptr_i,
    input  logic                                              slots_idle_i,
    input  logic                                              slots_settled_i,
    output logic                                              claim_o,
    output logic       [         SLOT_INDEX_W-1:0]            take_slot_o,
    output logic       [         SLOT_INDEX_W-1:0]            issue_slot_o,
    output logic                                              hand_o,
    output logic                                              issue_busy_o,
    output logic                                              fe_complete_o,
    // chall1 memory
    output logic                                              ch1_start_o,
    output logic                                              ch1_load_o,
    input  logic       [                EPB_W-1:0]            ch1_take_i,
    input  logic                                              ch1_load_end_i,
    output logic                                              ch1_read_o,
    output logic       [              ROUND_W-1:0]            ch1_round_o,
    output logic                                              round_error_o,
    output logic                                              ch1_capture_o,
    output logic                                              ch1_check_o,
    input  elem_t                                             chal_i,
    output logic                                              clear_o,
    output logic       [        CHALL1_ADDR_W-1:0]            clear_addr_o,
    output logic                                              clear_vectors_o,
    // element inputs, F_p as seen by the take and by the issue stage
    input  logic       [                EPB_W-1:0]            take_fp_avail_i,
    input  elem_t      [       ELEMS_PER_BEAT-1:0]            take_fp_elem_i,
    input  logic       [                EPB_W-1:0]            issue_fp_avail_i,
    input  elem_t      [       ELEMS_PER_BEAT-1:0]            issue_fp_elem_i,
    output logic       [                EPB_W-1:0]            fp_take_o,
    output logic       [                EPB_W-1:0]            take_fp_take_o,
    output logic       [                EPB_W-1:0]            issue_fp_take_o,
    input  logic       [                EPB_W-1:0]            fzin_avail_i,
    input  elem_t      [       ELEMS_PER_BEAT-1:0]            fzin_elem_i,
    output logic       [                EPB_W-1:0]            fzin_take_o,
    input  logic       [                EPB_W-1:0]            epin_avail_i,
    input  elem_t      [       ELEMS_PER_BEAT-1:0]            epin_elem_i,
    output logic       [                EPB_W-1:0]            epin_take_o,
    input  logic                                              y_valid_i,
    output logic                                              y_ready_o,
    input  logic       [                EPB_W-1:0]            y_count_i,
    // v from cel_mat
    input  elem_t      [                MAX_N-1:0]            v_i,
    input  logic                                              v_loaded_i,
    input  elem_t      [              2*PATHS-1:0][MAX_N-1:0] v_buf_i,
    input  logic       [                  N_W-1:0]            v_written_i,
    output logic       [               VBUF_W-1:0]            take_buffer_o,
    input  logic       [               VBUF_W-1:0]            issue_buffer_i,
    output logic                                              source_error_o,
    // vector registers and their writes by the front end
    input  elem_t      [                SLOTS-1:0][MAX_N-1:0] ybank_i,
    input  elem_t      [                      1:0][MAX_N-1:0] zvec_i,
    output logic                                              y_in_o,
    output logic       [                  N_W-1:0]            y_in_pos_o,
    output logic       [                EPB_W-1:0]            u_take_o,
    output logic       [                  N_W-1:0]            u_pos_o,
    output logic       [         SLOT_INDEX_W-1:0]            u_slot_o,
    output elem_t      [       ELEMS_PER_BEAT-1:0]            u_elem_o,
    output logic       [                EPB_W-1:0]            zin_take_o,
    output logic       [                  N_W-1:0]            zin_index_o,
    output logic       [                  N_W-1:0]            zin_pos_o,
    output elem_t      [       ELEMS_PER_BEAT-1:0]            zin_elem_o,
    // element pipeline
    output logic                                              elem_valid_o,
    output logic       [                  N_W-1:0]            elem_index_o,
    output logic       [                      1:0]            elem_pair_o,
    output logic       [                      1:0]            elem_dest_o,
    output elem_t      [                      1:0]            elem_x_o,
    output elem_t      [                      1:0]            elem_b_o,
    output elem_t      [                      1:0]            elem_add_o,
    input  logic                                              out_valid_i,
    input  logic       [$clog2(UFIFO_DEPTH+1)-1:0]            ufifo_level_i,
    input  logic                                              ufifo_push_i,
    // matrix passes
    input  logic                                              a_busy_i,
    input  logic                                              a_done_i,
    output logic                                              a_start_o,
    output pass_cfg_t                                         a_cfg_o,
    input  logic                                              b_busy_i,
    input  logic                                              b_dual_i,
    output logic                                              b_start_o,
    output pass_cfg_t                                         b_cfg_o,
    output logic                                              id_ready_o,
    // e-bar and e' towards cel_mat
    output logic                                              e_we_o,
    output e_write_t                                          e_write_o,
    output logic                                              ep_start_o,
    output ep_start_t                                         ep_start_cfg_o,
    output logic                                              ep_wr_valid_o,
    output es_beat_t                                          ep_wr_o
);
  `include "cel_assert.svh"

  localparam int unsigned HALF_COLS = LANES * COLS_PER_GROUP;
  localparam int unsigned HALF_SHIFT = $clog2(HALF_COLS);
  localparam int unsigned INFLIGHT_W = 5;
  localparam int unsigned VAVAIL_W = (PATHS > 1) ? 3 : 2;  // v buffers loaded and not yet read
  localparam bit RSDP_OVERLAP = (PATHS > 1);  // RSDP take stage beside the issue stage

  // The take stage claims a slot, reads chall1, takes y or e' and runs the W pass on half A.
  // It then hands the command to the issue stage, which sends the elements through the g^x
  // pipeline and runs the H^T pass on half B. For RSDP(G) the take stage of the next command
  // runs while the issue stage still works on this one.
  typedef enum logic [3:0] {
    TakeIdle,
    TakeChall1Wait,
    TakeChall1,
    TakeSlot,
    TakeChallenge,
    TakeYIn,
    TakeVWait,
    TakeWPass,
    TakeWWait,
    TakeHand,
    TakeClearWait,
    TakeClear
  } take_state_e;

  typedef enum logic [1:0] {
    IssueIdle,
    IssueStart,
    IssueElem,
    IssueFlush
  } issue_state_e;

  function automatic logic [EPB_W-1:0] min_take(input logic [EPB_W-1:0] avail,
                                                input logic [N_W-1:0] left);
    return (N_W'(avail) < left) ? avail : EPB_W'(left);
  endfunction

  // ---------------------------------------------------------------------------
  // COMMAND
  // ---------------------------------------------------------------------------
  take_state_e take_q, take_d;
  issue_state_e issue_q, issue_d;
  arith_op_e op_q, issue_op_q;
  logic [SET_W-1:0] set_q, issue_set_q;
  logic [ROUND_W-1:0] round_q;
  red_const_t cst_q, issue_const_q;
  elem_t issue_chal_q;
  logic [SLOT_INDEX_W-1:0] take_slot_q, issue_slot_q;
  logic rsdpg;
  logic cmd_fire;
  logic hand;
  logic op_built;
  logic issue_mac, issue_resp;
  logic src_store;
  logic late_claim, take_start;
  logic issue_owns_intake, issue_intake_done, rsdp_next;

  // Without a W pass the issue stage needs the take stage's intake counters, so RSDP commands
  // run one at a time.
  assign rsdpg = (cfg_i.desc.variant == VARIANT_RSDPG);
  // A command is taken only when its slot is free, so its e' is never held up by a claim. An
  // RSDP(G) response writes its slot only from the issue stage, so it claims the slot at the
  // hand and its W pass does not wait for the slot before it to drain.
  assign cmd_ready_o = sweep_done_i && (take_q == TakeIdle) &&
      (rsdpg || (issue_q == IssueIdle) || rsdp_next) &&
      (slot_free_i || (rsdpg && (cmd_i.op inside {AR_RESPONSE, AR_RESPONSE_STORED}))) && !kill_i;
  assign cmd_fire = cmd_valid_i && cmd_ready_o;

  // the element inputs take the path
  logic unused_path;
  assign unused_path = cmd_i.path;

  assign op_built = cmd_i.op inside {AR_CHALL1_LOAD, AR_VERIFY_ZERO, AR_RESPONSE,
                                     AR_KEYGEN_SYN, AR_COMMIT, AR_CLEAR, AR_RESPONSE_STORED};
  assign issue_mac = issue_op_q inside {AR_VERIFY_ZERO, AR_KEYGEN_SYN, AR_COMMIT};
  assign issue_resp = issue_op_q inside {AR_RESPONSE, AR_RESPONSE_STORED};
  assign src_store = (op_q == AR_RESPONSE_STORED);
  assign late_claim = rsdpg && (op_q inside {AR_RESPONSE, AR_RESPONSE_STORED});
  assign take_start = (take_q == TakeSlot) && (slot_free_i || late_claim) && !kill_i;
  assign hand = (take_q == TakeHand) && (issue_q == IssueIdle) && (slot_free_i || !late_claim) &&
      !kill_i;

  // ---------------------------------------------------------------------------
  // SET SHAPE
  // ---------------------------------------------------------------------------
  logic [N_W-1:0] n, k, n_minus_k, n_minus_m, nv;
  logic [2:0] chunks_v, chunks_w;

  assign n = cfg_i.desc.n;
  assign k = cfg_i.desc.k;
  assign n_minus_k = cfg_i.n_minus_k;
  assign n_minus_m = cfg_i.n_minus_m;
  assign nv = cfg_i.v_count;
  assign chunks_v = rsdpg ? 3'((32'(n_minus_k) + HALF_COLS - 1) >> HALF_SHIFT) :
      3'((32'(n_minus_k) + 2 * HALF_COLS - 1) >> (HALF_SHIFT + 1));
  assign chunks_w = 3'((32'(n_minus_m) + HALF_COLS - 1) >> HALF_SHIFT);

  // ---------------------------------------------------------------------------
  // INTAKE
  // ---------------------------------------------------------------------------
  // e' of AR_COMMIT goes to cel_mat and u' of AR_COMMIT to the slot. e, e' or e_G, e'_G of
  // the other Sign and response commands go into the slot's zvec.
  logic [N_W-1:0] y_in_pos_q, u_pos_q, issue_u_pos_q;
  logic [N_W-1:0] ep_pos_q, zin_pos_q;
  logic [EPB_W-1:0] ep_take, u_take, issue_u_take, zin_take;
  logic [EPB_W-1:0] fz_avail;
  elem_t [ELEMS_PER_BEAT-1:0] fz_elem;
  logic [N_W-1:0] zin_base;
  logic intake_on, zin_op, issue_zin_op, zin_on, u_on, issue_u_on, issue_u_done;

  // The whole e' vector is taken as fast as it arrives, whatever u' does, because the shake
  // squeezes every e' byte of a round before the first u' byte and FIFO Z cannot hold them all.
  assign intake_on = (take_q inside {TakeChallenge, TakeWPass, TakeWWait, TakeHand}) ||
      (!rsdpg && issue_owns_intake && (issue_q inside {IssueStart, IssueElem}));
  assign zin_op = op_q inside {AR_KEYGEN_SYN, AR_RESPONSE, AR_RESPONSE_STORED};
  assign issue_zin_op = issue_op_q inside {AR_KEYGEN_SYN, AR_RESPONSE, AR_RESPONSE_STORED};
  assign zin_on = (intake_on || (take_q == TakeSlot)) && zin_op;
  // u' of AR_COMMIT follows its e' in the take stage once the issue stage has all of its own
  // u', and the issue stage takes the rest.
  assign issue_u_done = (issue_q == IssueIdle) ||
      ((issue_op_q == AR_COMMIT) && (issue_u_pos_q == n));
  assign u_on = (take_q inside {TakeChallenge, TakeWPass, TakeWWait, TakeHand}) &&
      (op_q == AR_COMMIT) && issue_u_done;
  assign issue_u_on = (issue_q inside {IssueStart, IssueElem}) && (issue_op_q == AR_COMMIT);
  assign zin_base = rsdpg ? n_minus_m : '0;

  // With two paths the take stage of an RSDP command runs beside the issue stage once the
  // issue stage's command has all of its e' and, for a vector that writes v, cel_mat has
  // written all of its v, so the next round's e' comes in while this round's product runs.
  // The take stage's intake counters then belong to the new command.
  assign issue_owns_intake = !RSDP_OVERLAP || (take_q == TakeIdle);
  always_comb begin
    unique case (issue_op_q)
      AR_VERIFY_ZERO: issue_intake_done = 1'b1;
      AR_RESPONSE: issue_intake_done = (zin_pos_q == nv);
      AR_COMMIT: issue_intake_done = (ep_pos_q == nv) && (v_written_i == nv);
      AR_RESPONSE_STORED: issue_intake_done = (zin_pos_q == nv) && (v_written_i == nv);
      default: issue_intake_done = 1'b0;
    endcase
  end
  assign rsdp_next = RSDP_OVERLAP && !rsdpg && (issue_q != IssueIdle) && issue_intake_done;

  // stored e' of AR_RESPONSE_STORED stands in for the F_z stream
  assign fz_avail  = src_store ? epin_avail_i : fzin_avail_i;
  assign fz_elem   = src_store ? epin_elem_i : fzin_elem_i;

  always_comb begin
    logic [EPB_W-1:0] room;
    room = EPB_W'(EST_ELEMS) - EPB_W'(ep_pos_q[1:0]);
    ep_take = '0;
    u_take = '0;
    issue_u_take = '0;
    zin_take = '0;
    if (intake_on && (op_q == AR_COMMIT)) begin
      ep_take = min_take((fzin_avail_i < room) ? fzin_avail_i : room, nv - ep_pos_q);
    end
    if (u_on) u_take = min_take(take_fp_avail_i, n - u_pos_q);
    if (issue_u_on) issue_u_take = min_take(issue_fp_avail_i, n - issue_u_pos_q);
    if (zin_on) zin_take = min_take(fz_avail, nv - zin_pos_q);
    // the abort gates the takes last, which keeps it off the take arithmetic
    if (kill_i) begin
      ep_take = '0;
      u_take = '0;
      issue_u_take = '0;
      zin_take = '0;
    end
  end

  assign fzin_take_o   = src_store ? '0 : (ep_take | zin_take);
  assign epin_take_o   = src_store ? zin_take : '0;

  assign ep_wr_valid_o = (ep_take != '0);
  always_comb begin
    ep_wr_o = '0;
    ep_wr_o.elem = fzin_elem_i;
    ep_wr_o.count = ep_take;
    ep_wr_o.last = (ep_pos_q + N_W'(ep_take) == nv);
  end

  // ---------------------------------------------------------------------------
  // ELEMENT ISSUE
  // ---------------------------------------------------------------------------
  logic [VAVAIL_W-1:0] v_avail_q;
  logic v_consume, v_consume_issue;
  logic [N_W-1:0] low_q, high_q;
  logic [INFLIGHT_W-1:0] inflight_q, fifo_credit_q;
  logic id_ready_q;
  logic [2:0] chal_wait_q;
  logic [CHALL1_ADDR_W:0] clear_q;
  logic [N_W-1:0] ready_limit, ready_limit_q, resp_limit_q;
  logic pair_low_ok, pair_high_ok;
  logic [1:0] resp_count;
  logic elem_done;

  logic b_started_q;
  logic claim;
  logic ch1_re;
  logic fe_complete;
  logic a_start, b_start;
  pass_cfg_t a_cfg, b_cfg;
  logic elem_valid;
  logic [N_W-1:0] elem_index;
  logic [1:0] elem_pair;
  logic [1:0] elem_dest;
  elem_t [1:0] elem_x, elem_b, elem_add;
  logic [EPB_W-1:0] fp_take, take_fp_take, issue_fp_take;

  // elements of the matrix product whose inputs have arrived
  always_comb begin
    ready_limit = n;
    if (issue_op_q == AR_COMMIT) begin
      ready_limit = issue_u_pos_q;
      if (!rsdpg && issue_owns_intake && (v_written_i < ready_limit)) ready_limit = v_written_i;
    end else if (!rsdpg && issue_zin_op && issue_owns_intake) begin
      ready_limit = zin_pos_q;
    end
  end

  // The element picks are registered, so an element written in one cycle is picked in the next
  // and can be issued only in the one after. The arrival limits are registered to match.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_limit_q <= '0;
      resp_limit_q  <= '0;
    end else begin
      ready_limit_q <= ready_limit;
      resp_limit_q  <= (rsdpg || !issue_owns_intake) ? n : zin_pos_q;
    end
  end

  // Index flags of a MAC command, kept for the index registers and for the pair two elements on,
  // so the issue decision compares registers only.
  typedef struct packed {
    logic live;  // the index is inside its part
    logic pair;  // the next element is inside it too
    logic [N_W-1:0] need;  // elements that the pair needs
  } index_flags_t;

  function automatic index_flags_t index_flags(input logic [N_W-1:0] index,
                                               input logic [N_W-1:0] limit);
    index_flags_t flags;
    flags.live = (index < limit);
    flags.pair = ((index + 1'b1) < limit);
    flags.need = flags.pair ? index + N_W'(2) : index + 1'b1;
    return flags;
  endfunction

  index_flags_t low_flags_q, high_flags_q;
  index_flags_t low_first, high_first, low_on, high_on;

  assign low_first = index_flags('0, k);
  assign high_first = index_flags(k, n);
  assign low_on = index_flags(low_q + N_W'(2), k);
  assign high_on = index_flags(high_q + N_W'(2), n);

  assign pair_low_ok = low_flags_q.live && ((INFLIGHT_W'(ufifo_level_i) + fifo_credit_q) <
      INFLIGHT_W'(UFIFO_DEPTH)) && (low_flags_q.need <= ready_limit_q);
  // The identity part waits for the pass of this command, since the previous pass reads it.
  assign pair_high_ok = high_flags_q.live && (high_flags_q.need <= ready_limit_q) && b_started_q;
  assign elem_done = issue_mac ? ((low_q >= k) && (high_q >= n) &&
                                ((issue_op_q != AR_COMMIT) || rsdpg || !issue_owns_intake ||
                                 (ep_pos_q == nv))) :
      (low_q >= n);

  // response pairs: e' elements arrived, and u' as it comes
  always_comb begin
    logic [EPB_W-1:0] avail;
    logic [  N_W-1:0] resp_limit;
    resp_limit = resp_limit_q;
    avail = issue_fp_avail_i;
    if (avail > EPB_W'(2)) avail = EPB_W'(2);
    if (32'(avail) > 32'(resp_limit - low_q)) avail = EPB_W'(resp_limit - low_q);
    resp_count = 2'(avail);
  end

  // The b pairs are picked a cycle early with one-hot copies of the index registers, four
  // elements from each index, and registered; the issue decision then steps each window by the
  // elements it issued. The x vector is registered from its sources instead, in every cycle,
  // and the issue cycle picks the x pairs from that register with the same one-hot indices.
  localparam int unsigned SPAN = 4;
  localparam int unsigned STEP_W = 2;
  localparam int unsigned INDEX_W = $clog2(MAX_N);

  logic [MAX_N-1:0] low_hot_q, high_hot_q;
  elem_t [MAX_N-1:0] x_vector, x_vector_q;
  elem_t [SPAN-1:0] b_low_span, b_high_span;
  elem_t [1:0] x_low, x_high, b_low_q, b_high_q;
  logic [STEP_W-1:0] low_step;
  logic high_step;

  // The x source is held one-hot in a register for each group of elements, loaded at the hand,
  // so no decode of the issue registers reaches the picks. An upset would take x from another
  // vector, so the copies are compared with that decode while the stage holds a command.
  localparam int unsigned X_GROUP = 32;
  localparam int unsigned X_GROUPS = MAX_N / X_GROUP;
  localparam int unsigned X_ZVEC = 2 * PATHS;  // zvec 0, then zvec 1
  localparam int unsigned X_SOURCES = (PATHS > 1) ? X_ZVEC + 2 : X_ZVEC + 3;  // then v_i

  function automatic logic [X_SOURCES-1:0] x_source(input arith_op_e op, input logic variant_g,
                                                    input logic [SLOT_INDEX_W-1:0] slot,
                                                    input logic [VBUF_W-1:0] buffer);
    logic [X_SOURCES-1:0] hot;
    hot = '0;
    if (variant_g || !(op inside {AR_COMMIT, AR_VERIFY_ZERO})) hot[X_ZVEC+32'(slot[0])] = 1'b1;
    else if (PATHS > 1) hot[32'(buffer)] = 1'b1;
    else if (op == AR_COMMIT) hot[32'(slot)] = 1'b1;
    else hot[X_SOURCES-1] = 1'b1;
    return hot;
  endfunction

  (* keep *)
  logic [X_GROUPS-1:0][X_SOURCES-1:0] x_source_q;
  logic [X_SOURCES-1:0] x_source_issue;

  assign x_source_issue = x_source(issue_op_q, rsdpg, issue_slot_q, issue_buffer_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_source_q <= {X_GROUPS{x_source(AR_CHALL1_LOAD, 1'b0, '0, '0)}};
    end else if (hand) begin
      x_source_q <= {X_GROUPS{x_source(op_q, rsdpg, take_slot_q, take_buffer_o)}};
    end
  end

  assign source_error_o = (issue_q != IssueIdle) && (x_source_q != {X_GROUPS{x_source_issue}});

  always_comb begin
    for (int unsigned j = 0; j < MAX_N; j++) begin
      x_vector[j] = '0;
      for (int unsigned b = 0; b < 2 * PATHS; b++) begin
        x_vector[j] |= v_buf_i[b][j] & {ELEM_W{x_source_q[j/X_GROUP][b]}};
      end
      for (int unsigned z = 0; z < 2; z++) begin
        x_vector[j] |= zvec_i[z][j] & {ELEM_W{x_source_q[j/X_GROUP][X_ZVEC+z]}};
      end
      if (PATHS == 1) x_vector[j] |= v_i[j] & {ELEM_W{x_source_q[j/X_GROUP][X_SOURCES-1]}};
    end
  end

  // Most of the x sources are ports from cel_mat, so the vector is registered before the pick
  // and a port reaches only the source select within a cycle. An element written in one cycle
  // is in the register in the next and can issue in the one after, the same cycle as a b pair
  // picked a cycle ahead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x_vector_q <= '0;
    else x_vector_q <= x_vector;
  end

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      x_low[e]  = pick_hot(x_vector_q, low_hot_q, e);
      x_high[e] = pick_hot(x_vector_q, high_hot_q, e);
    end
    for (int unsigned e = 0; e < SPAN; e++) begin
      b_low_span[e]  = pick_hot(ybank_i[issue_slot_q], low_hot_q, e);
      b_high_span[e] = pick_hot(ybank_i[issue_slot_q], high_hot_q, e);
    end
  end

  // elements issued from each index this cycle
  always_comb begin
    low_step  = '0;
    high_step = 1'b0;
    if (elem_valid) begin
      if (elem_dest == DEST_ID_ROW) high_step = 1'b1;
      else low_step = issue_mac ? STEP_W'(2) : STEP_W'(resp_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_low_q  <= '0;
      b_high_q <= '0;
    end else begin
      case (low_step)
        STEP_W'(1): b_low_q <= b_low_span[2:1];
        STEP_W'(2): b_low_q <= b_low_span[3:2];
        default:    b_low_q <= b_low_span[1:0];
      endcase
      b_high_q <= high_step ? b_high_span[3:2] : b_high_span[1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // TAKE STAGE
  // ---------------------------------------------------------------------------
  always_comb begin
    take_d = take_q;
    claim = 1'b0;
    ch1_re = 1'b0;
    a_start = 1'b0;
    a_cfg = '0;
    y_ready_o = kill_i;
    v_consume = 1'b0;
    unique case (take_q)
      TakeIdle: begin
        if (cmd_fire && op_built) begin
          unique case (cmd_i.op)
            AR_CHALL1_LOAD: take_d = TakeChall1Wait;
            AR_CLEAR: take_d = TakeClearWait;
            default: take_d = TakeSlot;
          endcase
        end
      end
      TakeClearWait: begin
        if (slots_idle_i && (issue_q == IssueIdle) && !a_busy_i && !b_busy_i) take_d = TakeClear;
      end
      TakeClear: if (clear_q == (CHALL1_ADDR_W + 1)'(CHALL1_DEPTH - 1)) take_d = TakeIdle;
      TakeChall1Wait: if (slots_settled_i && (issue_q == IssueIdle)) take_d = TakeChall1;
      TakeChall1: if (ch1_load_end_i) take_d = TakeIdle;
      TakeSlot: begin
        if (take_start) begin
          claim  = !late_claim;
          ch1_re = 1'b1;
          take_d = TakeChallenge;
        end
      end
      TakeChallenge: begin
        if (chal_wait_q == 3'd3) begin
          if (op_q == AR_VERIFY_ZERO) take_d = TakeYIn;
          else take_d = rsdpg ? TakeWPass : TakeHand;
        end
      end
      TakeYIn: begin
        y_ready_o = 1'b1;
        if (y_valid_i && (y_in_pos_q + N_W'(y_count_i) >= n)) take_d = TakeVWait;
      end
      TakeVWait: if (v_avail_q != '0) take_d = rsdpg ? TakeWPass : TakeHand;
      TakeWPass: begin
        if (!a_busy_i && !b_dual_i) begin
          a_start = 1'b1;
          a_cfg.reduce_z = 1'b1;
          a_cfg.rows = cfg_i.desc.m;
          a_cfg.chunks = chunks_w;
          a_cfg.cols = n_minus_m;
          a_cfg.pair = row_pairs(LANES, n_minus_m);
          take_d = TakeWWait;
        end
      end
      TakeWWait: begin
        if (a_done_i) begin
          take_d = TakeHand;
          // v of AR_VERIFY_ZERO is read by the W pass alone
          if (op_q == AR_VERIFY_ZERO) v_consume = 1'b1;
        end
      end
      TakeHand: begin
        if (hand) begin
          claim  = late_claim;
          take_d = TakeIdle;
          // with the overlap the next RSDP AR_VERIFY_ZERO waits on the count from here on
          if (RSDP_OVERLAP && !rsdpg && (op_q == AR_VERIFY_ZERO)) v_consume = 1'b1;
        end
      end
      default: take_d = TakeIdle;
    endcase

    if (kill_i) begin
      take_d = TakeIdle;
      claim = 1'b0;
      ch1_re = 1'b0;
      a_start = 1'b0;
      v_consume = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ISSUE STAGE
  // ---------------------------------------------------------------------------
  always_comb begin
    issue_d = issue_q;
    fe_complete = 1'b0;
    v_consume_issue = 1'b0;
    b_start = 1'b0;
    b_cfg = '0;
    elem_valid = 1'b0;
    elem_index = '0;
    elem_pair = '0;
    elem_dest = DEST_Y;
    elem_x = '0;
    elem_b = '0;
    elem_add = '0;
    fp_take = '0;
    issue_fp_take = '0;
    unique case (issue_q)
      IssueIdle: if (hand) issue_d = IssueStart;
      IssueStart: issue_d = IssueElem;
      IssueElem: begin
        if (issue_mac) begin
          if (pair_low_ok || pair_high_ok) begin
            elem_valid = 1'b1;
            if (pair_low_ok) begin
              elem_index = low_q;
              elem_pair  = {low_flags_q.pair, 1'b1};
              elem_dest  = DEST_FIFO;
            end else begin
              elem_index = high_q;
              elem_pair  = {high_flags_q.pair, 1'b1};
              elem_dest  = DEST_ID_ROW;
            end
            for (int unsigned e = 0; e < 2; e++) begin
              elem_x[e] = pair_low_ok ? x_low[e] : x_high[e];
              elem_b[e] = (issue_op_q == AR_KEYGEN_SYN) ? ELEM_W'(1) :
                  pair_low_ok ? b_low_q[e] : b_high_q[e];
            end
          end
        end else if (resp_count != '0) begin
          elem_valid = 1'b1;
          elem_index = low_q;
          elem_pair = {resp_count == 2'd2, 1'b1};
          fp_take = EPB_W'(resp_count);
          issue_fp_take = EPB_W'(resp_count);
          for (int unsigned e = 0; e < 2; e++) begin
            elem_x[e]   = x_low[e];
            elem_b[e]   = issue_chal_q;
            elem_add[e] = issue_fp_elem_i[e];
          end
        end
        for (int unsigned e = 0; e < 2; e++) begin
          if (!elem_pair[e]) begin
            elem_x[e]   = '0;
            elem_b[e]   = '0;
            elem_add[e] = '0;
          end
        end
        if (elem_done) issue_d = IssueFlush;
      end
      IssueFlush: begin
        if (inflight_q == '0) begin
          issue_d = IssueIdle;
          if ((issue_op_q == AR_VERIFY_ZERO) && !rsdpg && !RSDP_OVERLAP) v_consume_issue = 1'b1;
          if (issue_resp) fe_complete = 1'b1;
        end
      end
      default: issue_d = IssueIdle;
    endcase

    // The pass starts once the previous one is done. The rows of this command may already
    // wait in the u FIFO behind the previous rows.
    if (issue_mac && !b_started_q && (issue_q != IssueIdle) && !b_busy_i && (rsdpg || !a_busy_i))
    begin
      b_start = 1'b1;
      b_cfg.dual = !rsdpg;
      b_cfg.rows = k;
      b_cfg.chunks = chunks_v;
      b_cfg.s_row = (issue_op_q == AR_VERIFY_ZERO);
      b_cfg.id_row = 1'b1;
      b_cfg.cols = n_minus_k;
    end

    if (issue_op_q == AR_COMMIT) begin
      fp_take = issue_u_take;
      issue_fp_take = issue_u_take;
    end
    if (u_take != '0) fp_take = u_take;
    if (take_q == TakeChall1) fp_take = ch1_take_i;
    take_fp_take = (take_q == TakeChall1) ? ch1_take_i : u_take;

    if (kill_i) begin
      issue_d = IssueIdle;
      fe_complete = 1'b0;
      v_consume_issue = 1'b0;
      b_start = 1'b0;
      elem_valid = 1'b0;
      fp_take = '0;
      issue_fp_take = '0;
      take_fp_take = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= TakeIdle;
      issue_q <= IssueIdle;
      op_q <= AR_CHALL1_LOAD;
      issue_op_q <= AR_CHALL1_LOAD;
      set_q <= '0;
      issue_set_q <= '0;
      round_q <= '0;
      cst_q <= '0;
      issue_const_q <= '0;
      issue_chal_q <= '0;
      chal_wait_q <= '0;
      y_in_pos_q <= '0;
      u_pos_q <= '0;
      issue_u_pos_q <= '0;
      b_started_q <= 1'b0;
      v_avail_q <= '0;
      low_q <= '0;
      high_q <= '0;
      low_hot_q <= MAX_N'(1);
      high_hot_q <= MAX_N'(1);
      low_flags_q <= '0;
      high_flags_q <= '0;
      inflight_q <= '0;
      fifo_credit_q <= '0;
      id_ready_q <= 1'b0;
      take_slot_q <= '0;
      issue_slot_q <= '0;
      ep_pos_q <= '0;
      zin_pos_q <= '0;
      clear_q <= '0;
    end else begin
      take_q  <= take_d;
      issue_q <= issue_d;
      // the slot that the command will claim, since only the take stage claims
      if (cmd_fire) begin
        op_q <= cmd_i.op;
        set_q <= cmd_i.set;
        round_q <= cmd_i.round;
        cst_q <= cmd_const_i;
        take_slot_q <= slot_claim_ptr_i;
        y_in_pos_q <= '0;
        u_pos_q <= '0;
        ep_pos_q <= '0;
        zin_pos_q <= '0;
      end else begin
        u_pos_q   <= u_pos_q + N_W'(u_take);
        ep_pos_q  <= ep_pos_q + N_W'(ep_take);
        zin_pos_q <= zin_pos_q + N_W'(zin_take);
      end
      if (hand) begin
        issue_op_q <= op_q;
        issue_set_q <= set_q;
        issue_const_q <= cst_q;
        issue_chal_q <= chal_i;
        issue_slot_q <= take_slot_q;
        issue_u_pos_q <= u_pos_q + N_W'(u_take);
        b_started_q <= 1'b0;
        low_q <= '0;
        high_q <= k;
        low_hot_q <= MAX_N'(1);
        high_hot_q <= MAX_N'(1) << k;
        low_flags_q <= low_first;
        high_flags_q <= high_first;
      end else begin
        issue_u_pos_q <= issue_u_pos_q + N_W'(issue_u_take);
        if (b_start) b_started_q <= 1'b1;
      end
      clear_q <= (take_q == TakeClear) ? clear_q + 1'b1 : '0;
      chal_wait_q <= (take_q == TakeChallenge) ? chal_wait_q + 3'd1 : '0;
      if ((take_q == TakeYIn) && y_valid_i) y_in_pos_q <= y_in_pos_q + N_W'(y_count_i);

      // v buffers loaded by cel_mat and not yet used
      v_avail_q <= v_avail_q + VAVAIL_W'(v_loaded_i) - VAVAIL_W'(v_consume) -
          VAVAIL_W'(v_consume_issue);

      if (elem_valid) begin
        if (elem_dest == DEST_ID_ROW) begin
          high_q <= high_q + N_W'(2);
          high_hot_q <= high_hot_q << 2;
          high_flags_q <= high_on;
        end else begin
          low_q <= low_q + N_W'(low_step);
          low_hot_q <= low_hot_q << low_step;
          low_flags_q <= low_on;
        end
      end
      inflight_q <= inflight_q + INFLIGHT_W'(elem_valid) - INFLIGHT_W'(out_valid_i);
      fifo_credit_q <= fifo_credit_q + INFLIGHT_W'(elem_valid && (elem_dest == DEST_FIFO)) -
          INFLIGHT_W'(ufifo_push_i);
      if (b_start) id_ready_q <= 1'b0;
      if ((issue_q == IssueFlush) && (issue_d == IssueIdle) && issue_mac) id_ready_q <= 1'b1;

      if (kill_i) begin
        v_avail_q <= '0;
        inflight_q <= '0;
        fifo_credit_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // E-BAR WRITE
  // ---------------------------------------------------------------------------
  // The write is registered because the pick from zvec and the e flops' own write decode
  // do not fit one cycle. It lands while the command is still flushing its last products.
  logic e_we_q;
  e_write_t e_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_we_q <= 1'b0;
      e_write_q <= '0;
    end else begin
      e_we_q <= elem_valid && (issue_q == IssueElem) && (issue_op_q == AR_KEYGEN_SYN) && !kill_i;
      if (elem_valid) e_write_q <= '{index: elem_index, valid: elem_pair, elem: elem_x};
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign op_built_o = op_built;
  assign op_o = op_q;
  assign a_const_o = cst_q;
  assign set_o = issue_set_q;
  assign const_o = issue_const_q;
  assign chal_o = issue_chal_q;
  assign done_o = (((take_q == TakeChall1) || (take_q == TakeClear)) && (take_d == TakeIdle) &&
                   !kill_i);

  assign claim_o = claim;
  assign take_slot_o = take_slot_q;
  assign issue_slot_o = issue_slot_q;
  assign fe_complete_o = fe_complete;

  assign ch1_start_o = cmd_fire;
  assign ch1_load_o = (take_q == TakeChall1) && !kill_i;
  assign ch1_read_o = ch1_re;
  assign ch1_round_o = round_q;
  assign ch1_capture_o = (chal_wait_q == 3'd2);
  assign ch1_check_o = (chal_wait_q == 3'd2) && (take_q == TakeChallenge);
  assign clear_o = (take_q == TakeClear);
  assign clear_addr_o = CHALL1_ADDR_W'(clear_q);
  assign clear_vectors_o = (take_q == TakeClear) && (clear_q == '0);

  assign y_in_o = (take_q == TakeYIn) && y_valid_i;
  assign y_in_pos_o = y_in_pos_q;
  assign u_take_o = u_take | issue_u_take;
  assign u_pos_o = (u_take != '0) ? u_pos_q : issue_u_pos_q;
  assign u_slot_o = (u_take != '0) ? take_slot_q : issue_slot_q;
  assign u_elem_o = (u_take != '0) ? take_fp_elem_i : issue_fp_elem_i;
  assign fp_take_o = fp_take;
  assign take_fp_take_o = take_fp_take;
  assign issue_fp_take_o = issue_fp_take;
  assign hand_o = hand;
  assign issue_busy_o = (issue_q != IssueIdle);
  assign zin_take_o = zin_take;
  assign zin_index_o = zin_base + zin_pos_q;
  assign zin_pos_o = zin_pos_q;
  assign zin_elem_o = fz_elem;

  assign elem_valid_o = elem_valid;
  assign elem_index_o = elem_index;
  assign elem_pair_o = elem_pair;
  assign elem_dest_o = elem_dest;
  assign elem_x_o = elem_x;
  assign elem_b_o = elem_b;
  assign elem_add_o = elem_add;

  assign a_start_o = a_start;
  assign a_cfg_o = a_cfg;
  assign b_start_o = b_start;
  assign b_cfg_o = b_cfg;
  assign id_ready_o = id_ready_q;

  // The round's parity is taken from the command while the sequencer's register still
  // checks it, and goes with the round to the e' store, which compares the two at the start.
  // The take stage compares them too in every cycle, because the chall1 read and capture use
  // the round after the store has started and in commands that start no e' vector.
  logic round_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) round_parity_q <= 1'b0;
    else if (cmd_fire) round_parity_q <= ^cmd_i.round;
  end

  logic ep_buffer;

  // The take state carries parity checked in every cycle, since an upset out
  // of TakeIdle would start the previous command again. Its error leaves on
  // the round error, which ends the job the same way.
  (* keep *)
  logic take_parity_q;
  logic take_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) take_parity_q <= ^TakeIdle;
    else take_parity_q <= ^take_d;
  end

  assign take_error = (^take_q) != take_parity_q;
  assign round_error_o = ((take_q != TakeIdle) && ((^round_q) != round_parity_q)) || take_error;

  assign ep_start_o = take_start && (op_q inside {AR_COMMIT, AR_RESPONSE_STORED});
  assign ep_start_cfg_o = '{
          read: src_store,
          round: round_q,
          round_parity: round_parity_q,
          buffer: ep_buffer
      };

  // ---------------------------------------------------------------------------
  // V BUFFERS
  // ---------------------------------------------------------------------------
  // With two paths a product reads the v buffer of its round, and cel_mat writes the v of an
  // e' vector into buffer round[1:0], of which the start carries bit 0.
  if (PATHS > 1) begin : g_buffer
    logic unused_v;

    assign take_buffer_o = round_q[VBUF_W-1:0];
    assign ep_buffer = round_q[0];
    assign unused_v = ^v_i;
  end else begin : g_buffer
    logic unused_buffer;

    assign take_buffer_o = VBUF_W'(take_slot_q);
    assign ep_buffer = slot_claim_ptr_i;
    assign unused_buffer = ^issue_buffer_i;
  end

  assign e_we_o = e_we_q && !kill_i;
  assign e_write_o = e_write_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT_DIS(FrontOneFzUser, !((ep_take != '0) && (zin_take != '0)), kill_i)
  `CEL_ASSERT_DIS(FrontZvecInRange, (zin_take != '0) |-> (zin_pos_q + N_W'(zin_take) <= nv), kill_i)
  `CEL_ASSERT_DIS(FrontTakeAvail, (fzin_take_o <= fzin_avail_i) && (epin_take_o <= epin_avail_i),
                  kill_i)
  `CEL_ASSERT_DIS(FrontVAvailRange, !(v_loaded_i && (v_avail_q == '1)), kill_i)
  `CEL_ASSERT(FrontClaimFree, claim |-> slot_free_i)
  `CEL_ASSERT(FrontOneUTaker, !((u_take != '0) && (issue_u_take != '0)))
  `CEL_ASSERT_DIS(FrontPassBeforeFlush, ((issue_q == IssueFlush) && issue_mac) |-> b_started_q,
                  kill_i)
  `CEL_ASSERT(FrontLowHot, low_hot_q == ((low_q < N_W'(MAX_N)) ? MAX_N'(1) << low_q : '0))
  `CEL_ASSERT(FrontHighHot, high_hot_q == ((high_q < N_W'(MAX_N)) ? MAX_N'(1) << high_q : '0))
  `CEL_ASSERT_DIS(FrontLowFlags,
                  (issue_mac && (issue_q == IssueElem)) |-> (low_flags_q == index_flags(low_q, k)),
                  kill_i)
  `CEL_ASSERT_DIS(FrontHighFlags,
                  (issue_mac && (issue_q == IssueElem)) |-> (high_flags_q == index_flags(high_q, n
                  )), kill_i)
  `CEL_ASSERT_DIS(FrontPickX0,
                  (elem_valid && elem_pair[0]) |-> (elem_x[0] == x_vector[INDEX_W'(elem_index)]),
                  kill_i)
  `CEL_ASSERT_DIS(
      FrontPickX1,
      (elem_valid && elem_pair[1]) |-> (elem_x[1] == x_vector[INDEX_W'(elem_index+1'b1)]), kill_i)
  `CEL_ASSERT_DIS(
      FrontPickB0,
      (elem_valid && elem_pair[0] && issue_mac && (issue_op_q != AR_KEYGEN_SYN)) |-> (elem_b[0] == ybank_i[issue_slot_q][INDEX_W'(elem_index)]),
      kill_i)
  `CEL_ASSERT_DIS(
      FrontPickB1,
      (elem_valid && elem_pair[1] && issue_mac && (issue_op_q != AR_KEYGEN_SYN)) |-> (elem_b[1] == ybank_i[issue_slot_q][INDEX_W'(elem_index+1'b1)]),
      kill_i)
  `CEL_ASSERT(FrontClaimSlot, claim |-> (slot_claim_ptr_i == take_slot_q))
  `CEL_ASSERT(FrontLateClaimAtHand, (claim && late_claim) |-> (take_q == TakeHand))
  `CEL_ASSERT(FrontEpBuffer, ep_start_o |-> (slot_claim_ptr_i == take_slot_q))
  `CEL_ASSERT_DIS(
      FrontOverlapRsdpg,
      (take_q != TakeIdle && issue_q != IssueIdle) |-> (rsdpg || RSDP_OVERLAP || take_q == TakeHand),
      kill_i)
  `CEL_ASSERT_DIS(FrontOverlapRsdp,
                  (cmd_fire && !rsdpg && (issue_q != IssueIdle)) |-> issue_intake_done, kill_i)
  `CEL_ASSERT_DIS(FrontEpWhole, hand |-> ((op_q != AR_COMMIT) || !rsdpg || (ep_pos_q == nv)),
                  kill_i)
  `CEL_ASSERT_DIS(FrontZinWhole, hand |-> (!zin_op || !rsdpg || (zin_pos_q == nv)), kill_i)
endmodule
