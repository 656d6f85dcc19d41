// Matrix bank, e' store, e and v buffers, all SECDED protected.
module cel_mat
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              abort_i,
    input  set_cfg_t                                          cfg_i,
    input  logic      [  SET_W-1:0]                           cfg_set_i,
    // commands from cel_seq
    input  logic                                              cmd_valid_i,
    output logic                                              cmd_ready_o,
    input  mat_cmd_t                                          cmd_i,
    output logic                                              done_o,
    output logic                                              tag_hit_o,
    // element inputs
    input  logic                                              fp_valid_i,
    output logic                                              fp_ready_o,
    input  es_beat_t                                          fp_i,
    input  logic                                              fz_valid_i,
    output logic                                              fz_ready_o,
    input  es_beat_t                                          fz_i,
    input  logic                                              s_valid_i,
    output logic                                              s_ready_o,
    input  es_beat_t                                          s_i,
    input  logic                                              v_valid_i,
    output logic                                              v_ready_o,
    input  es_beat_t                                          v_i,
    // row reads for cel_arith, three cycles from request to data
    input  logic                                              row_req_i,
    input  logic      [        1:0][                     8:0] row_addr_i,
    input  logic                                              row_s_i,
    output logic                                              row_valid_o,
    output elem_t     [        1:0][LANES*COLS_PER_GROUP-1:0] row_o,
    // v buffer selected by the last MAT_LOAD_V
    output elem_t     [  MAX_N-1:0]                           v_o,
    output logic                                              v_loaded_o,
    // e-bar from cel_arith during AR_KEYGEN_SYN
    input  logic                                              e_we_i,
    input  e_write_t                                          e_write_i,
    // e' vectors of cel_arith: stored with v = e - e' into a v buffer
    input  logic                                              ep_start_i,
    input  ep_start_t                                         ep_start_cfg_i,
    input  logic                                              ep_wr_valid_i,
    input  es_beat_t                                          ep_wr_i,
    output logic                                              ep_rd_valid_o,
    input  logic                                              ep_rd_ready_i,
    output es_beat_t                                          ep_rd_o,
    output logic      [    N_W-1:0]                           v_written_o,
    // v_o follows the result vector that cel_arith last started to send
    input  logic                                              v_show_i,
    input  logic      [ VBUF_W-1:0]                           v_show_buffer_i,
    output elem_t     [2*PATHS-1:0][               MAX_N-1:0] v_buf_o,
    output logic                                              sweep_done_o,
    output logic                                              fault_o,
    output logic                                              sec_o
);
  `include "cel_assert.svh"

  localparam int unsigned DEPTH = bank_depth(LANES);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_INDEX_W = $clog2(ELEMS_PER_BEAT);
  localparam int unsigned VBUFS = 2 * PATHS;  // double-buffered per path
  localparam int unsigned VSEL_W = $clog2(VBUFS);

  typedef enum logic [2:0] {
    MatIdle,
    MatReply,
    MatWrite,
    MatWriteEnd,
    MatLoadV,
    MatClear
  } mat_state_e;

  mat_state_e state_q, state_d;
  logic idle_q;  // state_q == MatIdle
  logic take_on_q;  // MatWrite after its first cycle
  logic write_start_q;  // first MatWrite cycle
  logic kill_q;  // abort_i one cycle late
  logic kill;
  logic cmd_take;
  logic cmd_held_q;  // a command was taken in the previous cycle
  mat_cmd_t cmd_q;
  logic cmd_fire;
  logic est_sweep_busy;
  logic est_sec, est_fault;
  logic op_built;
  logic bad_op_q;
  logic rsdpg;

  // ---------------------------------------------------------------------------
  // PARAMETER SET
  // ---------------------------------------------------------------------------
  // The set changes only between jobs and must be on cfg_i a cycle before the job's first
  // command, so it is registered here and no port reaches the row or address logic.
  set_cfg_t cfg_q;
  logic [SET_W-1:0] set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      set_q <= '0;
    end else begin
      cfg_q <= cfg_i;
      set_q <= cfg_set_i;
    end
  end

  // ---------------------------------------------------------------------------
  // SWEEP
  // ---------------------------------------------------------------------------
  logic [ADDR_W:0] sweep_q;
  logic sweep_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      sweep_done_q <= 1'b0;
    end else if (!sweep_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == (ADDR_W + 1)'(DEPTH - 1)) sweep_done_q <= 1'b1;
    end
  end

  // The abort is registered at the port and everything inside runs a cycle behind it. Only
  // the ready and done outputs and the command take see abort_i itself, so no work is taken or
  // reported in the abort cycle, and the port reaches no data register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) kill_q <= 1'b0;
    else kill_q <= abort_i;
  end

  assign kill = kill_q;
  assign rsdpg = (cfg_q.desc.variant == VARIANT_RSDPG);

  // A command runs in the cycle after it is taken, from a register that loads every cycle, so
  // the command port only reaches flops. The hold buffers that layout puts on these short
  // paths then stay off the decode.
  assign cmd_ready_o = sweep_done_q && idle_q && !cmd_held_q && !est_sweep_busy && !kill &&
      !abort_i;
  assign cmd_take = cmd_valid_i && cmd_ready_o;
  assign cmd_fire = cmd_held_q && !kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_held_q <= 1'b0;
    else cmd_held_q <= cmd_take;
  end

  always_ff @(posedge clk_i) begin
    cmd_q <= cmd_i;
  end

  assign op_built = cmd_q.op inside {MAT_TAG_CHECK, MAT_EXPAND_V, MAT_EXPAND_W, MAT_TAG_SET,
                                     MAT_TAG_CLEAR, MAT_LOAD_S, MAT_LOAD_V, MAT_CLEAR};

  // ---------------------------------------------------------------------------
  // ELEMENT INPUTS
  // ---------------------------------------------------------------------------
  logic [2:0][EPB_W-1:0] avail;
  elem_t [2:0][ELEMS_PER_BEAT-1:0] elems;
  logic [2:0][EPB_W-1:0] take;
  logic [2:0] in_valid, in_ready;
  es_beat_t [2:0] in_beat;
  logic [2:0] src_on;  // one-hot source of the running write command
  logic [2:0] port_valid_q;
  es_beat_t [2:0] port_beat_q;
  logic [2:0] port_open;
  logic [2:0] port_in_valid;
  es_beat_t [2:0] port_in_beat;

  // ELEMENT PORTS
  // Each beat is registered at its port and passed on to its element buffer from there. The
  // buffer's room depends on its held count alone, so the port opens from flops and its data
  // register loads whenever it is open. Only the running command's source opens, so the other
  // buffers stay empty and the row writer ORs the three instead of selecting one by the source.
  assign port_in_valid = {s_valid_i, fz_valid_i, fp_valid_i};
  assign port_in_beat = {s_i, fz_i, fp_i};
  assign port_open = src_on & (~port_valid_q | in_ready);
  assign fp_ready_o = port_open[SrcP] || abort_i;
  assign fz_ready_o = port_open[SrcZ] || abort_i;
  assign s_ready_o = port_open[SrcS] || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) port_valid_q <= '0;
    else if (kill) port_valid_q <= '0;
    else port_valid_q <= (port_in_valid & port_open) | (port_valid_q & ~(in_ready & src_on));
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 3; i++) begin
      if (port_open[i]) port_beat_q[i] <= port_in_beat[i];
    end
  end

  assign in_valid = port_valid_q & src_on;
  assign in_beat  = port_beat_q;

  for (genvar i = 0; i < 3; i++) begin : g_in
    cel_arith_elem_in u_in (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (kill),
        .in_valid_i(in_valid[i]),
        .in_ready_o(in_ready[i]),
        .in_i      (in_beat[i]),
        .avail_o   (avail[i]),
        .elem_o    (elems[i]),
        .take_i    (take[i])
    );
  end

  // ---------------------------------------------------------------------------
  // ROW WRITER
  // ---------------------------------------------------------------------------
  logic last_row_end;
  logic wr_valid;
  logic wr_half;
  logic [LANE_W:0] wr_lane;
  logic [ADDR_W-1:0] wr_addr;
  logic [BANK_WORD_W-1:0] wr_word;
  logic [ADDR_W-1:0] s_base;  // first word of the s row

  cel_mat_rowwr #(
      .LANES(LANES)
  ) u_rowwr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .cfg_i         (cfg_q),
      .rsdpg_i       (rsdpg),
      .cmd_fire_i    (cmd_fire),
      .cmd_op_i      (cmd_q.op),
      .write_start_i (write_start_q),
      .take_on_i     (take_on_q),
      .write_end_i   (state_d == MatWriteEnd),
      .last_row_end_o(last_row_end),
      .avail_i       (avail),
      .elems_i       (elems),
      .take_o        (take),
      .src_on_o      (src_on),
      .wr_valid_o    (wr_valid),
      .wr_half_o     (wr_half),
      .wr_lane_o     (wr_lane),
      .wr_addr_o     (wr_addr),
      .wr_word_o     (wr_word),
      .s_base_o      (s_base),
      .read_s_i      (row_req_i && row_s_i)
  );

  // ---------------------------------------------------------------------------
  // BANK
  // ---------------------------------------------------------------------------
  logic [1:0][ADDR_W-1:0] rd_addr;
  logic [2:0] rd_valid_q;  // request stage, macro output, decoder input
  logic [1:0][LANES-1:0] bank_req_q, bank_we_q;
  logic [1:0][LANES-1:0][ADDR_W-1:0] bank_addr_q;
  logic [BANK_WORD_W-1:0] bank_wdata_q;
  logic [1:0][LANES-1:0][BANK_WORD_W-1:0] rdata, rdata_q;
  logic [1:0][LANES-1:0] single, double;
  logic sec_q, ded_q;

  // Every macro input comes from a register, and each lane has its own copy of the address and
  // controls, which the placer keeps near the lane's macros. Writes pass the same stage as
  // reads, so the two stay in order.
  always_ff @(posedge clk_i) begin
    bank_wdata_q <= !sweep_done_q ? '0 : wr_word;
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign rd_addr[h] = row_s_i ? s_base + ADDR_W'(row_addr_i[h]) : ADDR_W'(row_addr_i[h]);
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic write;
      assign write = !sweep_done_q ||
          (wr_valid && (wr_half == 1'(h)) && (wr_lane == (LANE_W + 1)'(l)));

      // REQUEST STAGE
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_req_q[h][l]  <= 1'b0;
          bank_we_q[h][l]   <= 1'b0;
          bank_addr_q[h][l] <= '0;
        end else begin
          bank_req_q[h][l]  <= write || row_req_i;
          bank_we_q[h][l]   <= write;
          bank_addr_q[h][l] <= !sweep_done_q ? ADDR_W'(sweep_q) : write ? wr_addr : rd_addr[h];
        end
      end

      cel_ram_1p #(
          .WIDTH(BANK_WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (bank_req_q[h][l]),
          .we_i   (bank_we_q[h][l]),
          .addr_i (bank_addr_q[h][l]),
          .wdata_i(bank_wdata_q),
          .rdata_o(rdata[h][l])
      );

      cel_secded_dec #(
          .DATA_W(BANK_DATA_W)
      ) u_dec (
          .data_i  (rdata_q[h][l][BANK_DATA_W-1:0]),
          .check_i (rdata_q[h][l][BANK_WORD_W-1:BANK_DATA_W]),
          .data_o  (row_o[h][l*COLS_PER_GROUP+:COLS_PER_GROUP]),
          .single_o(single[h][l]),
          .double_o(double[h][l])
      );
    end
  end

  // macro output registered ahead of the decoder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      sec_q <= 1'b0;
      ded_q <= 1'b0;
      bad_op_q <= 1'b0;
    end else begin
      bad_op_q <= cmd_fire && !op_built;
      rd_valid_q <= {rd_valid_q[1:0], row_req_i && sweep_done_q};
      sec_q <= (rd_valid_q[2] && (single != '0)) || est_sec;
      ded_q <= (rd_valid_q[2] && (double != '0)) || est_fault;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q[1]) rdata_q <= rdata;
  end

  assign row_valid_o = rd_valid_q[2];
  assign sec_o = sec_q;
  assign fault_o = ded_q || bad_op_q;

  // ---------------------------------------------------------------------------
  // E FLOPS
  // ---------------------------------------------------------------------------
  elem_t [MAX_N-1:0] e_q;
  logic e_we_q;
  e_write_t e_write_q;

  // the write is registered at the port ahead of its index decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) e_we_q <= 1'b0;
    else e_we_q <= e_we_i;
  end

  always_ff @(posedge clk_i) begin
    e_write_q <= e_write_i;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 2; i++) begin
      if (e_we_q && e_write_q.valid[i]) e_q[8'(32'(e_write_q.index)+i)] <= e_write_q.elem[i];
    end
    if (!sweep_done_q || (cmd_fire && (cmd_q.op == MAT_CLEAR))) e_q <= '0;
  end

  // ---------------------------------------------------------------------------
  // E' STORE AND V = E - E'
  // ---------------------------------------------------------------------------
  logic ep_clear;
  logic [VSEL_W-1:0] ep_start_buffer;
  logic [VSEL_W-1:0] ep_buffer_q;
  logic [N_W-1:0] ep_pos_q;
  logic [N_W-1:0] v_written_q;
  logic ep_beat;
  logic [EPB_W-1:0] ep_beat_count;
  elem_t [EST_ELEMS-1:0] ep_beat_elem;
  logic ep_v_valid_q;
  logic [EPB_W-1:0] ep_v_count_q;
  logic [N_W-1:0] ep_v_pos_q;
  elem_t [EST_ELEMS-1:0] ep_v_minuend_q, ep_v_subtrahend_q;
  elem_t [EST_ELEMS-1:0] ep_v_elem;
  logic [N_W-1:0] e_offset;
  logic [N_W-1:0] e_index_q;  // e_offset + ep_pos_q

  // E' PORT
  // The start and the write beats are registered at the port, and the store and the v
  // difference work from these registers only.
  logic ep_start_q;
  ep_start_t ep_start_cfg_q;
  logic ep_wr_valid_q;
  es_beat_t ep_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ep_start_q <= 1'b0;
      ep_wr_valid_q <= 1'b0;
    end else begin
      ep_start_q <= ep_start_i;
      ep_wr_valid_q <= ep_wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ep_start_cfg_q <= ep_start_cfg_i;
    ep_wr_q <= ep_wr_i;
  end

  assign ep_clear = cmd_fire && (cmd_q.op == MAT_CLEAR);

  // With two paths the v of an e' vector goes to buffer round[1:0] of its start, a round whose
  // parity the store checks. With one path the start names the result slot's buffer.
  if (PATHS > 1) begin : g_ep_buffer_round
    assign ep_start_buffer = ep_start_cfg_q.round[VSEL_W-1:0];
  end else begin : g_ep_buffer_slot
    assign ep_start_buffer = ep_start_cfg_q.buffer;
  end

  assign e_offset = rsdpg ? cfg_q.n_minus_m : '0;

  cel_mat_estore u_estore (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .count_i       (cfg_q.v_count),
      .clear_i       (ep_clear),
      .sweep_busy_o  (est_sweep_busy),
      .start_i       (ep_start_q),
      .start_read_i  (ep_start_cfg_q.read),
      .round_i       (ep_start_cfg_q.round),
      .round_parity_i(ep_start_cfg_q.round_parity),
      .wr_valid_i    (ep_wr_valid_q),
      .wr_count_i    (ep_wr_q.count),
      .wr_elem_i     (ep_wr_q.elem),
      .rd_valid_o    (ep_rd_valid_o),
      .rd_ready_i    (ep_rd_ready_i),
      .rd_o          (ep_rd_o),
      .busy_o        (),
      .sec_o         (est_sec),
      .fault_o       (est_fault)
  );

  // e' elements entering or leaving the store, in vector order
  assign ep_beat = ep_wr_valid_q || (ep_rd_valid_o && ep_rd_ready_i);
  assign ep_beat_count = ep_wr_valid_q ? ep_wr_q.count : ep_rd_o.count;
  assign ep_beat_elem = ep_wr_valid_q ? ep_wr_q.elem : ep_rd_o.elem;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ep_buffer_q  <= '0;
      ep_pos_q     <= '0;
      e_index_q    <= '0;
      v_written_q  <= '0;
      ep_v_valid_q <= 1'b0;
    end else begin
      ep_v_valid_q <= ep_beat && !kill;
      if (ep_start_q) begin
        ep_buffer_q <= ep_start_buffer;
        ep_pos_q    <= '0;
        e_index_q   <= e_offset;
        v_written_q <= '0;
      end else begin
        if (ep_beat) begin
          ep_pos_q  <= ep_pos_q + N_W'(ep_beat_count);
          e_index_q <= e_index_q + N_W'(ep_beat_count);
        end
        if (ep_v_valid_q) v_written_q <= v_written_q + N_W'(ep_v_count_q);
      end
      if (kill) begin
        ep_pos_q <= '0;
        e_index_q <= e_offset;
        v_written_q <= '0;
      end
    end
  end

  // Operands are registered in every cycle and ep_v_valid_q says which hold a beat, so the
  // read ready of cel_arith reaches no data enable. Then v = e - e' mod z into the buffer.
  always_ff @(posedge clk_i) begin
    ep_v_count_q <= ep_beat_count;
    ep_v_pos_q   <= ep_pos_q;
    for (int unsigned i = 0; i < EST_ELEMS; i++) begin
      ep_v_minuend_q[i] <= pick_e(32'(e_index_q) + i);
      ep_v_subtrahend_q[i] <= ep_beat_elem[i];
    end
  end

  function automatic elem_t pick_e(input int unsigned index);
    return (index < MAX_N) ? e_q[index[7:0]] : '0;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < EST_ELEMS; i++) begin
      logic [ELEM_W:0] diff;
      diff = {1'b0, ep_v_minuend_q[i]} - {1'b0, ep_v_subtrahend_q[i]};
      ep_v_elem[i] = diff[ELEM_W] ? ELEM_W'(diff) + cfg_q.desc.z : ELEM_W'(diff);
    end
  end

  assign v_written_o = v_written_q;

  // ---------------------------------------------------------------------------
  // TAG AND V BUFFERS
  // ---------------------------------------------------------------------------
  logic tag_valid_q;
  logic [DIGEST_W-1:0] tag_seed_q;
  logic [SET_W-1:0] tag_set_q;
  logic [GEN_W-1:0] tag_gen_q;
  logic tag_hit_q;
  elem_t [VBUFS-1:0][MAX_N-1:0] vbuf_q;
  logic [VSEL_W-1:0] v_sel_q;
  logic [VSEL_W-1:0] v_buffer_q;
  logic [N_W-1:0] v_pos_q;  // elements written from the port
  logic v_open_q;  // MatLoadV and the last beat not yet taken
  logic v_take;
  logic v_port_valid_q;
  logic v_port_end_q;  // the last beat was taken, the port stays closed
  logic v_port_end_d;
  elem_t [ELEMS_PER_BEAT-1:0] v_port_elem_q;
  logic [EPB_W-1:0] v_port_count_q;
  logic v_port_last_q;
  logic v_last;
  logic v_loaded_q;

  // V PORT
  // A v beat is registered at the port and written to its buffer in the next cycle at the
  // position that the written beats have reached. The port opens from a flop, its data
  // registers load whenever it is open, and the beat's last flag closes it at once, a cycle
  // before the state leaves MatLoadV.
  assign v_ready_o = v_open_q || abort_i;
  assign v_take = v_open_q && v_valid_i;
  assign v_last = (state_q == MatLoadV) && v_port_valid_q && v_port_last_q;

  always_comb begin
    v_port_end_d = v_port_end_q || (v_take && v_i.last);
    if (kill || cmd_fire) v_port_end_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_open_q <= 1'b0;
      v_port_valid_q <= 1'b0;
      v_port_end_q <= 1'b0;
    end else begin
      v_open_q <= (state_d == MatLoadV) && !v_port_end_d;
      v_port_valid_q <= v_take && !kill;
      v_port_end_q <= v_port_end_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v_open_q) begin
      v_port_elem_q  <= v_i.elem;
      v_port_count_q <= v_i.count;
      v_port_last_q  <= v_i.last;
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MatIdle: begin
        if (cmd_fire && op_built) begin
          unique case (cmd_q.op)
            MAT_EXPAND_V, MAT_EXPAND_W, MAT_LOAD_S: state_d = MatWrite;
            MAT_LOAD_V: state_d = MatLoadV;
            MAT_CLEAR: state_d = MatClear;
            default: state_d = MatReply;
          endcase
        end
      end
      MatReply: state_d = MatIdle;
      MatWrite: if (last_row_end) state_d = MatWriteEnd;
      MatWriteEnd: state_d = MatIdle;
      MatLoadV: if (v_last) state_d = MatIdle;
      MatClear: if (!est_sweep_busy) state_d = MatReply;
      default: state_d = MatIdle;
    endcase
    if (kill) state_d = MatIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MatIdle;
      idle_q <= 1'b1;
      take_on_q <= 1'b0;
      write_start_q <= 1'b0;
      tag_valid_q <= 1'b0;
      tag_seed_q <= '0;
      tag_set_q <= '0;
      tag_gen_q <= '0;
      tag_hit_q <= 1'b0;
      v_sel_q <= '0;
      v_buffer_q <= '0;
      v_pos_q <= '0;
      v_loaded_q <= 1'b0;
    end else begin
      state_q <= state_d;
      idle_q <= (state_d == MatIdle);
      take_on_q <= (state_q == MatWrite) && (state_d == MatWrite);
      write_start_q <= (state_q != MatWrite) && (state_d == MatWrite);
      v_loaded_q <= 1'b0;
      if (cmd_fire) begin
        v_buffer_q <= cmd_q.buffer[VSEL_W-1:0];
        v_pos_q <= '0;
        unique case (cmd_q.op)
          MAT_TAG_CHECK: begin
            tag_hit_q <= tag_valid_q && (tag_seed_q == cmd_q.seed_pk) &&
                (tag_set_q == set_q) && (tag_gen_q == cfg_q.gen);
          end
          MAT_TAG_SET: begin
            tag_valid_q <= 1'b1;
            tag_seed_q  <= cmd_q.seed_pk;
            tag_set_q   <= set_q;
            tag_gen_q   <= cfg_q.gen;
          end
          MAT_TAG_CLEAR, MAT_EXPAND_V, MAT_EXPAND_W: tag_valid_q <= 1'b0;
          default: ;
        endcase
      end
      if (v_port_valid_q && !kill) v_pos_q <= v_pos_q + N_W'(v_port_count_q);
      if (v_last && !kill) begin
        v_sel_q <= v_buffer_q;
        v_loaded_q <= 1'b1;
      end else if (v_show_i) begin
        v_sel_q <= v_show_buffer_i[VSEL_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < MAX_N; c++) begin
      if (v_port_valid_q && (c >= 32'(v_pos_q)) && (c < 32'(v_pos_q) + 32'(v_port_count_q))) begin
        vbuf_q[v_buffer_q][c] <= v_port_elem_q[BEAT_INDEX_W'(c-32'(v_pos_q))];
      end
    end
    for (int unsigned i = 0; i < EST_ELEMS; i++) begin
      if (ep_v_valid_q && (i < 32'(ep_v_count_q))) begin
        vbuf_q[ep_buffer_q][8'(32'(ep_v_pos_q)+i)] <= ep_v_elem[i];
      end
    end
    if (!sweep_done_q || (cmd_fire && (cmd_q.op == MAT_CLEAR))) begin
      for (int unsigned b = 0; b < VBUFS; b++) vbuf_q[b] <= '0;
    end
  end

  assign v_o = vbuf_q[v_sel_q];
  assign v_buf_o = vbuf_q;
  assign v_loaded_o = v_loaded_q;
  assign tag_hit_o = tag_hit_q;
  assign done_o = ((state_q == MatReply) || (state_q == MatWriteEnd) || v_loaded_q) && !kill &&
      !abort_i;
  assign sweep_done_o = sweep_done_q;

  // With one path the upper buffer bit is zero (the BufferInRange assertions).
  if (VSEL_W < VBUF_W) begin : g_buffer_upper
    logic unused_buffer_upper;
    assign unused_buffer_upper = ^{cmd_q.buffer[VBUF_W-1:VSEL_W], v_show_buffer_i[VBUF_W-1:VSEL_W]};
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(MatBuiltOp, cmd_fire |-> op_built)
  `CEL_ASSERT(MatSetSettled, cmd_fire |-> (cfg_q == cfg_i) && (set_q == cfg_set_i))
  `CEL_ASSERT(MatIdleFlag, idle_q == (state_q == MatIdle))
  `CEL_ASSERT(
      MatWriteFlags,
      ((state_q == MatWrite) == (take_on_q || write_start_q)) && !(take_on_q && write_start_q))
  `CEL_ASSERT(MatOneSourceFull, $onehot0({avail[2] != '0, avail[1] != '0, avail[0] != '0}))
  `CEL_ASSERT(MatOneEpSource, !(ep_wr_valid_q && ep_rd_valid_o && ep_rd_ready_i))
  `CEL_ASSERT(MatNoEpDuringClear, (ep_start_q || ep_wr_valid_q) |-> (state_q != MatClear))
  `CEL_ASSERT_DIS(MatEIndex, ep_beat |-> (e_index_q == e_offset + ep_pos_q), kill)
  `CEL_ASSERT(MatEBelowZ, (e_we_i && e_write_i.valid[0]) |-> (e_write_i.elem[0] < cfg_q.desc.z))
  `CEL_ASSERT_DIS(
      MatEpLast,
      ep_wr_valid_q |-> (ep_wr_q.last == (ep_pos_q + N_W'(ep_wr_q.count) == cfg_q.v_count)), kill)
  `CEL_ASSERT_DIS(MatEpBelowZ, ep_wr_valid_q |-> (ep_wr_q.elem[0] < cfg_q.desc.z), kill)
  `CEL_ASSERT(MatNoReadDuringWrite, !(row_req_i && wr_valid))
  `CEL_ASSERT(MatNoReadBeforeSweep, row_req_i |-> sweep_done_q)
  `CEL_ASSERT(MatReadInBank, row_req_i |-> (32'(rd_addr[0]) < DEPTH) && (32'(rd_addr[1]) < DEPTH))
  `CEL_ASSERT(MatOneBankOp, !(bank_we_q != '0 && rd_valid_q[0]))
  `CEL_ASSERT_DIS(
      MatVBeatFits,
      v_port_valid_q |-> ((v_pos_q + N_W'(v_port_count_q) <= cfg_q.v_count) && (v_port_last_q == (v_pos_q + N_W'(v_port_count_q) == cfg_q.v_count))),
      kill)
  `CEL_ASSERT_DIS(MatVPortInLoad, v_port_valid_q |-> (state_q == MatLoadV), kill)
  `CEL_ASSERT_DIS(MatVClosedAtLast, v_last |-> v_port_end_q && !v_take, kill)
  `CEL_ASSERT(MatVOpenFlag, v_open_q == ((state_q == MatLoadV) && !v_port_end_q))
  `CEL_ASSERT(MatPortOnlyRunning, (port_valid_q & ~src_on) == '0)
  `CEL_ASSERT(MatLoadBufferInRange,
              (cmd_fire && (cmd_q.op == MAT_LOAD_V)) |-> (32'(cmd_q.buffer) < VBUFS))
  `CEL_ASSERT(MatShowBufferInRange, v_show_i |-> (32'(v_show_buffer_i) < VBUFS))
  if (PATHS > 1) begin : g_ep_buffer_check
    `CEL_ASSERT(MatEpBufferRound, ep_start_q |-> (ep_start_cfg_q.buffer == ep_start_cfg_q.round[0]))
  end
endmodule
