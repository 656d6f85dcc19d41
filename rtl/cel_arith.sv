// Modular multiply-accumulate lanes, g^x tables and the chall1 memory.
module cel_arith
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             abort_i,
    input  set_cfg_t                                         cfg_i,
    // commands from cel_seq
    input  logic                                             cmd_valid_i,
    output logic                                             cmd_ready_o,
    input  arith_cmd_t                                       cmd_i,
    output logic                                             done_o,
    // descriptor load from cel_csr
    input  logic                                             load_valid_i,
    output logic                                             load_ready_o,
    input  logic       [SET_W-1:0]                           load_set_i,
    input  set_desc_t                                        load_desc_i,
    output logic                                             load_done_o,
    output logic                                             load_ok_o,
    // element inputs
    input  logic                                             fp_valid_i,
    output logic                                             fp_ready_o,
    input  es_beat_t                                         fp_i,
    input  logic                                             fz_valid_i,
    output logic                                             fz_ready_o,
    input  es_beat_t                                         fz_i,
    input  logic                                             y_valid_i,
    output logic                                             y_ready_o,
    input  es_beat_t                                         y_i,
    // matrix bank rows, two cycles from request to data
    output logic                                             row_req_o,
    output logic       [      1:0][                     8:0] row_addr_o,
    output logic                                             row_s_o,
    input  logic                                             row_valid_i,
    input  elem_t      [      1:0][LANES*COLS_PER_GROUP-1:0] row_i,
    // v buffer of cel_mat, complete after each v_loaded_i pulse
    input  elem_t      [MAX_N-1:0]                           v_i,
    input  logic                                             v_loaded_i,
    // results towards cel_pack
    output logic                                             s_valid_o,
    input  logic                                             s_ready_i,
    output es_beat_t                                         s_o,
    output logic                                             y_valid_o,
    input  logic                                             y_ready_i,
    output es_beat_t                                         y_o,
    // e-bar into the e flops of cel_mat during AR_KEYGEN_SYN
    output logic                                             e_we_o,
    output e_write_t                                         e_write_o,
    // e' vectors to and from the e' store of cel_mat
    output logic                                             ep_start_o,
    output ep_start_t                                        ep_start_cfg_o,
    output logic                                             ep_wr_valid_o,
    output es_beat_t                                         ep_wr_o,
    input  logic                                             ep_rd_valid_i,
    output logic                                             ep_rd_ready_o,
    input  es_beat_t                                         ep_rd_i,
    // v buffers of cel_mat, written by AR_COMMIT up to v_written_i elements
    input  elem_t      [      1:0][               MAX_N-1:0] v_buf_i,
    input  logic       [  N_W-1:0]                           v_written_i,
    output logic                                             v_show_o,
    output logic                                             v_show_buffer_o,
    // the vector on s_o is the syndrome of AR_KEYGEN_SYN
    output logic                                             s_keygen_o,
    output logic                                             busy_o,
    output logic                                             sweep_done_o,
    output logic                                             fault_o,
    output logic                                             sec_o
);
  `include "cel_assert.svh"

  localparam int unsigned HALF_COLS = LANES * COLS_PER_GROUP;
  localparam int unsigned HALF_SHIFT = $clog2(HALF_COLS);
  localparam int unsigned SWEEP_W = GTAB_ADDR_W + 1;
  localparam int unsigned KILL_CYCLES = 15;
  localparam int unsigned UFIFO_DEPTH = 8;
  localparam int unsigned UFIFO_W = 2 * (ELEM_W + 1);
  localparam int unsigned INFLIGHT_W = 5;

  localparam logic [1:0] DEST_FIFO = 2'd0;
  localparam logic [1:0] DEST_ID_ROW = 2'd1;
  localparam logic [1:0] DEST_Y = 2'd2;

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

  // ---------------------------------------------------------------------------
  // SWEEP, KILL AND COMMAND
  // ---------------------------------------------------------------------------
  logic [SWEEP_W-1:0] sweep_q;
  logic sweep_done_q;
  logic [3:0] kill_q;
  logic kill;

  fe_state_e fe_q, fe_d;
  arith_op_e op_q;
  logic [SET_W-1:0] set_q;
  logic [ROUND_W-1:0] round_q;
  red_const_t cst_q;
  red_const_t const_q[PARAM_SETS];
  logic rsdpg;
  logic cmd_fire;
  logic op_built;
  logic bad_op;

  function automatic elem_t pick(input elem_t [MAX_N-1:0] vector, input int unsigned index);
    return (index < MAX_N) ? vector[index[7:0]] : '0;
  endfunction

  assign kill = abort_i || (kill_q != '0);
  assign rsdpg = (cfg_i.desc.variant == VARIANT_RSDPG);
  assign cmd_ready_o = sweep_done_q && (fe_q == FeIdle) && !kill;
  assign cmd_fire = cmd_valid_i && cmd_ready_o;
  assign op_built = cmd_i.op inside {AR_CHALL1_LOAD, AR_VERIFY_ZERO, AR_RESPONSE,
                                     AR_KEYGEN_SYN, AR_COMMIT, AR_CLEAR, AR_RESPONSE_STORED};
  assign bad_op = cmd_fire && !op_built;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      sweep_done_q <= 1'b0;
      kill_q <= '0;
    end else begin
      if (!sweep_done_q) begin
        sweep_q <= sweep_q + 1'b1;
        if (sweep_q == SWEEP_W'(PARAM_SETS * GTAB_DEPTH - 1)) sweep_done_q <= 1'b1;
      end
      if (abort_i) kill_q <= 4'(KILL_CYCLES);
      else if (kill_q != '0) kill_q <= kill_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR LOAD
  // ---------------------------------------------------------------------------
  logic load_busy;
  logic load_const_we;
  logic [SET_W-1:0] load_const_set;
  red_const_t load_const;
  logic load_tab_we;
  logic [GTAB_ADDR_W-1:0] load_tab_addr;
  elem_t load_tab_data;

  assign load_ready_o = sweep_done_q && !load_busy;

  cel_arith_load u_load (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (load_valid_i && load_ready_o),
      .set_i      (load_set_i),
      .desc_i     (load_desc_i),
      .busy_o     (load_busy),
      .const_we_o (load_const_we),
      .const_set_o(load_const_set),
      .const_o    (load_const),
      .tab_we_o   (load_tab_we),
      .tab_addr_o (load_tab_addr),
      .tab_data_o (load_tab_data),
      .done_o     (load_done_o),
      .ok_o       (load_ok_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < PARAM_SETS; s++) const_q[s] <= '0;
    end else if (load_const_we) begin
      const_q[load_const_set] <= load_const;
    end
  end

  // ---------------------------------------------------------------------------
  // G^X TABLES: two copies, written together
  // ---------------------------------------------------------------------------
  logic tab_we;
  logic [GTAB_ADDR_W-1:0] tab_waddr;
  logic [GTAB_WORD_W-1:0] tab_wword;
  logic [GTAB_CHECK_W-1:0] tab_check;
  logic [1:0] tab_re;
  logic [1:0][GTAB_ADDR_W-1:0] tab_raddr;
  logic [1:0][GTAB_WORD_W-1:0] tab_rword;

  cel_secded_enc #(
      .DATA_W(ELEM_W)
  ) u_tab_enc (
      .data_i (load_tab_data),
      .check_o(tab_check)
  );

  assign tab_we = !sweep_done_q || load_tab_we;
  assign tab_waddr = sweep_done_q ? load_tab_addr : GTAB_ADDR_W'(sweep_q);
  assign tab_wword = sweep_done_q ? {tab_check, load_tab_data} : '0;

  for (genvar copy = 0; copy < 2; copy++) begin : g_tab
    cel_ram_2p #(
        .WIDTH(GTAB_WORD_W),
        .DEPTH(PARAM_SETS * GTAB_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (tab_we),
        .waddr_i(tab_waddr),
        .wdata_i(tab_wword),
        .re_i   (tab_re[copy]),
        .raddr_i(tab_raddr[copy]),
        .rdata_o(tab_rword[copy])
    );
  end

  // ---------------------------------------------------------------------------
  // CHALL1 MEMORY: two elements per word
  // ---------------------------------------------------------------------------
  logic ch1_we, ch1_we_q;
  logic [CHALL1_ADDR_W-1:0] ch1_waddr, ch1_waddr_q;
  logic [CHALL1_DATA_W-1:0] ch1_wdata, ch1_wdata_q;
  logic [CHALL1_CHECK_W-1:0] ch1_check;
  logic ch1_re;
  logic [CHALL1_WORD_W-1:0] ch1_rword, ch1_rword_q;
  logic [CHALL1_DATA_W-1:0] ch1_rdata;
  logic ch1_single, ch1_double;
  logic [T_W-1:0] ch1_count_q;
  logic ch1_pending_q;
  elem_t ch1_low_q;
  logic [2:0] chal_wait_q;
  elem_t chal_q;
  logic ch1_clearing;
  logic [CHALL1_ADDR_W:0] clear_q;

  cel_secded_enc #(
      .DATA_W(CHALL1_DATA_W)
  ) u_ch1_enc (
      .data_i (ch1_wdata_q),
      .check_o(ch1_check)
  );

  cel_ram_2p #(
      .WIDTH(CHALL1_WORD_W),
      .DEPTH(CHALL1_DEPTH)
  ) u_ch1_ram (
      .clk_i(clk_i),
      .we_i(!sweep_done_q || ch1_clearing || ch1_we_q),
      .waddr_i(!sweep_done_q ? CHALL1_ADDR_W'(sweep_q) :
               ch1_clearing ? CHALL1_ADDR_W'(clear_q) : ch1_waddr_q),
      .wdata_i((!sweep_done_q || ch1_clearing) ? '0 : {ch1_check, ch1_wdata_q}),
      .re_i(ch1_re),
      .raddr_i(CHALL1_ADDR_W'(round_q >> 1)),
      .rdata_o(ch1_rword)
  );

  cel_secded_dec #(
      .DATA_W(CHALL1_DATA_W)
  ) u_ch1_dec (
      .data_i  (ch1_rword_q[CHALL1_DATA_W-1:0]),
      .check_i (ch1_rword_q[CHALL1_WORD_W-1:CHALL1_DATA_W]),
      .data_o  (ch1_rdata),
      .single_o(ch1_single),
      .double_o(ch1_double)
  );

  // ---------------------------------------------------------------------------
  // ELEMENT INPUTS
  // ---------------------------------------------------------------------------
  logic [EPB_W-1:0] fp_avail, fz_avail, fzin_avail, epin_avail;
  elem_t [ELEMS_PER_BEAT-1:0] fp_elem, fz_elem, fzin_elem, epin_elem;
  logic [EPB_W-1:0] fp_take, fzin_take, epin_take;
  logic src_store;

  cel_arith_elem_in u_fp_in (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (kill),
      .in_valid_i(fp_valid_i),
      .in_ready_o(fp_ready_o),
      .in_i      (fp_i),
      .avail_o   (fp_avail),
      .elem_o    (fp_elem),
      .last_o    (),
      .take_i    (fp_take)
  );

  cel_arith_elem_in u_fz_in (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (kill),
      .in_valid_i(fz_valid_i),
      .in_ready_o(fz_ready_o),
      .in_i      (fz_i),
      .avail_o   (fzin_avail),
      .elem_o    (fzin_elem),
      .last_o    (),
      .take_i    (fzin_take)
  );

  // stored e' of AR_RESPONSE_STORED stands in for the F_z stream
  cel_arith_elem_in u_ep_in (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (kill || ep_start_o),
      .in_valid_i(ep_rd_valid_i),
      .in_ready_o(ep_rd_ready_o),
      .in_i      (ep_rd_i),
      .avail_o   (epin_avail),
      .elem_o    (epin_elem),
      .last_o    (),
      .take_i    (epin_take)
  );

  assign src_store = (op_q == AR_RESPONSE_STORED);
  assign fz_avail  = src_store ? epin_avail : fzin_avail;
  assign fz_elem   = src_store ? epin_elem : fzin_elem;

  // ---------------------------------------------------------------------------
  // RESULT SLOTS
  // ---------------------------------------------------------------------------
  elem_t [1:0][MAX_N-1:0] ybank_q;
  elem_t [1:0][MAX_N-1:0] sbank_q;
  elem_t [MAX_N-1:0] id_row_q;
  elem_t [MAX_N-1:0] zvec_q;
  logic [1:0] slot_busy_q, slot_complete_q, slot_ready_q, slot_has_s_q;
  logic [1:0] slot_has_y_q, slot_has_v_q, slot_keygen_q;
  logic [1:0] slot_s_sent_q, slot_y_sent_q;
  logic claim_ptr_q, done_ptr_q, s_ptr_q, y_ptr_q;
  logic fe_slot_q, mac_slot_q;
  logic slot_free;
  logic claim;
  logic fe_complete;
  logic mac_complete;
  logic done_fire;
  logic [N_W-1:0] y_pos_q, s_pos_q;
  logic y_fire, s_fire, y_last, s_last, s_skip, y_skip;

  assign slot_free = !slot_busy_q[claim_ptr_q] && !slot_complete_q[claim_ptr_q] &&
      !slot_ready_q[claim_ptr_q];
  assign done_fire = slot_complete_q[done_ptr_q] && !kill;

  // ---------------------------------------------------------------------------
  // FRONT END
  // ---------------------------------------------------------------------------
  logic [N_W-1:0] y_in_pos_q;
  logic [1:0] v_avail_q;
  logic v_consume;
  logic [N_W-1:0] low_q, high_q;
  logic [INFLIGHT_W-1:0] inflight_q, fifo_credit_q;
  logic id_ready_q;

  logic elem_valid;
  logic [N_W-1:0] elem_index;
  logic [1:0] elem_pair;
  logic [1:0] elem_dest;
  elem_t [1:0] elem_x, elem_b, elem_add;
  logic out_valid;
  logic [N_W-1:0] out_index;
  logic [1:0] out_pair;
  logic [1:0] out_dest;
  elem_t [1:0] out_result;
  logic elem_sec, elem_ded;

  logic mac_start, mac_busy, mac_done;
  pass_cfg_t mac_cfg;
  logic mac_w_pass_q;
  red_const_t mac_const_q;
  elem_t mac_s_elem_q;
  logic mac_elem_valid, mac_elem_take;
  elem_t mac_elem;
  logic [N_W-1:0] mac_row_index;
  logic mac_wb_valid;
  logic [MAX_N-1:0] mac_wb_en;
  elem_t [MAX_N-1:0] mac_wb_data;

  logic ufifo_push, ufifo_pop, ufifo_valid, ufifo_ready;
  logic [UFIFO_W-1:0] ufifo_wdata, ufifo_rdata;
  logic [$clog2(UFIFO_DEPTH+1)-1:0] ufifo_level;
  logic [UFIFO_W-1:0] upair_q;
  logic upair_valid_q, upair_second_q;

  logic [N_W-1:0] n, k, n_minus_k, n_minus_m, nv;
  logic [2:0] chunks_v, chunks_w;
  logic pair_low_ok, pair_high_ok;
  logic [1:0] resp_count;
  logic elem_done;

  // operation classes
  logic op_mac, op_resp;
  assign op_mac  = op_q inside {AR_VERIFY_ZERO, AR_KEYGEN_SYN, AR_COMMIT};
  assign op_resp = op_q inside {AR_RESPONSE, AR_RESPONSE_STORED};

  // INTAKE: e' of AR_COMMIT to cel_mat, u' of AR_COMMIT to the slot, and e, e' or e_G, e'_G
  // of the other Sign and response commands into zvec
  logic intake_on, zin_on;
  logic [N_W-1:0] ep_pos_q, zin_pos_q;
  logic [EPB_W-1:0] ep_take, u_take, zin_take;
  logic [N_W-1:0] ready_limit;
  logic [N_W-1:0] need_low, need_high;
  logic [N_W-1:0] zin_base;
  logic clear_done;

  // The whole e' vector is taken as fast as it arrives, whatever u' does, because the shake
  // squeezes every e' byte of a round before the first u' byte and FIFO Z cannot hold them all.
  assign intake_on = (fe_q inside {FeChallenge, FeWPass, FeWWait, FeElemStart, FeElem}) && !kill;
  assign zin_on = (intake_on || (fe_q == FeSlot)) &&
      (op_q inside {AR_KEYGEN_SYN, AR_RESPONSE, AR_RESPONSE_STORED});
  assign zin_base = rsdpg ? n_minus_m : '0;

  function automatic logic [EPB_W-1:0] min_take(input logic [EPB_W-1:0] avail,
                                                input logic [N_W-1:0] left);
    return (N_W'(avail) < left) ? avail : EPB_W'(left);
  endfunction

  always_comb begin
    logic [EPB_W-1:0] room;
    room = EPB_W'(EST_ELEMS) - EPB_W'(ep_pos_q[1:0]);
    ep_take = '0;
    u_take = '0;
    zin_take = '0;
    if (intake_on && (op_q == AR_COMMIT)) begin
      ep_take = min_take((fzin_avail < room) ? fzin_avail : room, nv - ep_pos_q);
      u_take  = min_take(fp_avail, n - y_in_pos_q);
    end
    if (zin_on && !kill) zin_take = min_take(fz_avail, nv - zin_pos_q);
  end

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

  assign ep_wr_valid_o = (ep_take != '0);
  always_comb begin
    ep_wr_o = '0;
    ep_wr_o.elem = fzin_elem;
    ep_wr_o.count = ep_take;
    ep_wr_o.last = (ep_pos_q + N_W'(ep_take) == nv);
  end

  assign n = cfg_i.desc.n;
  assign k = cfg_i.desc.k;
  assign n_minus_k = cfg_i.n_minus_k;
  assign n_minus_m = cfg_i.n_minus_m;
  assign nv = cfg_i.v_count;
  assign chunks_v = rsdpg ? 3'((32'(n_minus_k) + HALF_COLS - 1) >> HALF_SHIFT) :
      3'((32'(n_minus_k) + 2 * HALF_COLS - 1) >> (HALF_SHIFT + 1));
  assign chunks_w = 3'((32'(cfg_i.n_minus_m) + HALF_COLS - 1) >> HALF_SHIFT);

  assign pair_low_ok = (low_q < k) && ((INFLIGHT_W'(ufifo_level) + fifo_credit_q) <
      INFLIGHT_W'(UFIFO_DEPTH)) && (need_low <= ready_limit);
  assign pair_high_ok = (high_q < n) && (need_high <= ready_limit);
  assign elem_done = op_mac ? ((low_q >= k) && (high_q >= n) &&
                               ((op_q != AR_COMMIT) || (ep_pos_q == nv))) : (low_q >= n);

  always_comb begin
    logic [EPB_W-1:0] avail;
    avail = fp_avail;
    if (avail > EPB_W'(2)) avail = EPB_W'(2);
    if (32'(avail) > 32'(ready_limit - low_q)) avail = EPB_W'(ready_limit - low_q);
    resp_count = 2'(avail);
  end

  // front-end sequence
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
    y_ready_o = kill;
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
      FeClearWait: begin
        if (((slot_busy_q | slot_complete_q | slot_ready_q) == '0) && !mac_busy) fe_d = FeClear;
      end
      FeClear: if (clear_q == (CHALL1_ADDR_W + 1)'(CHALL1_DEPTH - 1)) fe_d = FeIdle;
      FeChall1Wait: if ((slot_busy_q | slot_complete_q) == '0) fe_d = FeChall1;
      FeChall1: begin
        if (ch1_pending_q) begin
          fp_take = (fp_avail != '0) ? EPB_W'(1) : '0;
        end else if ((fp_avail >= EPB_W'(2)) && (ch1_count_q + T_W'(2) <= cfg_i.desc.t)) begin
          fp_take = EPB_W'(2);
        end else if (fp_avail != '0) begin
          fp_take = EPB_W'(1);
        end
        if (ch1_we && (ch1_count_q + T_W'(fp_take) == cfg_i.desc.t)) fe_d = FeIdle;
      end
      FeSlot: begin
        if (slot_free) begin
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
        if (y_valid_i && (y_in_pos_q + N_W'(y_i.count) >= n)) fe_d = FeVWait;
      end
      FeVWait: if (v_avail_q != '0) fe_d = rsdpg ? FeWPass : FeElemStart;
      FeWPass: begin
        if (!mac_busy) begin
          mac_start = 1'b1;
          mac_cfg.half = 2'b01;
          mac_cfg.reduce_z = 1'b1;
          mac_cfg.rows = cfg_i.desc.m;
          mac_cfg.chunks = chunks_w;
          mac_cfg.cols = n_minus_m;
          fe_d = FeWWait;
        end
      end
      FeWWait: if (mac_done) fe_d = FeElemStart;
      FeElemStart: begin
        if (op_mac) begin
          if (!mac_busy) begin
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
              if (rsdpg || (op_q == AR_KEYGEN_SYN)) elem_x[e] = pick(zvec_q, 32'(elem_index) + e);
              else if (op_q == AR_COMMIT) elem_x[e] = pick(v_buf_i[fe_slot_q], 32'(elem_index) + e);
              else elem_x[e] = pick(v_i, 32'(elem_index) + e);
              elem_b[e] = (op_q == AR_KEYGEN_SYN) ? ELEM_W'(1) :
                  pick(ybank_q[fe_slot_q], 32'(elem_index) + e);
            end
          end
        end else if (resp_count != '0) begin
          elem_valid = 1'b1;
          elem_index = low_q;
          elem_pair = {resp_count == 2'd2, 1'b1};
          fp_take = EPB_W'(resp_count);
          for (int unsigned e = 0; e < 2; e++) begin
            elem_x[e]   = pick(zvec_q, 32'(elem_index) + e);
            elem_b[e]   = chal_q;
            elem_add[e] = fp_elem[e];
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

    if (kill) begin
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

  assign fzin_take = src_store ? '0 : (ep_take | zin_take);
  assign epin_take = src_store ? zin_take : '0;

  assign clear_done = (fe_q == FeClear) && (fe_d == FeIdle) && !kill;
  assign ep_start_o = claim && (op_q inside {AR_COMMIT, AR_RESPONSE_STORED});
  assign ep_start_cfg_o = '{read: src_store, round: round_q, buffer: claim_ptr_q};
  assign e_we_o = elem_valid && (fe_q == FeElem) && (op_q == AR_KEYGEN_SYN);
  assign e_write_o = '{index: elem_index, valid: elem_pair, elem: elem_x};

  // chall1 writes
  always_comb begin
    ch1_we = 1'b0;
    ch1_waddr = CHALL1_ADDR_W'(ch1_count_q >> 1);
    ch1_wdata = '0;
    if ((fe_q == FeChall1) && (fp_take != '0)) begin
      if (ch1_pending_q) begin
        ch1_we = 1'b1;
        ch1_wdata = {fp_elem[0], ch1_low_q};
      end else if (fp_take == EPB_W'(2)) begin
        ch1_we = 1'b1;
        ch1_wdata = {fp_elem[1], fp_elem[0]};
      end else if (ch1_count_q + 1'b1 == cfg_i.desc.t) begin
        ch1_we = 1'b1;
        ch1_wdata = {ELEM_W'(0), fp_elem[0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_q <= FeIdle;
      op_q <= AR_CHALL1_LOAD;
      set_q <= '0;
      round_q <= '0;
      cst_q <= '0;
      ch1_we_q <= 1'b0;
      ch1_count_q <= '0;
      ch1_pending_q <= 1'b0;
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
      ch1_we_q <= ch1_we;
      if (cmd_fire) begin
        op_q <= cmd_i.op;
        set_q <= cmd_i.set;
        round_q <= cmd_i.round;
        cst_q <= const_q[cmd_i.set];
        ch1_count_q <= '0;
        ch1_pending_q <= 1'b0;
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
      if (fe_q == FeChall1) begin
        ch1_count_q <= ch1_count_q + T_W'(fp_take);
        if (fp_take != '0) ch1_pending_q <= !ch1_we;
      end
      chal_wait_q <= (fe_q == FeChallenge) ? chal_wait_q + 3'd1 : '0;
      if (claim) fe_slot_q <= claim_ptr_q;
      if ((fe_q == FeYIn) && y_valid_i) y_in_pos_q <= y_in_pos_q + N_W'(y_i.count);

      // v buffers loaded by cel_mat and not yet used
      v_avail_q <= v_avail_q + 2'(v_loaded_i) - 2'(v_consume);

      if (elem_valid) begin
        if (elem_dest == DEST_ID_ROW) high_q <= high_q + N_W'(2);
        else low_q <= low_q + (op_mac ? N_W'(2) : N_W'(resp_count));
      end
      inflight_q <= inflight_q + INFLIGHT_W'(elem_valid) - INFLIGHT_W'(out_valid);
      fifo_credit_q <= fifo_credit_q + INFLIGHT_W'(elem_valid && (elem_dest == DEST_FIFO)) -
          INFLIGHT_W'(ufifo_push);
      if (mac_start && !mac_cfg.reduce_z) id_ready_q <= 1'b0;
      if ((fe_q == FeFlush) && (fe_d == FeIdle) && op_mac) id_ready_q <= 1'b1;

      if (kill) begin
        v_avail_q <= '0;
        inflight_q <= '0;
        fifo_credit_q <= '0;
        id_ready_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ch1_pending_q) ch1_low_q <= fp_elem[0];
    if (ch1_we) begin
      ch1_waddr_q <= ch1_waddr;
      ch1_wdata_q <= ch1_wdata;
    end
    ch1_rword_q <= ch1_rword;
    if (chal_wait_q == 3'd2) begin
      chal_q <= round_q[0] ? ch1_rdata[CHALL1_DATA_W-1:ELEM_W] : ch1_rdata[ELEM_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // ELEMENT PIPELINE
  // ---------------------------------------------------------------------------
  cel_arith_elem u_elem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .set_i       (set_q),
      .const_i     (cst_q),
      .valid_i     (elem_valid),
      .index_i     (elem_index),
      .elem_valid_i(elem_pair),
      .dest_i      (elem_dest),
      .x_i         (elem_x),
      .b_i         (elem_b),
      .add_i       (elem_add),
      .tab_re_o    (tab_re),
      .tab_addr_o  (tab_raddr),
      .tab_word_i  (tab_rword),
      .valid_o     (out_valid),
      .index_o     (out_index),
      .elem_valid_o(out_pair),
      .dest_o      (out_dest),
      .result_o    (out_result),
      .sec_o       (elem_sec),
      .ded_o       (elem_ded)
  );

  // u elements of the matrix rows, in order, two per entry
  assign ufifo_push  = out_valid && (out_dest == DEST_FIFO);
  assign ufifo_wdata = {out_pair[1], out_result[1], out_pair[0], out_result[0]};

  cel_fifo #(
      .WIDTH(UFIFO_W),
      .DEPTH(UFIFO_DEPTH)
  ) u_ufifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (kill),
      .in_valid_i (ufifo_push),
      .in_ready_o (ufifo_ready),
      .in_data_i  (ufifo_wdata),
      .out_valid_o(ufifo_valid),
      .out_ready_i(ufifo_pop),
      .out_data_o (ufifo_rdata),
      .level_o    (ufifo_level)
  );

  // ---------------------------------------------------------------------------
  // MATRIX PASSES
  // ---------------------------------------------------------------------------
  always_comb begin
    mac_elem_valid = 1'b0;
    mac_elem = '0;
    ufifo_pop = 1'b0;
    if (mac_w_pass_q) begin
      if (op_q == AR_VERIFY_ZERO) begin
        mac_elem_valid = 1'b1;
        mac_elem = pick(v_i, 32'(mac_row_index));
      end else if (op_q == AR_COMMIT) begin
        mac_elem_valid = (mac_row_index < v_written_i);
        mac_elem = pick(v_buf_i[fe_slot_q], 32'(mac_row_index));
      end else begin
        mac_elem_valid = (mac_row_index < zin_pos_q);
        mac_elem = pick(zvec_q, 32'(n_minus_m) + 32'(mac_row_index));
      end
    end else begin
      mac_elem_valid = upair_valid_q;
      mac_elem = upair_second_q ? upair_q[UFIFO_W-2-:ELEM_W] : upair_q[ELEM_W-1:0];
    end
    if (!upair_valid_q) ufifo_pop = 1'b1;
    else if (!mac_w_pass_q && mac_elem_take && (upair_second_q || !upair_q[UFIFO_W-1])) begin
      ufifo_pop = 1'b1;
    end
    if (kill) ufifo_pop = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upair_valid_q <= 1'b0;
      upair_second_q <= 1'b0;
      mac_w_pass_q <= 1'b0;
      mac_slot_q <= 1'b0;
      mac_const_q <= '0;
      mac_s_elem_q <= '0;
    end else begin
      if (ufifo_pop) begin
        upair_valid_q  <= ufifo_valid && !kill;
        upair_second_q <= 1'b0;
      end else if (!mac_w_pass_q && mac_elem_take) begin
        upair_second_q <= 1'b1;
      end
      if (mac_start) begin
        mac_w_pass_q <= mac_cfg.reduce_z;
        mac_slot_q   <= fe_slot_q;
        mac_const_q  <= cst_q;
        mac_s_elem_q <= cst_q.p - chal_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ufifo_pop && ufifo_valid) upair_q <= ufifo_rdata;
  end

  cel_arith_mac #(
      .LANES(LANES)
  ) u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .start_i     (mac_start),
      .cfg_i       (mac_cfg),
      .const_i     (mac_const_q),
      .busy_o      (mac_busy),
      .done_o      (mac_done),
      .elem_valid_i(mac_elem_valid),
      .elem_i      (mac_elem),
      .elem_take_o (mac_elem_take),
      .row_index_o (mac_row_index),
      .s_elem_i    (mac_s_elem_q),
      .id_ready_i  (id_ready_q),
      .id_row_i    (id_row_q),
      .row_req_o   (row_req_o),
      .row_addr_o  (row_addr_o),
      .row_s_o     (row_s_o),
      .row_valid_i (row_valid_i),
      .row_i       (row_i),
      .wb_valid_o  (mac_wb_valid),
      .wb_en_o     (mac_wb_en),
      .wb_data_o   (mac_wb_data)
  );

  assign mac_complete = mac_done && !mac_w_pass_q;

  // ---------------------------------------------------------------------------
  // VECTOR REGISTERS
  // ---------------------------------------------------------------------------
  assign ch1_clearing = (fe_q == FeClear);

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < MAX_N; c++) begin
      // y from the parser, u' of a commit, or the response sums
      if ((fe_q == FeYIn) && y_valid_i && (c >= 32'(y_in_pos_q)) &&
          (c < 32'(y_in_pos_q) + 32'(y_i.count))) begin
        ybank_q[fe_slot_q][c] <= y_i.elem[c-32'(y_in_pos_q)];
      end
      for (int unsigned e = 0; e < 2; e++) begin
        if (out_valid && out_pair[e] && (c == 32'(out_index) + e)) begin
          if (out_dest == DEST_Y) ybank_q[fe_slot_q][c] <= out_result[e];
        end
        if (out_valid && out_pair[e] && (out_dest == DEST_ID_ROW) &&
            (c + 32'(k) == 32'(out_index) + e)) begin
          id_row_q[c] <= out_result[e];
        end
      end

      // W pass: the x_G part of x M, then the reduced x_G W columns
      if (mac_w_pass_q && mac_elem_take && (c == 32'(n_minus_m) + 32'(mac_row_index))) begin
        zvec_q[c] <= mac_elem;
      end
      if (mac_wb_en[c]) begin
        if (mac_w_pass_q) zvec_q[c] <= mac_wb_data[c];
        else sbank_q[mac_slot_q][c] <= mac_wb_data[c];
      end
    end
    // u' of a commit, and e or e' as it arrives, at most one beat a cycle
    for (int unsigned i = 0; i < ELEMS_PER_BEAT; i++) begin
      if (i < 32'(u_take)) ybank_q[fe_slot_q][8'(32'(y_in_pos_q)+i)] <= fp_elem[i];
      if (i < 32'(zin_take)) zvec_q[8'(32'(zin_base)+32'(zin_pos_q)+i)] <= fz_elem[i];
    end
    if ((fe_q == FeClear) && (clear_q == '0)) begin
      ybank_q  <= '0;
      sbank_q  <= '0;
      id_row_q <= '0;
      zvec_q   <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT STATE AND OUTPUT STREAMS
  // ---------------------------------------------------------------------------
  assign y_valid_o = slot_ready_q[y_ptr_q] && slot_has_y_q[y_ptr_q] && !slot_y_sent_q[y_ptr_q] &&
      !kill;
  assign y_skip = slot_ready_q[y_ptr_q] && !slot_has_y_q[y_ptr_q] && !slot_y_sent_q[y_ptr_q] &&
      !kill;
  assign s_valid_o = slot_ready_q[s_ptr_q] && slot_has_s_q[s_ptr_q] && !slot_s_sent_q[s_ptr_q] &&
      !kill;
  assign s_skip = slot_ready_q[s_ptr_q] && !slot_has_s_q[s_ptr_q] && !slot_s_sent_q[s_ptr_q] &&
      !kill;
  assign y_fire = y_valid_o && y_ready_i;
  assign s_fire = s_valid_o && s_ready_i;

  always_comb begin
    y_o = '0;
    s_o = '0;
    for (int unsigned i = 0; i < ELEMS_PER_BEAT; i++) begin
      y_o.elem[i] = pick(ybank_q[y_ptr_q], 32'(y_pos_q) + i);
      s_o.elem[i] = pick(sbank_q[s_ptr_q], 32'(s_pos_q) + i);
    end
    y_last = (32'(y_pos_q) + ELEMS_PER_BEAT >= 32'(n));
    s_last = (32'(s_pos_q) + ELEMS_PER_BEAT >= 32'(n_minus_k));
    y_o.count = y_last ? EPB_W'(n - y_pos_q) : EPB_W'(ELEMS_PER_BEAT);
    s_o.count = s_last ? EPB_W'(n_minus_k - s_pos_q) : EPB_W'(ELEMS_PER_BEAT);
    y_o.last = y_last;
    s_o.last = s_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_complete_q <= '0;
      slot_ready_q <= '0;
      slot_has_s_q <= '0;
      slot_has_y_q <= '0;
      slot_has_v_q <= '0;
      slot_keygen_q <= '0;
      slot_s_sent_q <= '0;
      slot_y_sent_q <= '0;
      claim_ptr_q <= 1'b0;
      done_ptr_q <= 1'b0;
      s_ptr_q <= 1'b0;
      y_ptr_q <= 1'b0;
      y_pos_q <= '0;
      s_pos_q <= '0;
    end else if (kill) begin
      slot_busy_q <= '0;
      slot_complete_q <= '0;
      slot_ready_q <= '0;
      slot_s_sent_q <= '0;
      slot_y_sent_q <= '0;
      claim_ptr_q <= 1'b0;
      done_ptr_q <= 1'b0;
      s_ptr_q <= 1'b0;
      y_ptr_q <= 1'b0;
      y_pos_q <= '0;
      s_pos_q <= '0;
    end else begin
      if (claim) begin
        slot_busy_q[claim_ptr_q] <= 1'b1;
        slot_has_s_q[claim_ptr_q] <= op_mac;
        slot_has_y_q[claim_ptr_q] <= op_resp || (op_q == AR_VERIFY_ZERO);
        slot_has_v_q[claim_ptr_q] <= (op_q inside {AR_COMMIT, AR_RESPONSE_STORED});
        slot_keygen_q[claim_ptr_q] <= (op_q == AR_KEYGEN_SYN);
        claim_ptr_q <= !claim_ptr_q;
      end
      if (fe_complete) begin
        slot_busy_q[fe_slot_q] <= 1'b0;
        slot_complete_q[fe_slot_q] <= 1'b1;
      end
      if (mac_complete) begin
        slot_busy_q[mac_slot_q] <= 1'b0;
        slot_complete_q[mac_slot_q] <= 1'b1;
      end
      if (done_fire) begin
        slot_complete_q[done_ptr_q] <= 1'b0;
        slot_ready_q[done_ptr_q] <= 1'b1;
        done_ptr_q <= !done_ptr_q;
      end
      if (y_fire || y_skip) begin
        y_pos_q <= (y_skip || y_last) ? '0 : y_pos_q + N_W'(ELEMS_PER_BEAT);
        if (y_skip || y_last) begin
          slot_y_sent_q[y_ptr_q] <= 1'b1;
          y_ptr_q <= !y_ptr_q;
        end
      end
      if (s_fire || s_skip) begin
        s_pos_q <= (s_skip || s_last) ? '0 : s_pos_q + N_W'(ELEMS_PER_BEAT);
        if (s_skip || s_last) begin
          slot_s_sent_q[s_ptr_q] <= 1'b1;
          s_ptr_q <= !s_ptr_q;
        end
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (slot_ready_q[b] && slot_y_sent_q[b] && slot_s_sent_q[b]) begin
          slot_ready_q[b]  <= 1'b0;
          slot_y_sent_q[b] <= 1'b0;
          slot_s_sent_q[b] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  logic ch1_read_q;
  logic sec_q, fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ch1_read_q <= 1'b0;
      sec_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      ch1_read_q <= (chal_wait_q == 3'd2) && (fe_q == FeChallenge);
      sec_q <= elem_sec || (ch1_read_q && ch1_single);
      fault_q <= elem_ded || (ch1_read_q && ch1_double) || bad_op;
    end
  end

  assign done_o = done_fire || ((fe_q == FeChall1) && (fe_d == FeIdle) && !kill) || clear_done;
  assign s_keygen_o = slot_keygen_q[s_ptr_q];
  assign v_show_o = (s_fire && (s_pos_q == '0) && slot_has_v_q[s_ptr_q]) ||
      (y_fire && (y_pos_q == '0) && slot_has_v_q[y_ptr_q]);
  assign v_show_buffer_o = (s_fire && (s_pos_q == '0) && slot_has_v_q[s_ptr_q]) ? s_ptr_q : y_ptr_q;
  assign busy_o = (fe_q != FeIdle) || mac_busy || (slot_busy_q != '0) || (slot_complete_q != '0);
  assign sweep_done_o = sweep_done_q;
  assign sec_o = sec_q;
  assign fault_o = fault_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT_HANDSHAKE(ArithSHold, s_valid_o, s_ready_i, s_o, kill)
  `CEL_ASSERT_HANDSHAKE(ArithYHold, y_valid_o, y_ready_i, y_o, kill)
  `CEL_ASSERT(ArithBuiltOp, cmd_fire |-> op_built)
  `CEL_ASSERT(
      ArithOneVShow,
      !(s_fire && (s_pos_q == '0) && slot_has_v_q[s_ptr_q] && y_fire && (y_pos_q == '0) && slot_has_v_q[y_ptr_q]))
  `CEL_ASSERT_DIS(ArithOneFzUser, !((ep_take != '0) && (zin_take != '0)), kill)
  `CEL_ASSERT_DIS(ArithZvecInRange, (zin_take != '0) |-> (zin_pos_q + N_W'(zin_take) <= nv), kill)
  `CEL_ASSERT_DIS(ArithTakeAvail, (fzin_take <= fzin_avail) && (epin_take <= epin_avail), kill)
  `CEL_ASSERT(ArithNoCmdBeforeSweep, cmd_ready_o |-> sweep_done_q)
  `CEL_ASSERT_DIS(ArithVAvailRange, !(v_loaded_i && (v_avail_q == 2'd3)), kill)
  `CEL_ASSERT_DIS(ArithUFifoSpace, ufifo_push |-> ufifo_ready, kill)
  `CEL_ASSERT_DIS(
      ArithYBeatFits,
      ((fe_q == FeYIn) && y_valid_i) |-> ((y_in_pos_q + N_W'(y_i.count) <= n) && (y_i.last == (y_in_pos_q + N_W'(y_i.count) == n))),
      kill)
  `CEL_ASSERT_DIS(ArithOneDone, !(done_fire && (fe_q == FeChall1) && (fe_d == FeIdle)), kill)
  `CEL_ASSERT(ArithLoadOrder, load_valid_i && load_ready_o |-> !load_busy)
  `CEL_ASSERT(ArithWriteBackValid, (mac_wb_en != '0) |-> mac_wb_valid)
  `CEL_ASSERT_DIS(ArithUPairFirst, upair_valid_q |-> upair_q[ELEM_W], kill)
endmodule
