// Row writer of the matrix bank: 16 columns of one row into one lane and half per word.
module cel_mat_rowwr
  import cel_pkg::*;
  import cel_arith_pkg::*;
#(
    parameter  int unsigned LANES  = LANES_DEFAULT,
    localparam int unsigned DEPTH  = bank_depth(LANES),
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           kill_i,
    input  set_cfg_t                                       cfg_i,
    input  logic                                           rsdpg_i,
    // command and write state of cel_mat
    input  logic                                           cmd_fire_i,
    input  mat_op_e                                        cmd_op_i,
    input  logic                                           write_start_i,
    input  logic                                           take_on_i,
    input  logic                                           write_end_i,
    output logic                                           last_row_end_o,
    // element buffers
    input  logic     [            2:0][         EPB_W-1:0] avail_i,
    input  elem_t    [            2:0][ELEMS_PER_BEAT-1:0] elems_i,
    output logic     [            2:0][         EPB_W-1:0] take_o,
    output logic     [            2:0]                     src_on_o,
    // bank write, one lane and half per word
    output logic                                           wr_valid_o,
    output logic                                           wr_half_o,
    output logic     [       LANE_W:0]                     wr_lane_o,
    output logic     [     ADDR_W-1:0]                     wr_addr_o,
    output logic     [BANK_WORD_W-1:0]                     wr_word_o,
    output logic     [     ADDR_W-1:0]                     s_base_o,
    input  logic                                           read_s_i
);
  `include "cel_assert.svh"

  localparam int unsigned HALF_COLS = LANES * COLS_PER_GROUP;
  localparam int unsigned HALF_SHIFT = $clog2(HALF_COLS);

  mat_src_e src_q;
  logic [2:0] src_on_q;  // one-hot source of the running write command
  logic [ADDR_W-1:0] s_base_q;  // first word of the s row

  // the writer reads the shape fields alone
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  logic [N_W-1:0] rows_q, cols_q;
  logic [2:0] chunks_q;
  logic dual_q;
  logic home_half_q;
  logic [N_W-1:0] row_q;
  logic [N_W-1:0] left_q;  // columns left in the row
  logic [COL_W:0] pos_q;
  logic [COL_W:0] room_q;  // columns the next beat may fill
  logic [LANE_W:0] lane_q;
  logic half_q;
  logic [2:0] chunk_q;
  logic [ADDR_W-1:0] row_base_q;
  elem_t [COLS_PER_GROUP-1:0] word_q, word_d;
  logic wr_valid_q;
  logic wr_half_q;
  logic [LANE_W:0] wr_lane_q;
  logic [ADDR_W-1:0] wr_addr_q;
  elem_t [COLS_PER_GROUP-1:0] wr_word_q;
  logic [BANK_CHECK_W-1:0] wr_check;
  logic [EPB_W-1:0] src_avail;
  elem_t [ELEMS_PER_BEAT-1:0] src_elem;
  logic [EPB_W-1:0] wr_take;
  logic flush, row_end;
  logic [N_W-1:0] n_minus_k;
  logic [2:0] chunks_v, chunks_w;
  logic [ADDR_W-1:0] s_base;
  logic [N_W-1:0] cmd_cols;
  logic [N_W-1:0] left_after;

  assign n_minus_k = cfg_i.n_minus_k;
  assign chunks_v = rsdpg_i ? 3'((32'(n_minus_k) + HALF_COLS - 1) >> HALF_SHIFT) :
      3'((32'(n_minus_k) + 2 * HALF_COLS - 1) >> (HALF_SHIFT + 1));
  assign chunks_w = 3'((32'(cfg_i.n_minus_m) + HALF_COLS - 1) >> HALF_SHIFT);
  assign s_base = ADDR_W'(cfg_i.desc.k * chunks_v);

  // W rows in pairs: row r in lanes 0 to 7 and row r + 1 in lanes 8 to 15 of one word address
  logic pair_q;
  logic pair_open;  // the row ending now is the lower row of a pair
  assign pair_open = pair_q && !row_q[0];

  always_comb begin
    src_avail = '0;
    src_elem  = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      src_avail = src_avail | avail_i[i];
      for (int unsigned j = 0; j < ELEMS_PER_BEAT; j++) begin
        if (j < 32'(avail_i[i])) src_elem[j] = src_elem[j] | elems_i[i][j];
      end
    end
  end

  function automatic logic [COL_W:0] beat_room(input logic [COL_W:0] pos,
                                               input logic [N_W-1:0] left);
    logic [N_W-1:0] word_room;
    word_room = N_W'(COLS_PER_GROUP) - N_W'(pos);
    return (COL_W + 1)'((left < word_room) ? left : word_room);
  endfunction

  // The room of a beat is kept in a register, so the write decode starts from flops.
  assign cmd_cols   = (cmd_op_i == MAT_EXPAND_W) ? cfg_i.n_minus_m : n_minus_k;
  assign left_after = left_q - N_W'(wr_take);

  // The first MatWrite cycle takes nothing, because the source is switched on only at the
  // command and no beat can have arrived. That cycle loads the row base from registers.
  always_comb begin
    wr_take = !take_on_i ? '0 : ((COL_W + 1)'(src_avail) < room_q) ? src_avail : EPB_W'(room_q);
    for (int unsigned i = 0; i < 3; i++) take_o[i] = src_on_q[i] ? wr_take : '0;
    word_d = word_q;
    for (int unsigned c = 0; c < COLS_PER_GROUP; c++) begin
      for (int unsigned i = 0; i < ELEMS_PER_BEAT; i++) begin
        if ((i < 32'(wr_take)) && (c == 32'(pos_q) + i)) word_d[c] = src_elem[i];
      end
    end
    row_end = (wr_take != '0) && (N_W'(wr_take) == left_q);
    flush   = (wr_take != '0) && ((COL_W + 1)'(wr_take) == room_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
      cols_q <= '0;
      chunks_q <= '0;
      dual_q <= 1'b0;
      home_half_q <= 1'b0;
      src_q <= SrcP;
      src_on_q <= '0;
      row_q <= '0;
      pair_q <= 1'b0;
      left_q <= '0;
      pos_q <= '0;
      room_q <= '0;
      lane_q <= '0;
      half_q <= 1'b0;
      chunk_q <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= flush && !kill_i;
      if (write_end_i) src_on_q <= '0;
      if (cmd_fire_i) begin
        unique case (cmd_op_i)
          MAT_EXPAND_V: src_on_q <= 3'b001 << SrcP;
          MAT_EXPAND_W: src_on_q <= 3'b001 << SrcZ;
          MAT_LOAD_S: src_on_q <= 3'b001 << SrcS;
          default: src_on_q <= '0;
        endcase
        row_q   <= '0;
        pair_q  <= (cmd_op_i == MAT_EXPAND_W) && row_pairs(LANES, cfg_i.n_minus_m);
        left_q  <= cmd_cols;
        pos_q   <= '0;
        room_q  <= beat_room('0, cmd_cols);
        lane_q  <= '0;
        chunk_q <= '0;
        unique case (cmd_op_i)
          MAT_EXPAND_W: begin
            src_q <= SrcZ;
            rows_q <= cfg_i.desc.m;
            cols_q <= cfg_i.n_minus_m;
            chunks_q <= chunks_w;
            dual_q <= 1'b0;
            home_half_q <= 1'b0;
            half_q <= 1'b0;
          end
          MAT_LOAD_S: begin
            src_q <= SrcS;
            rows_q <= N_W'(1);
            cols_q <= n_minus_k;
            chunks_q <= chunks_v;
            dual_q <= !rsdpg_i;
            home_half_q <= rsdpg_i;
            half_q <= rsdpg_i;
          end
          default: begin
            src_q <= SrcP;
            rows_q <= cfg_i.desc.k;
            cols_q <= n_minus_k;
            chunks_q <= chunks_v;
            dual_q <= !rsdpg_i;
            home_half_q <= rsdpg_i;
            half_q <= rsdpg_i;
          end
        endcase
      end else if (take_on_i) begin
        pos_q  <= flush ? '0 : pos_q + (COL_W + 1)'(wr_take);
        left_q <= row_end ? cols_q : left_after;
        if (row_end) room_q <= beat_room('0, cols_q);
        else if (flush) room_q <= beat_room('0, left_after);
        else room_q <= room_q - (COL_W + 1)'(wr_take);
        if (row_end) begin
          row_q   <= row_q + 1'b1;
          lane_q  <= pair_open ? (LANE_W + 1)'(LANES / 2) : '0;
          chunk_q <= '0;
          half_q  <= home_half_q;
        end else if (flush) begin
          if (lane_q == (LANE_W + 1)'(LANES - 1)) begin
            lane_q <= '0;
            if (dual_q && !half_q) begin
              half_q <= 1'b1;
            end else begin
              half_q  <= dual_q ? 1'b0 : half_q;
              chunk_q <= chunk_q + 1'b1;
            end
          end else begin
            lane_q <= lane_q + 1'b1;
          end
        end
      end
      if (kill_i) begin
        wr_valid_q <= 1'b0;
        src_on_q   <= '0;
      end
    end
  end

  // The row base is loaded from registers only, so no command port or state decode reaches it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_base_q   <= '0;
      row_base_q <= '0;
    end else begin
      s_base_q <= s_base;
      if (write_start_i) row_base_q <= src_on_q[SrcS] ? s_base_q : '0;
      else if (row_end && !pair_open) row_base_q <= row_base_q + ADDR_W'(chunks_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire_i || flush) word_q <= '0;
    else if (take_on_i) word_q <= word_d;
    if (flush) begin
      wr_word_q <= word_d;
      wr_half_q <= half_q;
      wr_lane_q <= lane_q;
      wr_addr_q <= row_base_q + ADDR_W'(chunk_q);
    end
  end

  cel_secded_enc #(
      .DATA_W(BANK_DATA_W)
  ) u_enc (
      .data_i (wr_word_q),
      .check_o(wr_check)
  );

  assign last_row_end_o = row_end && (row_q == rows_q - 1'b1);
  assign src_on_o = src_on_q;
  assign wr_valid_o = wr_valid_q;
  assign wr_half_o = wr_half_q;
  assign wr_lane_o = wr_lane_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_word_o = {wr_check, wr_word_q};
  assign s_base_o = s_base_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT(MatSBaseSettled, (write_start_i || read_s_i) |-> (s_base_q == s_base))
  `CEL_ASSERT(MatStartEmpty, write_start_i |-> (src_avail == '0))
  `CEL_ASSERT(MatSourceOn, (src_on_q != '0) |-> (src_on_q == (3'b001 << src_q)))
  `CEL_ASSERT_DIS(MatWriteRoom, (write_start_i || take_on_i) |-> (room_q == beat_room(pos_q, left_q
                                )), kill_i)
  `CEL_ASSERT(MatWriteInBank, flush |-> (32'(row_base_q) + 32'(chunk_q) < DEPTH))
  `CEL_ASSERT_DIS(
      MatExpandPBelowP,
      ((write_start_i || take_on_i) && (src_q == SrcP) && (wr_take != '0)) |-> (src_elem[0] < cfg_i.desc.p),
      kill_i)
  `CEL_ASSERT_DIS(
      MatExpandZBelowZ,
      ((write_start_i || take_on_i) && (src_q == SrcZ) && (wr_take != '0)) |-> (src_elem[0] < cfg_i.desc.z),
      kill_i)
  `CEL_ASSERT(MatChunks, cmd_fire_i |-> (32'(chunks_v) <= acc_slots(LANES
                         )) && (!rsdpg_i || (32'(chunks_w) <= acc_slots(LANES))))
endmodule
