// Front end of the arithmetic unit: command sequence, element intake and element issue.
module cel_arith_front
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned UFIFO_DEPTH = 8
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
    output logic       [                SET_W-1:0]            set_o,
    output red_const_t                                        const_o,
    output logic                                              done_o,
    // result slots
    input  logic                                              slot_free_i,
    input  logic                                              slot_claim_ptr_i,
    input  logic                                              slots_idle_i,
    input  logic                                              slots_settled_i,
    output logic                                              claim_o,
    output logic                                              fe_slot_o,
    output logic                                              fe_complete_o,
    // chall1 memory
    output logic                                              ch1_start_o,
    output logic                                              ch1_load_o,
    input  logic       [                EPB_W-1:0]            ch1_take_i,
    input  logic                                              ch1_load_end_i,
    output logic                                              ch1_read_o,
    output logic       [              ROUND_W-1:0]            ch1_round_o,
    output logic                                              ch1_capture_o,
    output logic                                              ch1_check_o,
    input  elem_t                                             chal_i,
    output logic                                              clear_o,
    output logic       [        CHALL1_ADDR_W-1:0]            clear_addr_o,
    output logic                                              clear_vectors_o,
    // element inputs
    input  logic       [                EPB_W-1:0]            fp_avail_i,
    input  elem_t      [       ELEMS_PER_BEAT-1:0]            fp_elem_i,
    output logic       [                EPB_W-1:0]            fp_take_o,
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
    input  elem_t      [                      1:0][MAX_N-1:0] v_buf_i,
    input  logic       [                  N_W-1:0]            v_written_i,
    // vector registers and their writes by the front end
    input  elem_t      [                      1:0][MAX_N-1:0] ybank_i,
    input  elem_t      [                MAX_N-1:0]            zvec_i,
    output logic                                              y_in_o,
    output logic       [                  N_W-1:0]            y_in_pos_o,
    output logic       [                EPB_W-1:0]            u_take_o,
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
    input  logic                                              mac_busy_i,
    input  logic                                              mac_done_i,
    output logic                                              mac_start_o,
    output pass_cfg_t                                         mac_cfg_o,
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

  typedef enum logic [3:0] {
    FeIdle,
    FeChall1Wait,
    FeChall1,
    FeSlot,
    FeChallenge,
    FeYIn,
    FeVWait,
    FeWPass,
    FeWWait,
    FeElemStart,
    FeElem,
    FeFlush,
    FeClearWait,
    FeClear
  } fe_state_e;

  function automatic elem_t pick(input elem_t [MAX_N-1:0] vector, input int unsigned index);
    return (index < MAX_N) ? vector[index[7:0]] : '0;
  endfunction

  function automatic logic [EPB_W-1:0] min_take(input logic [EPB_W-1:0] avail,
                                                input logic [N_W-1:0] left);
    return (N_W'(avail) < left) ? avail : EPB_W'(left);
  endfunction

  // ---------------------------------------------------------------------------
  // COMMAND
  // ---------------------------------------------------------------------------
  fe_state_e fe_q, fe_d;
  arith_op_e op_q;
  logic [SET_W-1:0] set_q;
  logic [ROUND_W-1:0] round_q;
  red_const_t cst_q;
  logic rsdpg;
  logic cmd_fire;
  logic op_built;
  logic op_mac, op_resp;
  logic src_store;

  assign rsdpg = (cfg_i.desc.variant == VARIANT_RSDPG);
  assign cmd_ready_o = sweep_done_i && (fe_q == FeIdle) && !kill_i;
  assign cmd_fire = cmd_valid_i && cmd_ready_o;
  assign op_built = cmd_i.op inside {AR_CHALL1_LOAD, AR_VERIFY_ZERO, AR_RESPONSE,
                                     AR_KEYGEN_SYN, AR_COMMIT, AR_CLEAR, AR_RESPONSE_STORED};
  assign op_mac = op_q inside {AR_VERIFY_ZERO, AR_KEYGEN_SYN, AR_COMMIT};
  assign op_resp = op_q inside {AR_RESPONSE, AR_RESPONSE_STORED};
  assign src_store = (op_q == AR_RESPONSE_STORED);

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
  // the other Sign and response commands go into zvec.
  logic [N_W-1:0] y_in_pos_q;
  logic [N_W-1:0] ep_pos_q, zin_pos_q;
  logic [EPB_W-1:0] ep_take, u_take, zin_take;
  logic [EPB_W-1:0] fz_avail;
  elem_t [ELEMS_PER_BEAT-1:0] fz_elem;
  logic [N_W-1:0] zin_base;
  logic intake_on, zin_on;
  logic fe_slot_q;

  // The whole e' vector is taken as fast as it arrives, whatever u' does, because the shake
  // squeezes every e' byte of a round before the first u' byte and FIFO Z cannot hold them all.
  assign intake_on = (fe_q inside {FeChallenge, FeWPass, FeWWait, FeElemStart, FeElem}) && !kill_i;
  assign zin_on = (intake_on || (fe_q == FeSlot)) &&
      (op_q inside {AR_KEYGEN_SYN, AR_RESPONSE, AR_RESPONSE_STORED});
  assign zin_base = rsdpg ? n_minus_m : '0;

  // stored e' of AR_RESPONSE_STORED stands in for the F_z stream
  assign fz_avail = src_store ? epin_avail_i : fzin_avail_i;
  assign fz_elem = src_store ? epin_elem_i : fzin_elem_i;

  always_comb begin
    logic [EPB_W-1:0] room;
    room = EPB_W'(EST_ELEMS) - EPB_W'(ep_pos_q[1:0]);
    ep_take = '0;
    u_take = '0;
    zin_take = '0;
    if (intake_on && (op_q == AR_COMMIT)) begin
      ep_take = min_take((fzin_avail_i < room) ? fzin_avail_i : room, nv - ep_pos_q);
      u_take  = min_take(fp_avail_i, n - y_in_pos_q);
    end
    if (zin_on && !kill_i) zin_take = min_take(fz_avail, nv - zin_pos_q);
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
  logic [1:0] v_avail_q;
  logic v_consume;
  logic [N_W-1:0] low_q, high_q;
  logic [INFLIGHT_W-1:0] inflight_q, fifo_credit_q;
  logic id_ready_q;
  logic [2:0] chal_wait_q;
  logic [CHALL1_ADDR_W:0] clear_q;
  logic [N_W-1:0] ready_limit;
  logic [N_W-1:0] need_low, need_high;
  logic pair_low_ok, pair_high_ok;
  logic [1:0] resp_count;
  logic elem_done;

  logic claim;
  logic ch1_re;
  logic fe_complete;
  logic mac_start;
  pass_cfg_t mac_cfg;
  logic elem_valid;
  logic [N_W-1:0] elem_index;
  logic [1:0] elem_pair;
  logic [1:0] elem_dest;
  elem_t [1:0] elem_x, elem_b, elem_add;
  logic [EPB_W-1:0] fp_take;

  // elements of the matrix product whose inputs have arrived
  always_comb begin
    ready_limit = n;
    if (op_q == AR_COMMIT) begin
      ready_limit = y_in_pos_q;
      if (!rsdpg && (v_written_i < ready_limit)) ready_limit = v_written_i;
    end else if (!rsdpg && (op_q inside {AR_KEYGEN_SYN, AR_RESPONSE, AR_RESPONSE_STORED})) begin
      ready_limit = zin_pos_q;
    end
    need_low  = ((low_q + 1'b1) < k) ? low_q + N_W'(2) : low_q + 1'b1;
    need_high = ((high_q + 1'b1) < n) ? high_q + N_W'(2) : high_q + 1'b1;
  end

  assign pair_low_ok = (low_q < k) && ((INFLIGHT_W'(ufifo_level_i) + fifo_credit_q) <
      INFLIGHT_W'(UFIFO_DEPTH)) && (need_low <= ready_limit);
  assign pair_high_ok = (high_q < n) && (need_high <= ready_limit);
  assign elem_done = op_mac ? ((low_q >= k) && (high_q >= n) &&
                               ((op_q != AR_COMMIT) || (ep_pos_q == nv))) : (low_q >= n);

  always_comb begin
    logic [EPB_W-1:0] avail;
    avail = fp_avail_i;
    if (avail > EPB_W'(2)) avail = EPB_W'(2);
    if (32'(avail) > 32'(ready_limit - low_q)) avail = EPB_W'(ready_limit - low_q);
    resp_count = 2'(avail);
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  always_comb begin
    fe_d = fe_q;
    claim = 1'b0;
    ch1_re = 1'b0;
    fe_complete = 1'b0;
    v_consume = 1'b0;
    mac_start = 1'b0;
    mac_cfg = '0;
    elem_valid = 1'b0;
    elem_index = '0;
    elem_pair = '0;
    elem_dest = DEST_Y;
    elem_x = '0;
    elem_b = '0;
    elem_add = '0;
    fp_take = '0;
    y_ready_o = kill_i;
    unique case (fe_q)
      FeIdle: begin
        if (cmd_fire && op_built) begin
          unique case (cmd_i.op)
            AR_CHALL1_LOAD: fe_d = FeChall1Wait;
            AR_CLEAR: fe_d = FeClearWait;
            default: fe_d = FeSlot;
          endcase
        end
      end
      FeClearWait: if (slots_idle_i && !mac_busy_i) fe_d = FeClear;
      FeClear: if (clear_q == (CHALL1_ADDR_W + 1)'(CHALL1_DEPTH - 1)) fe_d = FeIdle;
      FeChall1Wait: if (slots_settled_i) fe_d = FeChall1;
      FeChall1: begin
        fp_take = ch1_take_i;
        if (ch1_load_end_i) fe_d = FeIdle;
      end
      FeSlot: begin
        if (slot_free_i) begin
          claim  = 1'b1;
          ch1_re = 1'b1;
          fe_d   = FeChallenge;
        end
      end
      FeChallenge: begin
        if (chal_wait_q == 3'd3) begin
          if (op_q == AR_VERIFY_ZERO) fe_d = FeYIn;
          else fe_d = rsdpg ? FeWPass : FeElemStart;
        end
      end
      FeYIn: begin
        y_ready_o = 1'b1;
        if (y_valid_i && (y_in_pos_q + N_W'(y_count_i) >= n)) fe_d = FeVWait;
      end
      FeVWait: if (v_avail_q != '0) fe_d = rsdpg ? FeWPass : FeElemStart;
      FeWPass: begin
        if (!mac_busy_i) begin
          mac_start = 1'b1;
          mac_cfg.half = 2'b01;
          mac_cfg.reduce_z = 1'b1;
          mac_cfg.rows = cfg_i.desc.m;
          mac_cfg.chunks = chunks_w;
          mac_cfg.cols = n_minus_m;
          fe_d = FeWWait;
        end
      end
      FeWWait: if (mac_done_i) fe_d = FeElemStart;
      FeElemStart: begin
        if (op_mac) begin
          if (!mac_busy_i) begin
            mac_start = 1'b1;
            mac_cfg.half = rsdpg ? 2'b10 : 2'b11;
            mac_cfg.dual = !rsdpg;
            mac_cfg.rows = k;
            mac_cfg.chunks = chunks_v;
            mac_cfg.s_row = (op_q == AR_VERIFY_ZERO);
            mac_cfg.id_row = 1'b1;
            mac_cfg.cols = n_minus_k;
            fe_d = FeElem;
          end
        end else begin
          fe_d = FeElem;
        end
      end
      FeElem: begin
        if (op_mac) begin
          if (pair_low_ok || pair_high_ok) begin
            elem_valid = 1'b1;
            if (pair_low_ok) begin
              elem_index = low_q;
              elem_pair  = {(low_q + 1'b1) < k, 1'b1};
              elem_dest  = DEST_FIFO;
            end else begin
              elem_index = high_q;
              elem_pair  = {(high_q + 1'b1) < n, 1'b1};
              elem_dest  = DEST_ID_ROW;
            end
            for (int unsigned e = 0; e < 2; e++) begin
              if (rsdpg || (op_q == AR_KEYGEN_SYN)) elem_x[e] = pick(zvec_i, 32'(elem_index) + e);
              else if (op_q == AR_COMMIT) elem_x[e] = pick(v_buf_i[fe_slot_q], 32'(elem_index) + e);
              else elem_x[e] = pick(v_i, 32'(elem_index) + e);
              elem_b[e] = (op_q == AR_KEYGEN_SYN) ? ELEM_W'(1) :
                  pick(ybank_i[fe_slot_q], 32'(elem_index) + e);
            end
          end
        end else if (resp_count != '0) begin
          elem_valid = 1'b1;
          elem_index = low_q;
          elem_pair = {resp_count == 2'd2, 1'b1};
          fp_take = EPB_W'(resp_count);
          for (int unsigned e = 0; e < 2; e++) begin
            elem_x[e]   = pick(zvec_i, 32'(elem_index) + e);
            elem_b[e]   = chal_i;
            elem_add[e] = fp_elem_i[e];
          end
        end
        for (int unsigned e = 0; e < 2; e++) begin
          if (!elem_pair[e]) begin
            elem_x[e]   = '0;
            elem_b[e]   = '0;
            elem_add[e] = '0;
          end
        end
        if (elem_done) fe_d = FeFlush;
      end
      FeFlush: begin
        if (inflight_q == '0) begin
          fe_d = FeIdle;
          if (op_q == AR_VERIFY_ZERO) v_consume = 1'b1;
          if (op_resp) fe_complete = 1'b1;
        end
      end
      default: fe_d = FeIdle;
    endcase

    if (op_q == AR_COMMIT) fp_take = u_take;

    if (kill_i) begin
      fe_d = FeIdle;
      claim = 1'b0;
      ch1_re = 1'b0;
      fe_complete = 1'b0;
      v_consume = 1'b0;
      mac_start = 1'b0;
      elem_valid = 1'b0;
      fp_take = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_q <= FeIdle;
      op_q <= AR_CHALL1_LOAD;
      set_q <= '0;
      round_q <= '0;
      cst_q <= '0;
      chal_wait_q <= '0;
      y_in_pos_q <= '0;
      v_avail_q <= '0;
      low_q <= '0;
      high_q <= '0;
      inflight_q <= '0;
      fifo_credit_q <= '0;
      id_ready_q <= 1'b0;
      fe_slot_q <= 1'b0;
      ep_pos_q <= '0;
      zin_pos_q <= '0;
      clear_q <= '0;
    end else begin
      fe_q <= fe_d;
      if (cmd_fire) begin
        op_q <= cmd_i.op;
        set_q <= cmd_i.set;
        round_q <= cmd_i.round;
        cst_q <= cmd_const_i;
        y_in_pos_q <= '0;
        low_q <= '0;
        high_q <= k;
        ep_pos_q <= '0;
        zin_pos_q <= '0;
      end else begin
        ep_pos_q  <= ep_pos_q + N_W'(ep_take);
        zin_pos_q <= zin_pos_q + N_W'(zin_take);
        if (op_q == AR_COMMIT) y_in_pos_q <= y_in_pos_q + N_W'(u_take);
      end
      clear_q <= (fe_q == FeClear) ? clear_q + 1'b1 : '0;
      chal_wait_q <= (fe_q == FeChallenge) ? chal_wait_q + 3'd1 : '0;
      if (claim) fe_slot_q <= slot_claim_ptr_i;
      if ((fe_q == FeYIn) && y_valid_i) y_in_pos_q <= y_in_pos_q + N_W'(y_count_i);

      // v buffers loaded by cel_mat and not yet used
      v_avail_q <= v_avail_q + 2'(v_loaded_i) - 2'(v_consume);

      if (elem_valid) begin
        if (elem_dest == DEST_ID_ROW) high_q <= high_q + N_W'(2);
        else low_q <= low_q + (op_mac ? N_W'(2) : N_W'(resp_count));
      end
      inflight_q <= inflight_q + INFLIGHT_W'(elem_valid) - INFLIGHT_W'(out_valid_i);
      fifo_credit_q <= fifo_credit_q + INFLIGHT_W'(elem_valid && (elem_dest == DEST_FIFO)) -
          INFLIGHT_W'(ufifo_push_i);
      if (mac_start && !mac_cfg.reduce_z) id_ready_q <= 1'b0;
      if ((fe_q == FeFlush) && (fe_d == FeIdle) && op_mac) id_ready_q <= 1'b1;

      if (kill_i) begin
        v_avail_q <= '0;
        inflight_q <= '0;
        fifo_credit_q <= '0;
        id_ready_q <= 1'b0;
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
      e_we_q <= elem_valid && (fe_q == FeElem) && (op_q == AR_KEYGEN_SYN) && !kill_i;
      if (elem_valid) e_write_q <= '{index: elem_index, valid: elem_pair, elem: elem_x};
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign op_built_o = op_built;
  assign op_o = op_q;
  assign set_o = set_q;
  assign const_o = cst_q;
  assign done_o = (((fe_q == FeChall1) || (fe_q == FeClear)) && (fe_d == FeIdle) && !kill_i);

  assign claim_o = claim;
  assign fe_slot_o = fe_slot_q;
  assign fe_complete_o = fe_complete;

  assign ch1_start_o = cmd_fire;
  assign ch1_load_o = (fe_q == FeChall1) && !kill_i;
  assign ch1_read_o = ch1_re;
  assign ch1_round_o = round_q;
  assign ch1_capture_o = (chal_wait_q == 3'd2);
  assign ch1_check_o = (chal_wait_q == 3'd2) && (fe_q == FeChallenge);
  assign clear_o = (fe_q == FeClear);
  assign clear_addr_o = CHALL1_ADDR_W'(clear_q);
  assign clear_vectors_o = (fe_q == FeClear) && (clear_q == '0);

  assign fp_take_o = fp_take;
  assign y_in_o = (fe_q == FeYIn) && y_valid_i;
  assign y_in_pos_o = y_in_pos_q;
  assign u_take_o = u_take;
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

  assign mac_start_o = mac_start;
  assign mac_cfg_o = mac_cfg;
  assign id_ready_o = id_ready_q;

  assign ep_start_o = claim && (op_q inside {AR_COMMIT, AR_RESPONSE_STORED});
  assign ep_start_cfg_o = '{read: src_store, round: round_q, buffer: slot_claim_ptr_i};
  assign e_we_o = e_we_q && !kill_i;
  assign e_write_o = e_write_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT_DIS(FrontOneFzUser, !((ep_take != '0) && (zin_take != '0)), kill_i)
  `CEL_ASSERT_DIS(FrontZvecInRange, (zin_take != '0) |-> (zin_pos_q + N_W'(zin_take) <= nv), kill_i)
  `CEL_ASSERT_DIS(FrontTakeAvail, (fzin_take_o <= fzin_avail_i) && (epin_take_o <= epin_avail_i),
                  kill_i)
  `CEL_ASSERT_DIS(FrontVAvailRange, !(v_loaded_i && (v_avail_q == 2'd3)), kill_i)
  `CEL_ASSERT(FrontClaimFree, claim |-> slot_free_i)
endmodule
