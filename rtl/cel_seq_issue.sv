// Builds unit commands from a micro-instruction and holds them until accepted.
module cel_seq_issue
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            load_i,
    input  uword_t                          word_i,
    input  job_t                            job_i,
    input  job_const_t                      const_i,
    input  set_cfg_t                        cfg_i,
    input  logic           [   ROUND_W-1:0] round_i,
    input  logic                            pair_i,              // a loop over round pairs runs
    input  logic           [  CURSOR_W-1:0] cursor_i,
    input  logic           [  DIGEST_W-1:0] seed_pk_i,
    input  logic                            shadow_all_i,
    input  logic           [AXI_ADDR_W-1:0] sig_addr_i,          // from the first job copy
    output unit_mask_t                      free_o,
    output logic                            parity_error_o,
    output logic                            address_error_o,     // cursor addresses, in a job only
    // commands
    output logic                            key_cmd_valid_o,
    input  logic                            key_cmd_ready_i,
    output key_cmd_t                        key_cmd_o,
    output logic           [     PATHS-1:0] shake_cmd_valid_o,
    input  logic           [     PATHS-1:0] shake_cmd_ready_i,
    output shake_cmd_t     [     PATHS-1:0] shake_cmd_o,
    output logic           [     PATHS-1:0] sample_cmd_valid_o,
    input  logic           [     PATHS-1:0] sample_cmd_ready_i,
    output sample_cmd_t    [     PATHS-1:0] sample_cmd_o,
    output logic                            arith_cmd_valid_o,
    input  logic                            arith_cmd_ready_i,
    output arith_cmd_t                      arith_cmd_o,
    output logic                            mat_cmd_valid_o,
    input  logic                            mat_cmd_ready_i,
    output mat_cmd_t                        mat_cmd_o,
    output logic                            tree_cmd_valid_o,
    input  logic                            tree_cmd_ready_i,
    output tree_cmd_t                       tree_cmd_o,
    output logic                            pack_cmd_valid_o,
    input  logic                            pack_cmd_ready_i,
    output pack_cmd_t                       pack_cmd_o,
    output logic                            rd_cmd_valid_o,
    input  logic                            rd_cmd_ready_i,
    output dma_read_cmd_t                   rd_cmd_o,
    output logic                            wr_cmd_valid_o,
    input  logic                            wr_cmd_ready_i,
    output dma_write_cmd_t                  wr_cmd_o,
    output logic                            rng_req_valid_o,
    input  logic                            rng_req_ready_i,
    output rng_req_t                        rng_req_o
);

  // ---------------------------------------------------------------------------
  // CURSOR ADDRESSES
  // ---------------------------------------------------------------------------
  // Built in two registered steps behind the cursor, the low bits first and the
  // carry into the high bits second, to keep the wide adders off the command
  // path. cel_seq holds a read or write for two cycles after a cursor move.
  // Each step has a parity compared in every cycle, so a flipped bit is flagged
  // before a command can take it. cel_seq takes the result only while a job
  // starts or microcode runs: between jobs the steps are refilled in every
  // cycle and read by nothing, and the three start cycles refill both before
  // the first command. The scrub program reads no cursor address. The signature
  // address comes from the first job copy, not from the copy selected by the
  // parity checks, because a parity error in it stops the job first and the
  // clean-up writes no cursor address.
  localparam int unsigned LOW_W = CURSOR_W + 2;  // two carries or a borrow
  localparam int unsigned ADDR_HIGH_W = AXI_ADDR_W - CURSOR_W;
  localparam int unsigned LEN_HIGH_W = LEN_W - CURSOR_W;

  logic [     LOW_W-1:0] addr_low_q;
  logic [     LOW_W-1:0] addr_low_d;
  logic [     LOW_W-1:0] lb_low_q;
  logic [     LOW_W-1:0] lb_low_d;
  (* keep *)
  logic [     LOW_W-1:0] tail_low_q;
  logic [     LOW_W-1:0] tail_low_d;
  (* keep *)
  logic [           2:0] low_parity_q;
  (* keep *)
  logic [AXI_ADDR_W-1:0] cursor_addr_q;
  logic [AXI_ADDR_W-1:0] cursor_addr_d;
  (* keep *)
  logic [AXI_ADDR_W-1:0] cursor_lb_addr_q;
  logic [AXI_ADDR_W-1:0] cursor_lb_addr_d;
  (* keep *)
  logic [     LEN_W-1:0] sig_tail_q;
  logic [     LEN_W-1:0] sig_tail_d;
  (* keep *)
  logic                  cursor_parity_q;
  logic                  cursor_parity_error;

  // low bits
  assign addr_low_d = LOW_W'(sig_addr_i[CURSOR_W-1:0]) + LOW_W'(cursor_i);
  assign lb_low_d = LOW_W'(sig_addr_i[CURSOR_W-1:0]) + LOW_W'(cursor_i) +
      LOW_W'(cfg_i.lambda_bytes);
  assign tail_low_d = LOW_W'(const_i.sig_bytes[CURSOR_W-1:0]) - LOW_W'(cursor_i);

  // carry into the high bits
  assign cursor_addr_d = {
    sig_addr_i[AXI_ADDR_W-1:CURSOR_W] + ADDR_HIGH_W'(addr_low_q[LOW_W-1:CURSOR_W]),
    addr_low_q[CURSOR_W-1:0]
  };
  assign cursor_lb_addr_d = {
    sig_addr_i[AXI_ADDR_W-1:CURSOR_W] + ADDR_HIGH_W'(lb_low_q[LOW_W-1:CURSOR_W]),
    lb_low_q[CURSOR_W-1:0]
  };
  assign sig_tail_d = {
    const_i.sig_bytes[LEN_W-1:CURSOR_W] - LEN_HIGH_W'(tail_low_q[LOW_W-1]), tail_low_q[CURSOR_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_low_q       <= '0;
      lb_low_q         <= '0;
      tail_low_q       <= '0;
      low_parity_q     <= '0;
      cursor_addr_q    <= '0;
      cursor_lb_addr_q <= '0;
      sig_tail_q       <= '0;
      cursor_parity_q  <= 1'b0;
    end else begin
      addr_low_q       <= addr_low_d;
      lb_low_q         <= lb_low_d;
      tail_low_q       <= tail_low_d;
      low_parity_q     <= {^addr_low_d, ^lb_low_d, ^tail_low_d};
      cursor_addr_q    <= cursor_addr_d;
      cursor_lb_addr_q <= cursor_lb_addr_d;
      sig_tail_q       <= sig_tail_d;
      cursor_parity_q  <= ^{cursor_addr_d, cursor_lb_addr_d, sig_tail_d};
    end
  end

  assign cursor_parity_error = ({^addr_low_q, ^lb_low_q, ^tail_low_q} != low_parity_q) ||
      ((^{cursor_addr_q, cursor_lb_addr_q, sig_tail_q}) != cursor_parity_q);

  // ---------------------------------------------------------------------------
  // FIELD SELECTION
  // ---------------------------------------------------------------------------
  localparam int unsigned VALUE_SELS = 5;  // len0, len1 and three pack sections

  logic [DS_W-1:0] ds_round;
  logic [DS_W-1:0] ds_value;
  logic [LEN_W-1:0] len0;
  logic [BUDGET_W-1:0] len1;
  logic [2:0][LEN_W-1:0] sec_count;
  val_e value_sel[VALUE_SELS];
  logic [VALUE_SELS-1:0][LEN_W-1:0] value;
  logic [AXI_ADDR_W-1:0] address;

  logic [ROUND_W-1:0] round;

  // The pipelined round loops finish round i - 1 while round i starts. With
  // two paths a loop over pairs finishes pair j - 1 while pair j starts, and
  // a path-1 word takes the odd round of the pair. A prev word that also has
  // the restart bit reaches one step further back: the pair before the
  // previous one in the loop, and round_q - 2 after it.
  if (PATHS > 1) begin : g_round_pair
    logic [ROUND_W-1:0] base;
    logic [ROUND_W-1:0] back;
    assign back = pair_i ? (word_i.restart ? ROUND_W'(4) : ROUND_W'(2)) :
        (word_i.restart ? ROUND_W'(2) : ROUND_W'(1));
    assign base = word_i.prev ? round_i - back : round_i;
    assign round = {base[ROUND_W-1:1], base[0] | word_i.path};
  end else begin : g_round
    logic unused_pair;
    assign unused_pair = pair_i;
    assign round = word_i.prev ? round_i - 1'b1 : round_i;
  end
  assign ds_round = const_i.ds_round_base + DS_W'(round);

  assign value_sel[0] = word_i.len0;
  assign value_sel[1] = word_i.len1;
  for (genvar j = 0; j < 3; j++) begin : g_sec
    assign value_sel[2+j] = word_i.sec[j].count;
  end

  // lengths, counts and budgets
  always_comb begin
    for (int unsigned i = 0; i < VALUE_SELS; i++) begin
      unique case (value_sel[i])
        VAL_LB2:           value[i] = LEN_W'(const_i.lb2);
        VAL_LB3:           value[i] = LEN_W'(const_i.lb3);
        VAL_LB6:           value[i] = LEN_W'(const_i.lb6);
        VAL_N:             value[i] = LEN_W'(cfg_i.desc.n);
        VAL_NV:            value[i] = LEN_W'(cfg_i.v_count);
        VAL_N_MINUS_K:     value[i] = LEN_W'(cfg_i.n_minus_k);
        VAL_T:             value[i] = LEN_W'(cfg_i.desc.t);
        VAL_V_ELEMS:       value[i] = LEN_W'(const_i.v_elems);
        VAL_W_ELEMS:       value[i] = LEN_W'(const_i.w_elems);
        VAL_BUDGET_V:      value[i] = LEN_W'(cfg_i.desc.budget.mat_v);
        VAL_BUDGET_W:      value[i] = LEN_W'(cfg_i.desc.budget.mat_w);
        VAL_BUDGET_E:      value[i] = LEN_W'(cfg_i.desc.budget.err);
        VAL_BUDGET_EROUND: value[i] = LEN_W'(cfg_i.desc.budget.err_round);
        VAL_BUDGET_UROUND: value[i] = LEN_W'(cfg_i.desc.budget.u_round);
        VAL_BUDGET_C1:     value[i] = LEN_W'(cfg_i.desc.budget.chall1);
        VAL_BUDGET_C2:     value[i] = LEN_W'(cfg_i.desc.budget.chall2);
        VAL_PK_BYTES:      value[i] = LEN_W'(cfg_i.pk_bytes);
        VAL_MSG_LEN:       value[i] = job_i.msg_len;
        VAL_SIG_BODY:      value[i] = const_i.sig_body_len;
        VAL_LB:            value[i] = LEN_W'(cfg_i.lambda_bytes);
        VAL_RESP_BYTES:    value[i] = LEN_W'(cfg_i.resp_bytes);
        VAL_SIG_BYTES:     value[i] = cfg_i.sig_bytes;
        VAL_SIG_TAIL:      value[i] = sig_tail_q;
        default:           value[i] = '0;  // VAL_ZERO
      endcase
    end
  end

  assign len0 = value[0];
  assign len1 = BUDGET_W'(value[1]);
  for (genvar j = 0; j < 3; j++) begin : g_count
    assign sec_count[j] = value[2+j];
  end

  // read and write addresses
  always_comb begin
    unique case (word_i.addr)
      ADDR_MSG:       address = job_i.msg_addr;
      ADDR_SIG:       address = job_i.sig_addr;
      ADDR_SIG_BODY:  address = const_i.sig_body_addr;
      ADDR_CURSOR:    address = cursor_addr_q;
      ADDR_CURSOR_LB: address = cursor_lb_addr_q;
      default:        address = job_i.pk_addr;  // ADDR_PK
    endcase
  end

  always_comb begin
    unique case (word_i.ds)
      DSEL_H0:     ds_value = DS_HASH_BASE;
      DSEL_HROUND: ds_value = DS_HASH_BASE + ds_round;
      DSEL_CROUND: ds_value = ds_round;
      DSEL_C3T_M1: ds_value = const_i.ds_c3t - 1'b1;
      DSEL_C3T:    ds_value = const_i.ds_c3t;
      DSEL_C3T_P1: ds_value = const_i.ds_c3t + DS_W'(1);
      DSEL_C3T_P2: ds_value = const_i.ds_c3t + DS_W'(2);
      DSEL_C3T_P3: ds_value = const_i.ds_c3t + DS_W'(3);
      default:     ds_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // COMMANDS
  // ---------------------------------------------------------------------------
  key_cmd_t       key_next;
  shake_cmd_t     shake_next;
  sample_cmd_t    sample_next;
  arith_cmd_t     arith_next;
  mat_cmd_t       mat_next;
  tree_cmd_t      tree_next;
  pack_cmd_t      pack_next;
  dma_read_cmd_t  rd_next;
  dma_write_cmd_t wr_next;
  rng_req_t       rng_next;

  always_comb begin
    key_next = '{
        op: key_op_e'(word_i.op[3:0]),
        slot: job_i.slot[SLOT_W-1:0],
        set: job_i.set[SET_W-1:0],
        gen: cfg_i.gen
    };

    shake_next = '0;
    shake_next.shake256 = (cfg_i.desc.lambda != LAMBDA_128);
    // KEYGEN, SIGN and PRESIGN keep the shadow state on every sponge, the message hash
    // included, because verify after sign takes that digest as the SIGN made it
    shake_next.secret = word_i.secret || shadow_all_i;
    shake_next.resume = (word_i.resume == RES_ALWAYS) ||
                        ((word_i.resume == RES_AFTER_FIRST) && (round != '0));
    shake_next.suspend = word_i.suspend;
    shake_next.ctx = word_i.ctx;
    shake_next.src = word_i.src;
    shake_next.append_ds = (word_i.ds != DSEL_NONE);
    shake_next.ds = ds_value;
    shake_next.dst0 = word_i.dst0;
    shake_next.len0 = len0[BUDGET_W-1:0];
    shake_next.dst1 = word_i.dst1;
    shake_next.len1 = len1;

    sample_next = '{
        op: sample_op_e'(word_i.op[2:0]),
        dst: sample_dst_e'(word_i.dst[1:0]),
        count: len0[14:0],
        budget: len1
    };

    arith_next = '{
        op: arith_op_e'(word_i.op[2:0]),
        set: job_i.set[SET_W-1:0],
        path: (PATHS > 1) && word_i.path,
        round: round
    };

    // v buffer of the round, round[1:0] with two paths
    mat_next = '{
        op: mat_op_e'(word_i.op),
        buffer: (PATHS > 1) ? round[VBUF_W-1:0] : VBUF_W'(round[0]),
        seed_pk: seed_pk_i
    };

    tree_next = '{
        op: tree_op_e'(word_i.op),
        side: word_i.side,
        reg_sel: word_i.reg_sel,
        to_pack: word_i.to_dma,
        to_path: word_i.to_path,
        hidden: word_i.hidden,
        core: (PATHS > 1) && word_i.core,
        round: round
    };

    pack_next = '0;
    pack_next.op = pack_op_e'(word_i.op[2:0]);
    pack_next.dst = parse_dst_e'(word_i.dst);
    pack_next.field_z = word_i.field_z;
    pack_next.count = len0[15:0];
    pack_next.to_dma = word_i.to_dma;
    pack_next.side = word_i.side;
    pack_next.core = (PATHS > 1) && word_i.core;
    for (int unsigned j = 0; j < 3; j++) begin
      pack_next.sec[j].src   = word_i.sec[j].src;
      pack_next.sec[j].count = sec_count[j][N_W-1:0];
    end

    rd_next = '{addr: address, len: len0, dst: read_dst_e'(word_i.dst[1:0])};

    wr_next = '{addr: address, len: len0, zero: word_i.zero};

    rng_next = '{
        kind: rng_kind_e'(word_i.op[1:0]),
        dst: rng_dst_e'(word_i.dst[0]),
        len: len0[6:0]
    };
  end

  // ---------------------------------------------------------------------------
  // HOLDING REGISTERS
  // ---------------------------------------------------------------------------
  unit_mask_t load;
  unit_mask_t parity_error;

  always_comb begin
    load = '0;
    if (load_i) load[word_i.unit] = 1'b1;
  end

  cel_seq_cmd_reg #(
      .WIDTH($bits(key_cmd_t))
  ) u_key_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_KEYS]),
      .data_i        (key_next),
      .free_o        (free_o[UNIT_KEYS]),
      .valid_o       (key_cmd_valid_o),
      .ready_i       (key_cmd_ready_i),
      .data_o        (key_cmd_o),
      .parity_error_o(parity_error[UNIT_KEYS])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(shake_cmd_t))
  ) u_shake_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_SHAKE]),
      .data_i        (shake_next),
      .free_o        (free_o[UNIT_SHAKE]),
      .valid_o       (shake_cmd_valid_o[0]),
      .ready_i       (shake_cmd_ready_i[0]),
      .data_o        (shake_cmd_o[0]),
      .parity_error_o(parity_error[UNIT_SHAKE])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(sample_cmd_t))
  ) u_sample_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_SAMPLE]),
      .data_i        (sample_next),
      .free_o        (free_o[UNIT_SAMPLE]),
      .valid_o       (sample_cmd_valid_o[0]),
      .ready_i       (sample_cmd_ready_i[0]),
      .data_o        (sample_cmd_o[0]),
      .parity_error_o(parity_error[UNIT_SAMPLE])
  );

  // PATH 1
  // the same registers, checks and clear as path 0's
  if (PATHS > 1) begin : g_path1
    cel_seq_cmd_reg #(
        .WIDTH($bits(shake_cmd_t))
    ) u_shake_reg (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear_i),
        .load_i        (load[UNIT_SHAKE1]),
        .data_i        (shake_next),
        .free_o        (free_o[UNIT_SHAKE1]),
        .valid_o       (shake_cmd_valid_o[PATHS-1]),
        .ready_i       (shake_cmd_ready_i[PATHS-1]),
        .data_o        (shake_cmd_o[PATHS-1]),
        .parity_error_o(parity_error[UNIT_SHAKE1])
    );

    cel_seq_cmd_reg #(
        .WIDTH($bits(sample_cmd_t))
    ) u_sample_reg (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear_i),
        .load_i        (load[UNIT_SAMPLE1]),
        .data_i        (sample_next),
        .free_o        (free_o[UNIT_SAMPLE1]),
        .valid_o       (sample_cmd_valid_o[PATHS-1]),
        .ready_i       (sample_cmd_ready_i[PATHS-1]),
        .data_o        (sample_cmd_o[PATHS-1]),
        .parity_error_o(parity_error[UNIT_SAMPLE1])
    );
  end else begin : g_path0_only
    logic unused_load;
    assign unused_load = ^load[UNITS-1:UNITS_ONE_PATH];
    assign free_o[UNITS-1:UNITS_ONE_PATH] = '0;
    assign parity_error[UNITS-1:UNITS_ONE_PATH] = '0;
  end

  cel_seq_cmd_reg #(
      .WIDTH($bits(arith_cmd_t))
  ) u_arith_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_ARITH]),
      .data_i        (arith_next),
      .free_o        (free_o[UNIT_ARITH]),
      .valid_o       (arith_cmd_valid_o),
      .ready_i       (arith_cmd_ready_i),
      .data_o        (arith_cmd_o),
      .parity_error_o(parity_error[UNIT_ARITH])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(mat_cmd_t))
  ) u_mat_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_MAT]),
      .data_i        (mat_next),
      .free_o        (free_o[UNIT_MAT]),
      .valid_o       (mat_cmd_valid_o),
      .ready_i       (mat_cmd_ready_i),
      .data_o        (mat_cmd_o),
      .parity_error_o(parity_error[UNIT_MAT])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(tree_cmd_t))
  ) u_tree_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_TREE]),
      .data_i        (tree_next),
      .free_o        (free_o[UNIT_TREE]),
      .valid_o       (tree_cmd_valid_o),
      .ready_i       (tree_cmd_ready_i),
      .data_o        (tree_cmd_o),
      .parity_error_o(parity_error[UNIT_TREE])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(pack_cmd_t))
  ) u_pack_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_PACK]),
      .data_i        (pack_next),
      .free_o        (free_o[UNIT_PACK]),
      .valid_o       (pack_cmd_valid_o),
      .ready_i       (pack_cmd_ready_i),
      .data_o        (pack_cmd_o),
      .parity_error_o(parity_error[UNIT_PACK])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(dma_read_cmd_t))
  ) u_read_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_READ]),
      .data_i        (rd_next),
      .free_o        (free_o[UNIT_READ]),
      .valid_o       (rd_cmd_valid_o),
      .ready_i       (rd_cmd_ready_i),
      .data_o        (rd_cmd_o),
      .parity_error_o(parity_error[UNIT_READ])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(dma_write_cmd_t))
  ) u_write_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_WRITE]),
      .data_i        (wr_next),
      .free_o        (free_o[UNIT_WRITE]),
      .valid_o       (wr_cmd_valid_o),
      .ready_i       (wr_cmd_ready_i),
      .data_o        (wr_cmd_o),
      .parity_error_o(parity_error[UNIT_WRITE])
  );

  cel_seq_cmd_reg #(
      .WIDTH($bits(rng_req_t))
  ) u_rng_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .load_i        (load[UNIT_RNG]),
      .data_i        (rng_next),
      .free_o        (free_o[UNIT_RNG]),
      .valid_o       (rng_req_valid_o),
      .ready_i       (rng_req_ready_i),
      .data_o        (rng_req_o),
      .parity_error_o(parity_error[UNIT_RNG])
  );

  assign parity_error_o  = |parity_error;
  assign address_error_o = cursor_parity_error;
endmodule
