// Modular multiply-accumulate lanes, g^x tables and the chall1 memory.
module cel_arith
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned PATHS = PATHS_DEFAULT,
    localparam int unsigned SLOTS = 2 * PATHS,
    localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               abort_i,
    input  set_cfg_t                                           cfg_i,
    // commands from cel_seq
    input  logic                                               cmd_valid_i,
    output logic                                               cmd_ready_o,
    input  arith_cmd_t                                         cmd_i,
    output logic                                               done_o,
    // descriptor load from cel_csr
    input  logic                                               load_valid_i,
    output logic                                               load_ready_o,
    input  logic       [  SET_W-1:0]                           load_set_i,
    input  set_desc_t                                          load_desc_i,
    output logic                                               load_done_o,
    output logic                                               load_ok_o,
    // element inputs, F_p and F_z of each path's sampler
    input  logic       [  PATHS-1:0]                           fp_valid_i,
    output logic       [  PATHS-1:0]                           fp_ready_o,
    input  es_beat_t   [  PATHS-1:0]                           fp_i,
    input  logic       [  PATHS-1:0]                           fz_valid_i,
    output logic       [  PATHS-1:0]                           fz_ready_o,
    input  es_beat_t   [  PATHS-1:0]                           fz_i,
    input  logic                                               y_valid_i,
    output logic                                               y_ready_o,
    input  es_beat_t                                           y_i,
    // matrix bank rows, three cycles from request to data
    output logic                                               row_req_o,
    output logic       [        1:0][                     8:0] row_addr_o,
    output logic                                               row_s_o,
    input  logic                                               row_valid_i,
    input  elem_t      [        1:0][LANES*COLS_PER_GROUP-1:0] row_i,
    // v buffer of cel_mat, complete after each v_loaded_i pulse
    input  elem_t      [  MAX_N-1:0]                           v_i,
    input  logic                                               v_loaded_i,
    // results towards cel_pack
    output logic                                               s_valid_o,
    input  logic                                               s_ready_i,
    output es_beat_t                                           s_o,
    output logic                                               y_valid_o,
    input  logic                                               y_ready_i,
    output es_beat_t                                           y_o,
    // e-bar into the e flops of cel_mat during AR_KEYGEN_SYN
    output logic                                               e_we_o,
    output e_write_t                                           e_write_o,
    // e' vectors to and from the e' store of cel_mat
    output logic                                               ep_start_o,
    output ep_start_t                                          ep_start_cfg_o,
    output logic                                               ep_wr_valid_o,
    output es_beat_t                                           ep_wr_o,
    input  logic                                               ep_rd_valid_i,
    output logic                                               ep_rd_ready_o,
    input  es_beat_t                                           ep_rd_i,
    // v buffers of cel_mat, written by AR_COMMIT up to v_written_i elements
    input  elem_t      [2*PATHS-1:0][               MAX_N-1:0] v_buf_i,
    input  logic       [    N_W-1:0]                           v_written_i,
    output logic                                               v_show_o,
    output logic       [ VBUF_W-1:0]                           v_show_buffer_o,
    // the vector on s_o is the syndrome of AR_KEYGEN_SYN
    output logic                                               s_keygen_o,
    output logic                                               sweep_done_o,
    output logic                                               fault_o,
    output logic                                               sec_o
);
  `include "cel_assert.svh"

  localparam int unsigned KILL_CYCLES = 15;
  localparam int unsigned UFIFO_DEPTH = 8;
  localparam int unsigned UFIFO_W = 2 * (ELEM_W + 1);
  localparam int unsigned BEAT_INDEX_W = $clog2(ELEMS_PER_BEAT);
  localparam int unsigned A_GROUP = 32;
  localparam int unsigned A_GROUPS = MAX_N / A_GROUP;
  localparam int unsigned A_SOURCES = (PATHS > 1) ? 2 * PATHS : 3;  // v buffers, then v_i

  function automatic elem_t pick(input elem_t [MAX_N-1:0] vector, input int unsigned index);
    return (index < MAX_N) ? vector[index[7:0]] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // KILL
  // ---------------------------------------------------------------------------
  logic [3:0] kill_q;
  logic kill;

  assign kill = abort_i || (kill_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else if (abort_i) begin
      kill_q <= 4'(KILL_CYCLES);
    end else if (kill_q != '0) begin
      kill_q <= kill_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SET SHAPE
  // ---------------------------------------------------------------------------
  // The set is registered here, since it only changes between jobs and its decode feeds the
  // element picks.
  set_cfg_t cfg_q;
  logic [N_W-1:0] n, k, n_minus_k, n_minus_m;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cfg_q <= '0;
    else cfg_q <= cfg_i;
  end

  // The count of v elements written is registered too. It lags cel_mat by a cycle, which is
  // safe because the count is cleared at a claim and first read at least four cycles later.
  logic [N_W-1:0] v_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) v_written_q <= '0;
    else v_written_q <= v_written_i;
  end

  assign n = cfg_q.desc.n;
  assign k = cfg_q.desc.k;
  assign n_minus_k = cfg_q.n_minus_k;
  assign n_minus_m = cfg_q.n_minus_m;

  // ---------------------------------------------------------------------------
  // CONSTANTS AND G^X TABLES
  // ---------------------------------------------------------------------------
  logic sweep_done;
  logic [CHALL1_ADDR_W-1:0] sweep_addr;
  red_const_t cmd_const;
  logic [1:0] tab_re;
  logic [1:0][GTAB_ADDR_W-1:0] tab_raddr;
  logic [1:0][GTAB_WORD_W-1:0] tab_rword;

  cel_arith_tables u_tables (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_valid_i(load_valid_i),
      .load_ready_o(load_ready_o),
      .load_set_i  (load_set_i),
      .load_desc_i (load_desc_i),
      .load_done_o (load_done_o),
      .load_ok_o   (load_ok_o),
      .sweep_done_o(sweep_done),
      .sweep_addr_o(sweep_addr),
      .const_set_i (cmd_i.set),
      .const_o     (cmd_const),
      .tab_re_i    (tab_re),
      .tab_addr_i  (tab_raddr),
      .tab_word_o  (tab_rword)
  );

  // ---------------------------------------------------------------------------
  // ELEMENT INPUTS
  // ---------------------------------------------------------------------------
  logic [EPB_W-1:0] take_fp_avail, issue_fp_avail, fzin_avail, epin_avail;
  elem_t [ELEMS_PER_BEAT-1:0] take_fp_elem, issue_fp_elem, fzin_elem, epin_elem, u_in_elem;
  logic [EPB_W-1:0] fp_take_any, take_fp_take, issue_fp_take, fzin_take, epin_take;
  logic cmd_fire, hand, issue_busy, path_error;
  logic [VBUF_W-1:0] take_buffer, issue_buffer;
  logic ep_start;
  logic [PATHS-1:0][EPB_W-1:0] fp_avail, fz_avail, fp_take, fz_take;
  elem_t [PATHS-1:0][ELEMS_PER_BEAT-1:0] fp_elem, fz_elem;

  assign cmd_fire = cmd_valid_i && cmd_ready_o;

  for (genvar p = 0; p < PATHS; p++) begin : g_in
    cel_arith_elem_in u_fp_in (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (kill),
        .in_valid_i(fp_valid_i[p]),
        .in_ready_o(fp_ready_o[p]),
        .in_i      (fp_i[p]),
        .avail_o   (fp_avail[p]),
        .elem_o    (fp_elem[p]),
        .take_i    (fp_take[p])
    );

    cel_arith_elem_in u_fz_in (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (kill),
        .in_valid_i(fz_valid_i[p]),
        .in_ready_o(fz_ready_o[p]),
        .in_i      (fz_i[p]),
        .avail_o   (fz_avail[p]),
        .elem_o    (fz_elem[p]),
        .take_i    (fz_take[p])
    );
  end

  // ---------------------------------------------------------------------------
  // PATH OF EACH STAGE
  // ---------------------------------------------------------------------------
  if (PATHS > 1) begin : g_paths
    // A round product takes its e' and u' from the sampler of its path, and the other
    // commands from path 0. Each stage holds the path with its complement, and the issue
    // stage holds its round's v buffer with a parity bit. All are checked in every cycle,
    // because a flip would take the elements or the v of another round.
    logic path_q, path_n_q, issue_path_q, issue_path_n_q;
    logic [VBUF_W-1:0] issue_buffer_q;
    logic issue_parity_q;
    logic cmd_path;
    logic unused_take;

    assign cmd_path = cmd_i.path &&
        (cmd_i.op inside {AR_VERIFY_ZERO, AR_RESPONSE, AR_COMMIT, AR_RESPONSE_STORED});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        path_q <= 1'b0;
        path_n_q <= 1'b1;
        issue_path_q <= 1'b0;
        issue_path_n_q <= 1'b1;
        issue_buffer_q <= '0;
        issue_parity_q <= 1'b0;
      end else begin
        if (cmd_fire) begin
          path_q   <= cmd_path;
          path_n_q <= !cmd_path;
        end
        if (hand) begin
          issue_path_q   <= path_q;
          issue_path_n_q <= path_n_q;
          issue_buffer_q <= take_buffer;
          issue_parity_q <= ^take_buffer;
        end
      end
    end

    assign path_error = (path_q == path_n_q) || (issue_path_q == issue_path_n_q) ||
        (issue_busy && ((^issue_buffer_q) != issue_parity_q));
    assign issue_buffer = issue_buffer_q;

    assign take_fp_avail = fp_avail[path_q];
    assign take_fp_elem = fp_elem[path_q];
    assign issue_fp_avail = fp_avail[issue_path_q];
    assign issue_fp_elem = fp_elem[issue_path_q];
    assign fzin_avail = fz_avail[path_q];
    assign fzin_elem = fz_elem[path_q];

    // The two stages may take from different paths in one cycle. On one path they never do,
    // since a commit takes u' in the take stage only once the issue stage has all of its own.
    for (genvar p = 0; p < PATHS; p++) begin : g_take
      assign fp_take[p] = ((path_q == 1'(p)) ? take_fp_take : '0) |
          ((issue_path_q == 1'(p)) ? issue_fp_take : '0);
      assign fz_take[p] = (path_q == 1'(p)) ? fzin_take : '0;
    end
    assign unused_take = ^fp_take_any;

    `CEL_ASSERT_DIS(ArithOnePathTaker,
                    (path_q == issue_path_q) |-> ((take_fp_take == '0) || (issue_fp_take == '0)),
                    kill)
  end else begin : g_paths
    logic unused_paths;

    assign path_error = 1'b0;
    assign issue_buffer = '0;
    assign take_fp_avail = fp_avail[0];
    assign take_fp_elem = fp_elem[0];
    assign issue_fp_avail = fp_avail[0];
    assign issue_fp_elem = fp_elem[0];
    assign fzin_avail = fz_avail[0];
    assign fzin_elem = fz_elem[0];
    assign fp_take[0] = fp_take_any;
    assign fz_take[0] = fzin_take;
    assign unused_paths = ^{cmd_fire, cmd_i, hand, take_buffer, issue_busy,
                            take_fp_take, issue_fp_take};
  end

  // stored e' of AR_RESPONSE_STORED stands in for the F_z stream
  cel_arith_elem_in u_ep_in (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (kill || ep_start),
      .in_valid_i(ep_rd_valid_i),
      .in_ready_o(ep_rd_ready_o),
      .in_i      (ep_rd_i),
      .avail_o   (epin_avail),
      .elem_o    (epin_elem),
      .take_i    (epin_take)
  );

  // ---------------------------------------------------------------------------
  // FRONT END
  // ---------------------------------------------------------------------------
  elem_t [SLOTS-1:0][MAX_N-1:0] ybank_q;
  elem_t [SLOTS-1:0][MAX_N-1:0] sbank_q;
  elem_t [MAX_N-1:0] id_row_q;
  elem_t [1:0][MAX_N-1:0] zvec_q;

  arith_op_e op;
  logic [SET_W-1:0] set;
  red_const_t cst, take_const;
  elem_t issue_chal;
  logic  op_built;
  logic  fe_done;
  logic slot_free, slots_idle, slots_settled, slots_done;
  logic [SLOT_INDEX_W-1:0] slot_claim_ptr, take_slot, issue_slot, u_slot;
  logic claim, fe_complete;
  logic buffer_error, source_error;
  logic ch1_start, ch1_load, ch1_load_end, ch1_read, ch1_capture, ch1_check;
  logic [EPB_W-1:0] ch1_take;
  logic [ROUND_W-1:0] ch1_round;
  logic round_error;
  elem_t chal;
  logic clear, clear_vectors;
  logic [CHALL1_ADDR_W-1:0] clear_addr;
  logic y_in;
  logic [N_W-1:0] y_in_pos, u_pos;
  logic [EPB_W-1:0] u_take, zin_take;
  logic [N_W-1:0] zin_index, zin_pos;
  elem_t [ELEMS_PER_BEAT-1:0] zin_elem;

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

  logic ufifo_push, ufifo_pop, ufifo_valid, ufifo_ready;
  logic [UFIFO_W-1:0] ufifo_wdata, ufifo_rdata;
  logic [$clog2(UFIFO_DEPTH+1)-1:0] ufifo_level;

  logic a_start, a_busy, a_done, b_start, b_busy, b_done, b_dual;
  pass_cfg_t a_cfg, b_cfg;
  logic id_ready;

  cel_arith_front #(
      .LANES      (LANES),
      .PATHS      (PATHS),
      .UFIFO_DEPTH(UFIFO_DEPTH)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .kill_i          (kill),
      .sweep_done_i    (sweep_done),
      .cfg_i           (cfg_q),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .cmd_i           (cmd_i),
      .op_built_o      (op_built),
      .cmd_const_i     (cmd_const),
      .op_o            (op),
      .a_const_o       (take_const),
      .set_o           (set),
      .const_o         (cst),
      .chal_o          (issue_chal),
      .done_o          (fe_done),
      .slot_free_i     (slot_free),
      .slot_claim_ptr_i(slot_claim_ptr),
      .slots_idle_i    (slots_idle),
      .slots_settled_i (slots_settled),
      .claim_o         (claim),
      .take_slot_o     (take_slot),
      .issue_slot_o    (issue_slot),
      .hand_o          (hand),
      .issue_busy_o    (issue_busy),
      .fe_complete_o   (fe_complete),
      .ch1_start_o     (ch1_start),
      .ch1_load_o      (ch1_load),
      .ch1_take_i      (ch1_take),
      .ch1_load_end_i  (ch1_load_end),
      .ch1_read_o      (ch1_read),
      .ch1_round_o     (ch1_round),
      .round_error_o   (round_error),
      .ch1_capture_o   (ch1_capture),
      .ch1_check_o     (ch1_check),
      .chal_i          (chal),
      .clear_o         (clear),
      .clear_addr_o    (clear_addr),
      .clear_vectors_o (clear_vectors),
      .take_fp_avail_i (take_fp_avail),
      .take_fp_elem_i  (take_fp_elem),
      .issue_fp_avail_i(issue_fp_avail),
      .issue_fp_elem_i (issue_fp_elem),
      .fp_take_o       (fp_take_any),
      .take_fp_take_o  (take_fp_take),
      .issue_fp_take_o (issue_fp_take),
      .fzin_avail_i    (fzin_avail),
      .fzin_elem_i     (fzin_elem),
      .fzin_take_o     (fzin_take),
      .epin_avail_i    (epin_avail),
      .epin_elem_i     (epin_elem),
      .epin_take_o     (epin_take),
      .y_valid_i       (y_valid_i),
      .y_ready_o       (y_ready_o),
      .y_count_i       (y_i.count),
      .v_i             (v_i),
      .v_loaded_i      (v_loaded_i),
      .v_buf_i         (v_buf_i),
      .v_written_i     (v_written_q),
      .take_buffer_o   (take_buffer),
      .issue_buffer_i  (issue_buffer),
      .source_error_o  (source_error),
      .ybank_i         (ybank_q),
      .zvec_i          (zvec_q),
      .y_in_o          (y_in),
      .y_in_pos_o      (y_in_pos),
      .u_take_o        (u_take),
      .u_pos_o         (u_pos),
      .u_slot_o        (u_slot),
      .u_elem_o        (u_in_elem),
      .zin_take_o      (zin_take),
      .zin_index_o     (zin_index),
      .zin_pos_o       (zin_pos),
      .zin_elem_o      (zin_elem),
      .elem_valid_o    (elem_valid),
      .elem_index_o    (elem_index),
      .elem_pair_o     (elem_pair),
      .elem_dest_o     (elem_dest),
      .elem_x_o        (elem_x),
      .elem_b_o        (elem_b),
      .elem_add_o      (elem_add),
      .out_valid_i     (out_valid),
      .ufifo_level_i   (ufifo_level),
      .ufifo_push_i    (ufifo_push),
      .a_busy_i        (a_busy),
      .a_done_i        (a_done),
      .a_start_o       (a_start),
      .a_cfg_o         (a_cfg),
      .b_busy_i        (b_busy),
      .b_dual_i        (b_dual),
      .b_start_o       (b_start),
      .b_cfg_o         (b_cfg),
      .id_ready_o      (id_ready),
      .e_we_o          (e_we_o),
      .e_write_o       (e_write_o),
      .ep_start_o      (ep_start),
      .ep_start_cfg_o  (ep_start_cfg_o),
      .ep_wr_valid_o   (ep_wr_valid_o),
      .ep_wr_o         (ep_wr_o)
  );

  assign ep_start_o = ep_start;

  // ---------------------------------------------------------------------------
  // CHALL1 MEMORY
  // ---------------------------------------------------------------------------
  logic ch1_single, ch1_double;

  cel_arith_chall1 u_chall1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .t_i         (cfg_q.desc.t),
      .sweep_i     (!sweep_done),
      .sweep_addr_i(sweep_addr),
      .clear_i     (clear),
      .clear_addr_i(clear_addr),
      .start_i     (ch1_start),
      .load_i      (ch1_load),
      .avail_i     (take_fp_avail),
      .elem_i      (take_fp_elem[1:0]),
      .take_o      (ch1_take),
      .load_end_o  (ch1_load_end),
      .read_i      (ch1_read),
      .round_i     (ch1_round),
      .capture_i   (ch1_capture),
      .check_i     (ch1_check),
      .chal_o      (chal),
      .single_o    (ch1_single),
      .double_o    (ch1_double)
  );

  // ---------------------------------------------------------------------------
  // ELEMENT PIPELINE
  // ---------------------------------------------------------------------------
  cel_arith_elem u_elem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .set_i       (set),
      .const_i     (cst),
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
  logic [SLOT_INDEX_W-1:0] a_slot_q, b_slot_q;
  elem_t [MAX_N-1:0] a_v, a_v_q;
  elem_t b_s_elem_q;
  logic a_elem_valid, a_elem_take, b_elem_valid, b_elem_take;
  elem_t a_elem, a_elem_hi, b_elem;
  logic [N_W-1:0] a_row_index;
  logic [N_W-1:0] a_need;  // last row index of the issue, the upper row of a pair
  logic a_hi_take;  // a pair takes the element of row a_row_index + 1 as well
  logic [MAX_N-1:0] a_wb_en, b_wb_en;
  elem_t [MAX_N-1:0] a_wb_data, b_wb_data;
  logic [UFIFO_W-1:0] upair_q;
  logic upair_valid_q, upair_second_q;
  logic pick_error;

  // Pass A reads v of the take stage's command. With two paths that is the round's v buffer,
  // which stays put while the take stage holds the command.
  function automatic logic [A_SOURCES-1:0] a_source(input arith_op_e op_value,
                                                    input logic [SLOT_INDEX_W-1:0] slot,
                                                    input logic [VBUF_W-1:0] buffer);
    logic [A_SOURCES-1:0] hot;
    hot = '0;
    if (PATHS > 1) hot[32'(buffer)] = 1'b1;
    else if (op_value == AR_VERIFY_ZERO) hot[A_SOURCES-1] = 1'b1;
    else hot[32'(slot)] = 1'b1;
    return hot;
  endfunction

  // Pass A picks by one-hot copies of the row index (into v and into zvec) and a one-hot v source
  // for each group of 32 elements, all loaded at its start, so neither the row count nor the
  // command decode reaches the picks. The source copies are compared with the command.
  (* keep *)
  logic [A_GROUPS-1:0][A_SOURCES-1:0] a_source_q;
  logic [MAX_N-1:0] a_hot_q, a_zhot_q;
  logic a_from_v_q, a_pair_q;
  logic [A_SOURCES-1:0] a_source_now;
  logic [A_GROUPS-1:0][A_SOURCES-1:0] a_v_source;

  assign a_source_now = a_source(op, a_slot_q, take_buffer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_source_q <= {A_GROUPS{a_source(AR_CHALL1_LOAD, '0, '0)}};
      a_hot_q <= MAX_N'(1);
      a_zhot_q <= MAX_N'(1);
      a_from_v_q <= 1'b0;
      a_pair_q <= 1'b0;
    end else if (a_start) begin
      a_source_q <= {A_GROUPS{a_source(op, take_slot, take_buffer)}};
      a_hot_q <= MAX_N'(1);
      a_zhot_q <= MAX_N'(1) << n_minus_m;
      a_from_v_q <= (op inside {AR_VERIFY_ZERO, AR_COMMIT});
      a_pair_q <= pairs_built(LANES) && a_cfg.pair;
    end else if (a_elem_take) begin
      a_hot_q  <= a_pair_q ? a_hot_q << 2 : a_hot_q << 1;
      a_zhot_q <= a_pair_q ? a_zhot_q << 2 : a_zhot_q << 1;
    end
  end

  assign pick_error = a_busy && a_from_v_q && (a_source_q != {A_GROUPS{a_source_now}});

  // The v elements come from ports, so the selected vector is registered in every cycle and the
  // pass picks from the register. The copies hold the new source only after the start, so the
  // start cycle selects by the command itself.
  assign a_v_source = a_start ? {A_GROUPS{a_source(op, take_slot, take_buffer)}} : a_source_q;

  always_comb begin
    for (int unsigned j = 0; j < MAX_N; j++) begin
      a_v[j] = '0;
      for (int unsigned b = 0; b < 2 * PATHS; b++) begin
        a_v[j] |= v_buf_i[b][j] & {ELEM_W{a_v_source[j/A_GROUP][b]}};
      end
      if (PATHS == 1) a_v[j] |= v_i[j] & {ELEM_W{a_v_source[j/A_GROUP][A_SOURCES-1]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) a_v_q <= '0;
    else a_v_q <= a_v;
  end

  // Pass A pairs rows whenever the W rows fit in the lower eight lanes, and the take then
  // writes both rows' elements into zvec.
  if (pairs_built(LANES)) begin : g_a_pair
    assign a_hi_take = row_pairs(LANES, n_minus_m) && (a_row_index + 1'b1 < cfg_q.desc.m);
    assign a_need = a_hi_take ? a_row_index + 1'b1 : a_row_index;
  end else begin : g_a_single
    assign a_hi_take = 1'b0;
    assign a_need = a_row_index;
  end

  // pass A: x_G of the take stage's command, x_G W into its zvec
  always_comb begin
    if (op == AR_VERIFY_ZERO) a_elem_valid = 1'b1;
    else if (op == AR_COMMIT) a_elem_valid = (a_need < v_written_q);
    else a_elem_valid = (a_need < zin_pos);
    if (a_from_v_q) begin
      a_elem = pick_hot(a_v_q, a_hot_q, 0);
      a_elem_hi = pick_hot(a_v_q, a_hot_q, 1);
    end else begin
      a_elem = pick_hot(zvec_q[a_slot_q[0]], a_zhot_q, 0);
      a_elem_hi = pick_hot(zvec_q[a_slot_q[0]], a_zhot_q, 1);
    end
  end

  // pass B: u of the issue stage's command, two per FIFO entry
  always_comb begin
    b_elem_valid = upair_valid_q;
    b_elem = upair_second_q ? upair_q[UFIFO_W-2-:ELEM_W] : upair_q[ELEM_W-1:0];
    ufifo_pop = 1'b0;
    if (!upair_valid_q) ufifo_pop = 1'b1;
    else if (b_elem_take && (upair_second_q || !upair_q[UFIFO_W-1])) ufifo_pop = 1'b1;
    if (kill) ufifo_pop = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upair_valid_q <= 1'b0;
      upair_second_q <= 1'b0;
      a_slot_q <= '0;
      b_slot_q <= '0;
      b_s_elem_q <= '0;
    end else begin
      if (ufifo_pop) begin
        upair_valid_q  <= ufifo_valid && !kill;
        upair_second_q <= 1'b0;
      end else if (b_elem_take) begin
        upair_second_q <= 1'b1;
      end
      if (a_start) a_slot_q <= take_slot;
      if (b_start) begin
        b_slot_q   <= issue_slot;
        b_s_elem_q <= cst.p - issue_chal;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ufifo_pop && ufifo_valid) upair_q <= ufifo_rdata;
  end

  cel_arith_mac #(
      .LANES(LANES)
  ) u_mac (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .a_start_i     (a_start),
      .a_cfg_i       (a_cfg),
      .a_red_i       (pass_red(take_const, a_cfg.reduce_z)),
      .a_busy_o      (a_busy),
      .a_done_o      (a_done),
      .a_elem_valid_i(a_elem_valid),
      .a_elem_i      (a_elem),
      .a_elem_hi_i   (a_elem_hi),
      .a_elem_take_o (a_elem_take),
      .a_row_index_o (a_row_index),
      .b_start_i     (b_start),
      .b_cfg_i       (b_cfg),
      .b_red_i       (pass_red(cst, 1'b0)),
      .b_busy_o      (b_busy),
      .b_done_o      (b_done),
      .b_dual_o      (b_dual),
      .b_elem_valid_i(b_elem_valid),
      .b_elem_i      (b_elem),
      .b_elem_take_o (b_elem_take),
      .s_elem_i      (b_s_elem_q),
      .id_ready_i    (id_ready),
      .id_row_i      (id_row_q),
      .row_req_o     (row_req_o),
      .row_addr_o    (row_addr_o),
      .row_s_o       (row_s_o),
      .row_valid_i   (row_valid_i),
      .row_i         (row_i),
      .a_wb_en_o     (a_wb_en),
      .a_wb_data_o   (a_wb_data),
      .b_wb_en_o     (b_wb_en),
      .b_wb_data_o   (b_wb_data)
  );

  // ---------------------------------------------------------------------------
  // X_G COPY
  // ---------------------------------------------------------------------------
  // The x_G elements that pass A takes from v reach zvec a cycle later from registers, so the
  // pick of v stays off the zvec flops. zvec is read there only once the pass has ended.
  logic copy_valid_q, copy_hi_q, copy_slot_q;
  logic [N_W-1:0] copy_index_q;
  elem_t copy_elem_q, copy_elem_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
      copy_hi_q <= 1'b0;
      copy_slot_q <= 1'b0;
      copy_index_q <= '0;
    end else begin
      copy_valid_q <= a_elem_take && a_from_v_q;
      if (a_elem_take) begin
        copy_hi_q <= a_hi_take;
        copy_slot_q <= a_slot_q[0];
        copy_index_q <= n_minus_m + a_row_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_elem_take) begin
      copy_elem_q <= a_elem;
      copy_elem_hi_q <= a_elem_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // VECTOR REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < MAX_N; c++) begin
      // y from the parser, or the response sums
      if (y_in && (c >= 32'(y_in_pos)) && (c < 32'(y_in_pos) + 32'(y_i.count))) begin
        ybank_q[take_slot][c] <= y_i.elem[BEAT_INDEX_W'(c-32'(y_in_pos))];
      end
      for (int unsigned e = 0; e < 2; e++) begin
        if (out_valid && out_pair[e] && (c == 32'(out_index) + e)) begin
          if (out_dest == DEST_Y) ybank_q[issue_slot][c] <= out_result[e];
        end
        if (out_valid && out_pair[e] && (out_dest == DEST_ID_ROW) &&
            (c + 32'(k) == 32'(out_index) + e)) begin
          id_row_q[c] <= out_result[e];
        end
      end

      // W pass: the x_G part of x M, then the reduced x_G W columns
      if (copy_valid_q && (c == 32'(copy_index_q))) zvec_q[copy_slot_q][c] <= copy_elem_q;
      if (copy_valid_q && copy_hi_q && (c == 32'(copy_index_q) + 1)) begin
        zvec_q[copy_slot_q][c] <= copy_elem_hi_q;
      end
      if (a_wb_en[c]) zvec_q[a_slot_q[0]][c] <= a_wb_data[c];
      if (b_wb_en[c]) sbank_q[b_slot_q][c] <= b_wb_data[c];
    end
    // u' of a commit, and e or e' as it arrives, at most one beat a cycle
    for (int unsigned i = 0; i < ELEMS_PER_BEAT; i++) begin
      if (i < 32'(u_take)) ybank_q[u_slot][8'(32'(u_pos)+i)] <= u_in_elem[i];
      if (i < 32'(zin_take)) zvec_q[take_slot[0]][8'(32'(zin_index)+i)] <= zin_elem[i];
    end
    if (clear_vectors) begin
      for (int unsigned b = 0; b < SLOTS; b++) begin
        ybank_q[b] <= '0;
        sbank_q[b] <= '0;
      end
      id_row_q <= '0;
      zvec_q   <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT SLOTS
  // ---------------------------------------------------------------------------
  cel_arith_slots #(
      .PATHS(PATHS)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (kill),
      .n_i            (n),
      .n_minus_k_i    (n_minus_k),
      .claim_i        (claim),
      .op_i           (op),
      .claim_buffer_i (take_buffer),
      .free_o         (slot_free),
      .claim_ptr_o    (slot_claim_ptr),
      .fe_complete_i  (fe_complete),
      .fe_slot_i      (issue_slot),
      .mac_complete_i (b_done),
      .mac_slot_i     (b_slot_q),
      .done_o         (slots_done),
      .idle_o         (slots_idle),
      .settled_o      (slots_settled),
      .ybank_i        (ybank_q),
      .sbank_i        (sbank_q),
      .s_valid_o      (s_valid_o),
      .s_ready_i      (s_ready_i),
      .s_o            (s_o),
      .y_valid_o      (y_valid_o),
      .y_ready_i      (y_ready_i),
      .y_o            (y_o),
      .s_keygen_o     (s_keygen_o),
      .v_show_o       (v_show_o),
      .v_show_buffer_o(v_show_buffer_o),
      .buffer_error_o (buffer_error)
  );

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  logic sec_q, fault_q;
  logic bad_op;

  assign bad_op = cmd_valid_i && cmd_ready_o && !op_built;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q   <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      sec_q <= elem_sec || ch1_single;
      fault_q <= elem_ded || ch1_double || bad_op || round_error || path_error || buffer_error ||
          source_error || pick_error;
    end
  end

  assign done_o = slots_done || fe_done;
  assign sweep_done_o = sweep_done;
  assign sec_o = sec_q;
  assign fault_o = fault_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(ArithBuiltOp, (cmd_valid_i && cmd_ready_o) |-> op_built)
  `CEL_ASSERT(ArithNoCmdBeforeSweep, cmd_ready_o |-> sweep_done)
  `CEL_ASSERT(ArithSetSettled, (cmd_valid_i && cmd_ready_o) |-> (cfg_q == cfg_i))
  `CEL_ASSERT(ArithVWrittenLagA, ep_start |=> !a_start [* 4])
  `CEL_ASSERT(ArithVWrittenLagB,
              (ep_start && (cfg_q.desc.variant == VARIANT_RSDP) && !issue_busy) |=> !b_start [* 4])
  `CEL_ASSERT_DIS(ArithUFifoSpace, ufifo_push |-> ufifo_ready, kill)
  `CEL_ASSERT_DIS(ArithOneDone, !(slots_done && fe_done), kill)
  `CEL_ASSERT(ArithPassHot,
              a_busy |-> (a_hot_q == ((a_row_index < N_W'(MAX_N)) ? MAX_N'(1) << a_row_index : '0)))
  `CEL_ASSERT(
      ArithPassZHot,
      a_busy |-> (a_zhot_q == ((32'(n_minus_m) + 32'(a_row_index) < MAX_N) ? MAX_N'(1) << (n_minus_m + a_row_index) : '0)))
  `CEL_ASSERT_DIS(ArithPassPick,
                  (a_busy && a_elem_valid) |-> (a_elem == (a_from_v_q ? pick(
                  (op == AR_VERIFY_ZERO) && (PATHS == 1) ? v_i : v_buf_i[take_buffer],
                  32'(a_row_index)) : pick(zvec_q[a_slot_q[0]], 32'(n_minus_m) + 32'(a_row_index)
                  ))), kill)
  `CEL_ASSERT(ArithCopyInPass, copy_valid_q |-> a_busy && (copy_index_q >= n_minus_m))
  `CEL_ASSERT(ArithCopyAlone, copy_valid_q |-> (zin_take == '0) && !clear_vectors)
  `CEL_ASSERT_DIS(ArithZvecOwner, ((a_wb_en != '0) || a_elem_take) |-> (a_slot_q == take_slot),
                  kill)
  `CEL_ASSERT_DIS(ArithUPairFirst, upair_valid_q |-> upair_q[ELEM_W], kill)
  `CEL_ASSERT_DIS(
      ArithYBeatFits,
      y_in |-> ((y_in_pos + N_W'(y_i.count) <= n) && (y_i.last == (y_in_pos + N_W'(y_i.count) == n))),
      kill)
  `CEL_ASSERT_DIS(ArithZvecWrite, (zin_take != '0) |-> (32'(zin_index) + 32'(zin_take) <= 32'(n)),
                  kill)
endmodule
