// Microcode ROM of the job sequencer, a constant table.
module cel_seq_rom
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic   [UADDR_W-1:0] addr_i,
    output uword_t               word_o
);

  // ---------------------------------------------------------------------------
  // PROGRAM ENTRY POINTS AND LABELS
  // ---------------------------------------------------------------------------
  localparam int unsigned L_ZEROIZE = ENTRY_ZEROIZE;
  localparam int unsigned L_IMPORT = ENTRY_IMPORT;
  localparam int unsigned L_CLEAN = ENTRY_CLEAN;
  localparam int unsigned L_VERIFY = ENTRY_VERIFY;
  localparam int unsigned L_V_EXPAND_V = L_VERIFY + 13;
  localparam int unsigned L_V_TAG = L_V_EXPAND_V + 4;
  localparam int unsigned L_V_HEADER = L_V_TAG + 2;
  localparam int unsigned L_V_EMPTY = L_V_HEADER + 14;
  localparam int unsigned L_V_CHALL = L_V_EMPTY + 1;
  localparam int unsigned L_V_ROUND = L_V_CHALL + 14;
  localparam int unsigned L_V_HIDDEN = L_V_ROUND + 18;
  localparam int unsigned L_V_LEAF = L_V_HIDDEN + 9;
  localparam int unsigned L_V_FINAL = L_V_LEAF + 7;
  localparam int unsigned L_KEYGEN = ENTRY_KEYGEN;
  localparam int unsigned L_K_EXPAND_V = L_KEYGEN + 18;
  localparam int unsigned L_K_TAG = L_K_EXPAND_V + 4;
  localparam int unsigned L_K_CLEAN = L_KEYGEN + 38;
  localparam int unsigned L_SIGN = ENTRY_SIGN;
  localparam int unsigned L_S_EXPAND_V = L_SIGN + 13;
  localparam int unsigned L_S_TAG = L_S_EXPAND_V + 4;
  localparam int unsigned L_S_SECRET = L_S_TAG + 2;
  localparam int unsigned L_S_ROUND = L_S_SECRET + 16;
  localparam int unsigned L_S_LAST = L_S_ROUND + 16;
  localparam int unsigned L_S_MSG = L_S_LAST + 11;
  localparam int unsigned L_S_EMPTY = L_S_MSG + 5;
  localparam int unsigned L_S_CHALL = L_S_EMPTY + 1;
  localparam int unsigned L_S_RESP = L_S_CHALL + 8;
  localparam int unsigned L_S_CHALL2 = L_S_RESP + 9;
  localparam int unsigned L_S_OUT = L_S_CHALL2 + 16;
  localparam int unsigned L_S_OUT_NODE = L_S_OUT + 17;
  localparam int unsigned L_S_OUT_NEXT = L_S_OUT_NODE + 8;
  localparam int unsigned L_S_TAIL = L_S_OUT_NEXT + 1;
  localparam int unsigned L_S_ACCEPT = L_S_TAIL + 3;
  localparam int unsigned L_S_PATH = L_S_TAIL + 5;
  localparam int unsigned L_S_PATH_NEXT = L_S_PATH + 11;
  localparam int unsigned L_S_DONE = L_S_PATH_NEXT + 1;
  localparam int unsigned L_S_CLEAN = L_S_DONE + 5;
  localparam int unsigned L_S_PARK = L_S_CLEAN + 6;
  localparam int unsigned L_S_VAS = L_S_PARK + 1;
  localparam int unsigned L_VAS_EXPAND_V = L_S_VAS + 11;
  localparam int unsigned L_VAS_TAG = L_VAS_EXPAND_V + 4;
  localparam int unsigned L_VAS_HEADER = L_VAS_TAG + 2;
  localparam int unsigned L_VAS_SEED = L_VAS_HEADER + 12;
  localparam int unsigned L_SLOT_CLEAN = L_VAS_SEED + 6;
  localparam int unsigned L_SCRUB = ENTRY_SCRUB;
  localparam int unsigned L_REVOKE = ENTRY_REVOKE;
  localparam int unsigned L_END = L_REVOKE + 2;

  // round pairs of a two-path build, placed behind the one-path table
  localparam int unsigned L_PAIRS = 420;
  localparam int unsigned L_P_SIGN = L_PAIRS;
  localparam int unsigned L_P_SIGN_LAST = L_P_SIGN + 38;
  localparam int unsigned L_P_RESP = L_P_SIGN_LAST + 13;
  localparam int unsigned L_P_RESP_LAST = L_P_RESP + 17;
  localparam int unsigned L_P_VERIFY = L_P_RESP_LAST + 5;
  localparam int unsigned L_P_V_SEED = L_P_VERIFY + 1;
  localparam int unsigned L_P_V_HIDDEN = L_P_V_SEED + 18;
  localparam int unsigned L_P_V_SEED1 = L_P_V_HIDDEN + 9;
  localparam int unsigned L_P_V_Y = L_P_V_SEED1 + 16;
  localparam int unsigned L_P_V_CMT1 = L_P_V_Y + 2;
  localparam int unsigned L_P_V_LEAF = L_P_V_CMT1 + 6;
  localparam int unsigned L_P_V_HIDDEN1 = L_P_V_LEAF + 6;
  localparam int unsigned L_P_VAS = L_P_V_HIDDEN1 + 14;
  localparam int unsigned L_P_VAS1 = L_P_VAS + 6;
  localparam int unsigned L_P_END = L_P_VAS1 + 6;

  if (L_KEYGEN != L_V_FINAL + 21) begin : g_keygen_entry
    $error("KEYGEN entry does not follow the VERIFY program");
  end

  if (L_SIGN != L_K_CLEAN + 2) begin : g_sign_entry
    $error("SIGN entry does not follow the KEYGEN program");
  end


  if (L_SCRUB < L_SLOT_CLEAN + 4) begin : g_scrub_entry
    $error("the scrub program overlaps the SIGN program");
  end

  if (L_REVOKE != L_SCRUB + 3) begin : g_revoke_entry
    $error("the revoke program does not follow the scrub program");
  end

  if (L_END > PC_DIGITS * PC_DIGITS * PC_DIGITS) begin : g_rom_size
    $error("microcode does not fit the program counter");
  end

  if ((PATHS < 1) || (PATHS > MAX_PATHS)) begin : g_paths
    $error("PATHS must be 1 or 2");
  end

  if (L_PAIRS < L_END) begin : g_pairs_entry
    $error("the paired programs overlap the one-path table");
  end

  if (L_P_END > PC_DIGITS * PC_DIGITS * PC_DIGITS) begin : g_pairs_size
    $error("the paired programs do not fit the program counter");
  end

  // ---------------------------------------------------------------------------
  // WORD BUILDERS
  // ---------------------------------------------------------------------------
  function automatic uword_t u_issue(input unit_e unit, input logic [3:0] op);
    uword_t w;
    w = '0;
    w.kind = UOP_ISSUE;
    w.unit = unit;
    w.op = op;
    return w;
  endfunction

  function automatic uword_t u_wait(input unit_mask_t mask);
    uword_t w;
    w = '0;
    w.kind = UOP_WAIT;
    w.mask = mask;
    return w;
  endfunction

  function automatic uword_t u_jump(input cond_e cond, input logic negate,
                                    input int unsigned target);
    uword_t w;
    w = '0;
    w.kind = UOP_JUMP;
    w.cond = cond;
    w.negate = negate;
    w.target = pc_digits(target);
    w.target_addr = UADDR_W'(target);
    return w;
  endfunction

  function automatic uword_t u_end(input job_status_e status);
    uword_t w;
    w = '0;
    w.kind = UOP_END;
    w.mask = M_ALL;
    w.status = status;
    return w;
  endfunction

  function automatic uword_t u_loop_start();
    uword_t w;
    w = '0;
    w.kind = UOP_LOOP_START;
    return w;
  endfunction

  function automatic uword_t u_loop_next(input int unsigned target);
    uword_t w;
    w = '0;
    w.kind = UOP_LOOP_NEXT;
    w.in_loop = 1'b1;
    w.target = pc_digits(target);
    w.target_addr = UADDR_W'(target);
    return w;
  endfunction

  function automatic uword_t u_key(input key_op_e op);
    return u_issue(UNIT_KEYS, 4'(op));
  endfunction

  function automatic uword_t u_arith(input arith_op_e op);
    return u_issue(UNIT_ARITH, 4'(op));
  endfunction

  function automatic uword_t u_mat(input mat_op_e op);
    return u_issue(UNIT_MAT, 4'(op));
  endfunction

  function automatic uword_t u_tree(input tree_op_e op, input tree_reg_e reg_sel);
    uword_t w;
    w = u_issue(UNIT_TREE, 4'(op));
    w.side = TSIDE_VERIFY;
    w.reg_sel = reg_sel;
    return w;
  endfunction

  function automatic uword_t u_tree_sign(input tree_op_e op);
    uword_t w;
    w = u_issue(UNIT_TREE, 4'(op));
    w.side = TSIDE_SIGN;
    return w;
  endfunction

  function automatic uword_t u_tree_sign_reg(input tree_op_e op, input tree_reg_e reg_sel);
    uword_t w;
    w = u_tree_sign(op);
    w.reg_sel = reg_sel;
    return w;
  endfunction

  function automatic uword_t u_rng(input rng_kind_e kind, input rng_dst_e dst, input val_e len);
    uword_t w;
    w = u_issue(UNIT_RNG, 4'(kind));
    w.dst = 3'(dst);
    w.len0 = len;
    return w;
  endfunction

  function automatic uword_t u_sample(input sample_op_e op, input sample_dst_e dst,
                                      input val_e count, input val_e budget);
    uword_t w;
    w = u_issue(UNIT_SAMPLE, 4'(op));
    w.dst = 3'(dst);
    w.len0 = count;
    w.len1 = budget;
    return w;
  endfunction

  function automatic uword_t u_shake(input absorb_src_e src, input ds_e ds,
                                     input squeeze_dst_e dst0, input val_e len0,
                                     input squeeze_dst_e dst1, input val_e len1);
    uword_t w;
    w = u_issue(UNIT_SHAKE, 4'd0);
    w.src = src;
    w.ds = ds;
    w.dst0 = dst0;
    w.len0 = len0;
    w.dst1 = dst1;
    w.len1 = len1;
    return w;
  endfunction

  // sponge over secret-derived input, with the shadow state in lockstep
  function automatic uword_t u_shake_secret(input absorb_src_e src, input ds_e ds,
                                            input squeeze_dst_e dst0, input val_e len0,
                                            input squeeze_dst_e dst1, input val_e len1);
    uword_t w;
    w = u_shake(src, ds, dst0, len0, dst1, len1);
    w.secret = 1'b1;
    return w;
  endfunction

  // absorb into a suspended context
  function automatic uword_t u_absorb(input absorb_src_e src, input logic [1:0] ctx);
    uword_t w;
    w = u_shake(src, DSEL_NONE, SQZ_NONE, VAL_ZERO, SQZ_NONE, VAL_ZERO);
    w.resume = RES_AFTER_FIRST;
    w.suspend = 1'b1;
    w.ctx = ctx;
    return w;
  endfunction

  // resume a context, absorb, then finish as Hash_0 into the tree
  function automatic uword_t u_finish(input absorb_src_e src, input logic [1:0] ctx);
    uword_t w;
    w = u_shake(src, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
    w.resume = RES_ALWAYS;
    w.ctx = ctx;
    return w;
  endfunction

  function automatic uword_t u_parse(input pack_op_e op, input parse_dst_e dst, input logic field_z,
                                     input val_e count);
    uword_t w;
    w = u_issue(UNIT_PACK, 4'(op));
    w.dst = 3'(dst);
    w.field_z = field_z;
    w.len0 = count;
    return w;
  endfunction

  function automatic uword_t u_emit(input section_e src0, input val_e count0, input section_e src1,
                                    input val_e count1, input section_e src2, input val_e count2);
    uword_t w;
    w = u_issue(UNIT_PACK, 4'(PK_EMIT));
    w.side = TSIDE_VERIFY;
    w.sec[0] = '{src: src0, count: count0};
    w.sec[1] = '{src: src1, count: count1};
    w.sec[2] = '{src: src2, count: count2};
    return w;
  endfunction

  function automatic uword_t u_emit_dma(input section_e src0, input val_e count0,
                                        input section_e src1, input val_e count1);
    uword_t w;
    w = u_emit(src0, count0, src1, count1, SEC_NONE, VAL_ZERO);
    w.to_dma = 1'b1;
    return w;
  endfunction

  function automatic uword_t u_write(input addr_e addr, input val_e len);
    uword_t w;
    w = u_issue(UNIT_WRITE, 4'd0);
    w.addr = addr;
    w.len0 = len;
    return w;
  endfunction

  function automatic uword_t u_read(input addr_e addr, input val_e len, input read_dst_e dst);
    uword_t w;
    w = u_issue(UNIT_READ, 4'd0);
    w.addr = addr;
    w.len0 = len;
    w.dst = 3'(dst);
    return w;
  endfunction

  function automatic uword_t u_tree_path(input tree_op_e op, input tree_reg_e reg_sel);
    uword_t w;
    w = u_tree_sign_reg(op, reg_sel);
    w.to_path = 1'b1;
    return w;
  endfunction

  // Verify-side chall1 input with the SIGN's own dig_msg
  function automatic uword_t u_tree_own_msg(input tree_op_e op);
    uword_t w;
    w = u_tree(op, TREG_SALT);
    w.to_path = 1'b1;
    return w;
  endfunction

  // cover query that faults if the reference tree marks the round revealed
  function automatic uword_t u_tree_hidden(input tree_op_e op);
    uword_t w;
    w = u_tree_sign(op);
    w.hidden = 1'b1;
    return w;
  endfunction

  function automatic uword_t u_tree_out(input tree_op_e op, input tree_reg_e reg_sel);
    uword_t w;
    w = u_tree_sign_reg(op, reg_sel);
    w.to_dma = 1'b1;
    return w;
  endfunction

  // sections of the Sign side towards the shake or the DMA
  function automatic uword_t u_emit_sign(input section_e src0, input val_e count0,
                                         input section_e src1, input val_e count1,
                                         input section_e src2, input val_e count2);
    uword_t w;
    w = u_emit(src0, count0, src1, count1, src2, count2);
    w.side = TSIDE_SIGN;
    return w;
  endfunction

  function automatic uword_t u_out_sign(input section_e src0, input val_e count0,
                                        input section_e src1, input val_e count1,
                                        input section_e src2, input val_e count2);
    uword_t w;
    w = u_emit_sign(src0, count0, src1, count1, src2, count2);
    w.to_dma = 1'b1;
    return w;
  endfunction

  function automatic uword_t u_write_zero(input addr_e addr, input val_e len);
    uword_t w;
    w = u_write(addr, len);
    w.zero = 1'b1;
    return w;
  endfunction

  function automatic uword_t u_cursor(input logic restart, input val_e len);
    uword_t w;
    w = '0;
    w.kind = UOP_CURSOR;
    w.restart = restart;
    w.len0 = len;
    return w;
  endfunction

  // sponge word with the shadow state in lockstep
  function automatic uword_t sec(input uword_t word);
    uword_t w;
    w = word;
    w.secret = 1'b1;
    return w;
  endfunction

  // command of the round before round_q
  function automatic uword_t prev(input uword_t word);
    uword_t w;
    w = word;
    w.prev = 1'b1;
    return w;
  endfunction

  // command of the pair two before round_q in a loop over pairs, or of round
  // round_q - 2 after it
  function automatic uword_t back2(input uword_t word);
    uword_t w;
    w = word;
    w.prev = 1'b1;
    w.restart = 1'b1;
    return w;
  endfunction

  // Word of round round_q + 1 on path 1: its sponge and sampler commands go
  // to the path-1 units, and its tree and pack commands name core 1.
  function automatic uword_t p1(input uword_t word);
    uword_t w;
    w = word;
    w.path = 1'b1;
    w.core = 1'b1;
    if (word.unit == UNIT_SHAKE) w.unit = UNIT_SHAKE1;
    if (word.unit == UNIT_SAMPLE) w.unit = UNIT_SAMPLE1;
    return w;
  endfunction

  // hand-over of a path-1 round to core 0 (context 0 and 1 absorbs)
  function automatic uword_t h1(input uword_t word);
    uword_t w;
    w = word;
    w.path = 1'b1;
    return w;
  endfunction

  // loop over round pairs
  function automatic uword_t u_loop_pairs();
    uword_t w;
    w = u_loop_start();
    w.path = 1'b1;
    return w;
  endfunction

  // marks a word of the round loop body
  function automatic uword_t lp(input uword_t word);
    uword_t w;
    w = word;
    w.in_loop = 1'b1;
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (int'(addr_i))
      // ZEROIZE_SLOT
      L_ZEROIZE + 0: word_o = u_key(KEY_ZEROIZE);
      L_ZEROIZE + 1: word_o = u_end(ST_OK);

      // IMPORT_PK
      L_IMPORT + 0:  word_o = u_key(KEY_IMPORT);
      L_IMPORT + 1:  word_o = u_parse(PK_PARSE_BYTES, PDST_KEYS, 1'b0, VAL_LB2);
      L_IMPORT + 2:  word_o = u_read(ADDR_PK, VAL_PK_BYTES, RDST_PACK);
      L_IMPORT + 3:  word_o = u_parse(PK_PARSE_ELEMS, PDST_KEYS, 1'b0, VAL_N_MINUS_K);
      L_IMPORT + 4:  word_o = u_wait(M_PACK);
      L_IMPORT + 5:  word_o = u_parse(PK_PARSE_END, PDST_DROP, 1'b0, VAL_ZERO);
      L_IMPORT + 6:  word_o = u_wait(M_PACK | M_KEYS | M_READ);
      L_IMPORT + 7:  word_o = u_jump(COND_INVALID, 1'b0, L_IMPORT + 10);
      L_IMPORT + 8:  word_o = u_key(KEY_COMMIT);
      L_IMPORT + 9:  word_o = u_end(ST_OK);
      L_IMPORT + 10: word_o = u_key(KEY_ZEROIZE);
      L_IMPORT + 11: word_o = u_end(ST_INVALID);

      // clear working memory after FAULT or ABORTED
      L_CLEAN + 0: word_o = u_mat(MAT_CLEAR);
      L_CLEAN + 1: word_o = u_tree_sign(TR_CLEAR);
      L_CLEAN + 2: word_o = u_jump(COND_SLOT_SECRET, 1'b0, L_SLOT_CLEAN);
      L_CLEAN + 3: word_o = u_jump(COND_FAULT, 1'b1, L_CLEAN + 5);
      L_CLEAN + 4: word_o = u_mat(MAT_TAG_CLEAR);
      L_CLEAN + 5: word_o = u_end(ST_FAULT);

      // VERIFY: key select and matrix cache
      L_VERIFY + 0: word_o = u_key(KEY_SELECT);
      L_VERIFY + 1: word_o = u_wait(M_KEYS);
      L_VERIFY + 2: word_o = u_mat(MAT_TAG_CHECK);
      L_VERIFY + 3: word_o = u_wait(M_MAT);
      L_VERIFY + 4: word_o = u_jump(COND_TAG_HIT, 1'b0, L_V_HEADER);
      L_VERIFY + 5: word_o = u_jump(COND_VARIANT_G, 1'b1, L_V_EXPAND_V);
      L_VERIFY + 6: word_o = u_mat(MAT_EXPAND_W);
      L_VERIFY + 7: word_o = u_sample(SMP_FZ, SDST_MAT, VAL_W_ELEMS, VAL_BUDGET_W);
      L_VERIFY + 8: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_VERIFY + 9:
      word_o =
          u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_Z, VAL_BUDGET_W, SQZ_FIFO_P, VAL_BUDGET_V);
      L_VERIFY + 10: word_o = u_key(KEY_READ_SEEDPK);
      L_VERIFY + 11: word_o = u_mat(MAT_EXPAND_V);
      L_VERIFY + 12: word_o = u_jump(COND_ALWAYS, 1'b0, L_V_TAG);

      // V^T alone for RSDP
      L_V_EXPAND_V + 0: word_o = u_mat(MAT_EXPAND_V);
      L_V_EXPAND_V + 1: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_V_EXPAND_V + 2:
      word_o = u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_P, VAL_BUDGET_V, SQZ_NONE, VAL_ZERO);
      L_V_EXPAND_V + 3: word_o = u_key(KEY_READ_SEEDPK);

      // tag set only once the expansion is complete
      L_V_TAG + 0: word_o = u_wait(M_MAT | M_SAMPLE | M_SHAKE | M_KEYS);
      L_V_TAG + 1: word_o = u_mat(MAT_TAG_SET);

      // s row, signature header and message digest
      L_V_HEADER + 0:  word_o = u_mat(MAT_LOAD_S);
      L_V_HEADER + 1:  word_o = u_key(KEY_READ_S);
      L_V_HEADER + 2:  word_o = u_tree(TR_LOAD, TREG_SALT);
      L_V_HEADER + 3:  word_o = u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2);
      L_V_HEADER + 4:  word_o = u_read(ADDR_SIG, VAL_LB6, RDST_PACK);
      L_V_HEADER + 5:  word_o = u_tree(TR_LOAD, TREG_DIG_CMT);
      L_V_HEADER + 6:  word_o = u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2);
      L_V_HEADER + 7:  word_o = u_tree(TR_LOAD, TREG_DIG_CHALL2);
      L_V_HEADER + 8:  word_o = u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2);
      L_V_HEADER + 9:  word_o = u_tree(TR_CAPTURE, TREG_DIG_MSG);
      L_V_HEADER + 10: word_o = u_jump(COND_MSG_EMPTY, 1'b0, L_V_EMPTY);
      L_V_HEADER + 11: word_o = u_shake(ABS_DMA, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_V_HEADER + 12: word_o = u_read(ADDR_MSG, VAL_MSG_LEN, RDST_SHAKE);
      L_V_HEADER + 13: word_o = u_jump(COND_ALWAYS, 1'b0, L_V_CHALL);

      L_V_EMPTY + 0: word_o = u_shake(ABS_NONE, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);

      // dig_chall1, chall2, chall1
      L_V_CHALL + 0: word_o = u_shake(ABS_TREE, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_V_CHALL + 1: word_o = u_tree(TR_EMIT_CHALL1_IN, TREG_SALT);
      L_V_CHALL + 2: word_o = u_tree(TR_CAPTURE, TREG_DIG_CHALL1);
      L_V_CHALL + 3: word_o = u_sample(SMP_CHALL2, SDST_ARITH, VAL_T, VAL_BUDGET_C2);
      L_V_CHALL + 4:
      word_o = u_shake(ABS_TREE, DSEL_C3T, SQZ_FIFO_C, VAL_BUDGET_C2, SQZ_NONE, VAL_ZERO);
      L_V_CHALL + 5: word_o = u_tree(TR_EMIT, TREG_DIG_CHALL2);
      L_V_CHALL + 6: word_o = u_arith(AR_CHALL1_LOAD);
      L_V_CHALL + 7: word_o = u_sample(SMP_FP_STAR, SDST_ARITH, VAL_T, VAL_BUDGET_C1);
      L_V_CHALL + 8:
      word_o = u_shake(ABS_TREE, DSEL_C3T_M1, SQZ_FIFO_P, VAL_BUDGET_C1, SQZ_NONE, VAL_ZERO);
      L_V_CHALL + 9: word_o = u_tree(TR_EMIT, TREG_DIG_CHALL1);
      L_V_CHALL + 10: word_o = u_wait(M_SAMPLE);
      L_V_CHALL + 11: word_o = u_tree(TR_REF_BUILD, TREG_SALT);
      L_V_CHALL + 12: word_o = u_read(ADDR_SIG_BODY, VAL_SIG_BODY, RDST_PACK);
      L_V_CHALL + 13: word_o = u_loop_start();

      // revealed round: seed from the cover, then cmt_1 and y
      L_V_ROUND + 0: word_o = lp(u_jump(COND_REVEALED, 1'b1, L_V_HIDDEN));
      L_V_ROUND + 1: word_o = lp(u_wait(M_TREE));
      L_V_ROUND + 2: word_o = lp(u_tree(TR_COVER_QUERY, TREG_SALT));
      L_V_ROUND + 3: word_o = lp(u_wait(M_TREE));
      L_V_ROUND + 4: word_o = lp(u_jump(COND_SIGNING, 1'b0, L_VAS_SEED));
      L_V_ROUND + 5: word_o = lp(u_tree(TR_ROUND_SEED, TREG_SALT));
      L_V_ROUND + 6: word_o = lp(u_jump(COND_EQUAL, 1'b1, L_V_ROUND + 8));
      L_V_ROUND + 7: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB3));
      L_V_ROUND + 8: word_o = lp(u_wait(M_TREE));
      L_V_ROUND + 9:
      word_o = lp(u_shake(ABS_TREE_FF, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
      L_V_ROUND + 10: word_o = lp(u_tree(TR_EMIT_SEED_SALT, TREG_SALT));
      L_V_ROUND + 11: word_o = lp(u_tree(TR_CAPTURE, TREG_CMT1));
      L_V_ROUND + 12: word_o = lp(u_arith(AR_RESPONSE));
      L_V_ROUND + 13: word_o = lp(u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_EROUND));
      L_V_ROUND + 14: word_o = lp(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND));
      L_V_ROUND + 15:
      word_o = lp(
        u_shake(
          ABS_TREE_FF, DSEL_CROUND, SQZ_FIFO_Z, VAL_BUDGET_EROUND, SQZ_FIFO_P, VAL_BUDGET_UROUND)
      );
      L_V_ROUND + 16: word_o = lp(u_tree(TR_EMIT_SEED_SALT, TREG_SALT));
      L_V_ROUND + 17: word_o = lp(u_jump(COND_ALWAYS, 1'b0, L_V_LEAF));

      // unrevealed round: y, v and cmt_1 from the body, then cmt_0
      L_V_HIDDEN + 0: word_o = lp(u_wait(M_PACK));
      L_V_HIDDEN + 1: word_o = lp(u_arith(AR_VERIFY_ZERO));
      L_V_HIDDEN + 2: word_o = lp(u_parse(PK_PARSE_ELEMS, PDST_ARITH, 1'b0, VAL_N));
      L_V_HIDDEN + 3: word_o = lp(u_mat(MAT_LOAD_V));
      L_V_HIDDEN + 4: word_o = lp(u_parse(PK_PARSE_ELEMS, PDST_MAT, 1'b1, VAL_NV));
      L_V_HIDDEN + 5: word_o = lp(u_tree(TR_LOAD, TREG_CMT1));
      L_V_HIDDEN + 6: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2));
      L_V_HIDDEN + 7:
      word_o = lp(u_shake(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
      L_V_HIDDEN + 8:
      word_o = lp(u_emit(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2));

      // every round: Merkle leaf, cmt_1 into context 0, y into context 1
      L_V_LEAF + 0: word_o = lp(u_tree(TR_LEAF, TREG_SALT));
      L_V_LEAF + 1: word_o = lp(u_wait(M_TREE));
      L_V_LEAF + 2: word_o = lp(u_absorb(ABS_TREE, 2'd0));
      L_V_LEAF + 3: word_o = lp(u_tree(TR_EMIT, TREG_CMT1));
      L_V_LEAF + 4: word_o = lp(u_absorb(ABS_PACK, 2'd1));
      L_V_LEAF + 5: word_o = lp(u_emit(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));
      L_V_LEAF + 6: word_o = u_loop_next(L_V_ROUND);

      // digests and the final compare
      L_V_FINAL + 0:  word_o = u_finish(ABS_NONE, 2'd0);
      L_V_FINAL + 1:  word_o = u_tree(TR_CAPTURE, TREG_DIG_CMT1);
      L_V_FINAL + 2:  word_o = u_tree(TR_ROOT, TREG_SALT);
      L_V_FINAL + 3:  word_o = u_wait(M_TREE);
      L_V_FINAL + 4:  word_o = u_shake(ABS_TREE_FF, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_V_FINAL + 5:  word_o = u_tree(TR_EMIT_CMT_IN, TREG_SALT);
      L_V_FINAL + 6:  word_o = u_tree(TR_CAPTURE, TREG_CALC_CMT);
      L_V_FINAL + 7:  word_o = u_finish(ABS_TREE, 2'd1);
      L_V_FINAL + 8:  word_o = u_tree(TR_EMIT, TREG_DIG_CHALL1);
      L_V_FINAL + 9:  word_o = u_tree(TR_CAPTURE, TREG_CALC_CHALL2);
      L_V_FINAL + 10: word_o = u_wait(M_ALL & ~M_DMA);
      L_V_FINAL + 11: word_o = u_parse(PK_PARSE_END, PDST_DROP, 1'b0, VAL_ZERO);
      L_V_FINAL + 12: word_o = u_wait(M_PACK);
      L_V_FINAL + 13: word_o = u_tree(TR_COMPARE, TREG_SALT);
      L_V_FINAL + 14: word_o = u_wait(M_TREE | M_READ);
      L_V_FINAL + 15: word_o = u_jump(COND_INVALID, 1'b0, L_V_FINAL + 19);
      L_V_FINAL + 16: word_o = u_jump(COND_EQUAL, 1'b1, L_V_FINAL + 19);
      L_V_FINAL + 17: word_o = u_jump(COND_SIGNING, 1'b0, L_S_ACCEPT);
      L_V_FINAL + 18: word_o = u_end(ST_OK);
      L_V_FINAL + 19: word_o = u_jump(COND_SIGNING, 1'b0, L_CLEAN);
      L_V_FINAL + 20: word_o = u_end(ST_INVALID);

      // KEYGEN: seed_sk into the slot
      L_KEYGEN + 0: word_o = u_key(KEY_STORE_SK);
      L_KEYGEN + 1: word_o = u_rng(RNG_SEED_SK, RNG_TO_KEYS, VAL_LB2);
      L_KEYGEN + 2: word_o = u_wait(M_KEYS | M_RNG);

      // seed_e into the tree, seed_pk into the slot
      L_KEYGEN + 3: word_o = u_tree_sign_reg(TR_CAPTURE, TREG_SEED_E);
      L_KEYGEN + 4: word_o = u_key(KEY_READ_SK);
      L_KEYGEN + 5:
      word_o = u_shake_secret(ABS_KEY_SECRET, DSEL_C3T_P1, SQZ_TREE, VAL_LB2, SQZ_KEYS, VAL_LB2);
      L_KEYGEN + 6: word_o = u_key(KEY_STORE_SEEDPK);
      L_KEYGEN + 7: word_o = u_wait(M_KEYS | M_SHAKE | M_TREE);
      L_KEYGEN + 8: word_o = u_key(KEY_SELECT);
      L_KEYGEN + 9: word_o = u_wait(M_KEYS);

      // matrices from seed_pk
      L_KEYGEN + 10: word_o = u_jump(COND_VARIANT_G, 1'b1, L_K_EXPAND_V);
      L_KEYGEN + 11: word_o = u_mat(MAT_EXPAND_W);
      L_KEYGEN + 12: word_o = u_sample(SMP_FZ, SDST_MAT, VAL_W_ELEMS, VAL_BUDGET_W);
      L_KEYGEN + 13: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_KEYGEN + 14:
      word_o =
          u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_Z, VAL_BUDGET_W, SQZ_FIFO_P, VAL_BUDGET_V);
      L_KEYGEN + 15: word_o = u_key(KEY_READ_SEEDPK);
      L_KEYGEN + 16: word_o = u_mat(MAT_EXPAND_V);
      L_KEYGEN + 17: word_o = u_jump(COND_ALWAYS, 1'b0, L_K_TAG);

      L_K_EXPAND_V + 0: word_o = u_mat(MAT_EXPAND_V);
      L_K_EXPAND_V + 1: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_K_EXPAND_V + 2:
      word_o = u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_P, VAL_BUDGET_V, SQZ_NONE, VAL_ZERO);
      L_K_EXPAND_V + 3: word_o = u_key(KEY_READ_SEEDPK);

      L_K_TAG + 0: word_o = u_wait(M_MAT | M_SAMPLE | M_SHAKE | M_KEYS);
      L_K_TAG + 1: word_o = u_mat(MAT_TAG_SET);

      // e from seed_e, s into the slot
      L_K_TAG + 2: word_o = u_key(KEY_STORE_S);
      L_K_TAG + 3: word_o = u_arith(AR_KEYGEN_SYN);
      L_K_TAG + 4: word_o = u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_E);
      L_K_TAG + 5:
      word_o = u_shake_secret(ABS_TREE, DSEL_C3T_P3, SQZ_FIFO_Z, VAL_BUDGET_E, SQZ_NONE, VAL_ZERO);
      L_K_TAG + 6: word_o = u_tree_sign_reg(TR_EMIT, TREG_SEED_E);
      L_K_TAG + 7: word_o = u_wait(M_ALL & ~M_DMA);

      // public key out, complete once every write response is in
      L_K_TAG + 8:  word_o = u_write(ADDR_PK, VAL_PK_BYTES);
      L_K_TAG + 9:  word_o = u_emit_dma(SEC_KEY_SEEDPK, VAL_LB2, SEC_KEY_S, VAL_N_MINUS_K);
      L_K_TAG + 10: word_o = u_key(KEY_EMIT_PK);
      L_K_TAG + 11: word_o = u_wait(M_WRITE | M_PACK | M_KEYS);

      // slot valid, e and seed_e gone
      L_K_TAG + 12: word_o = u_key(KEY_COMMIT_SIGN);
      L_K_TAG + 13: word_o = u_mat(MAT_CLEAR);
      L_K_TAG + 14: word_o = u_tree_sign(TR_CLEAR);
      L_K_TAG + 15: word_o = u_end(ST_OK);

      // clean-up of a KEYGEN or IMPORT_PK that did not finish
      L_K_CLEAN + 0: word_o = u_key(KEY_ZEROIZE);
      L_K_CLEAN + 1: word_o = u_jump(COND_ALWAYS, 1'b0, L_S_CLEAN);

      // SIGN: key select and matrix cache
      L_SIGN + 0: word_o = u_key(KEY_SELECT);
      L_SIGN + 1: word_o = u_wait(M_KEYS);
      L_SIGN + 2: word_o = u_mat(MAT_TAG_CHECK);
      L_SIGN + 3: word_o = u_wait(M_MAT);
      L_SIGN + 4: word_o = u_jump(COND_TAG_HIT, 1'b0, L_S_SECRET);
      L_SIGN + 5: word_o = u_jump(COND_VARIANT_G, 1'b1, L_S_EXPAND_V);
      L_SIGN + 6: word_o = u_mat(MAT_EXPAND_W);
      L_SIGN + 7: word_o = u_sample(SMP_FZ, SDST_MAT, VAL_W_ELEMS, VAL_BUDGET_W);
      L_SIGN + 8: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_SIGN + 9:
      word_o =
          u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_Z, VAL_BUDGET_W, SQZ_FIFO_P, VAL_BUDGET_V);
      L_SIGN + 10: word_o = u_key(KEY_READ_SEEDPK);
      L_SIGN + 11: word_o = u_mat(MAT_EXPAND_V);
      L_SIGN + 12: word_o = u_jump(COND_ALWAYS, 1'b0, L_S_TAG);

      L_S_EXPAND_V + 0: word_o = u_mat(MAT_EXPAND_V);
      L_S_EXPAND_V + 1: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_S_EXPAND_V + 2:
      word_o = u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_P, VAL_BUDGET_V, SQZ_NONE, VAL_ZERO);
      L_S_EXPAND_V + 3: word_o = u_key(KEY_READ_SEEDPK);

      L_S_TAG + 0: word_o = u_wait(M_MAT | M_SAMPLE | M_SHAKE | M_KEYS);
      L_S_TAG + 1: word_o = u_mat(MAT_TAG_SET);

      // a SIGN from a parked presign goes on at the message digest, with the
      // matrices of its own key in the bank
      L_S_SECRET + 0: word_o = u_jump(COND_USE_PRESIGN, 1'b0, L_S_MSG);

      // seed_e, then e into cel_mat; the syndrome is dropped
      L_S_SECRET + 1: word_o = u_tree_sign_reg(TR_CAPTURE, TREG_SEED_E);
      L_S_SECRET + 2: word_o = u_key(KEY_READ_SK);
      L_S_SECRET + 3:
      word_o = u_shake_secret(ABS_KEY_SECRET, DSEL_C3T_P1, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_S_SECRET + 4: word_o = u_wait(M_KEYS | M_SHAKE | M_TREE | M_MAT);
      L_S_SECRET + 5: word_o = u_arith(AR_KEYGEN_SYN);
      L_S_SECRET + 6: word_o = u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_E);
      L_S_SECRET + 7:
      word_o = u_shake_secret(ABS_TREE, DSEL_C3T_P3, SQZ_FIFO_Z, VAL_BUDGET_E, SQZ_NONE, VAL_ZERO);
      L_S_SECRET + 8: word_o = u_tree_sign_reg(TR_EMIT, TREG_SEED_E);

      // root seed and salt, seed tree
      L_S_SECRET + 9:  word_o = u_tree_sign_reg(TR_LOAD, TREG_SEED);
      L_S_SECRET + 10: word_o = u_rng(RNG_SEED, RNG_TO_TREE, VAL_LB);
      L_S_SECRET + 11: word_o = u_tree_sign_reg(TR_LOAD, TREG_SALT);
      L_S_SECRET + 12: word_o = u_rng(RNG_SALT, RNG_TO_TREE, VAL_LB2);
      L_S_SECRET + 13: word_o = u_wait(M_ALL & ~M_DMA);
      L_S_SECRET + 14: word_o = u_tree_sign(TR_SEED_LEAVES);
      L_S_SECRET + 15: word_o = u_loop_start();

      // first loop: round i is squeezed while round i - 1 is committed
      L_S_ROUND + 0: word_o = lp(u_arith(AR_COMMIT));
      L_S_ROUND + 1: word_o = lp(u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_EROUND));
      L_S_ROUND + 2: word_o = lp(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND));
      L_S_ROUND + 3: word_o = lp(u_tree_sign(TR_ROUND_SEED));
      L_S_ROUND + 4:
      word_o = lp(
        u_shake_secret(
          ABS_TREE_FF, DSEL_CROUND, SQZ_FIFO_Z, VAL_BUDGET_EROUND, SQZ_FIFO_P, VAL_BUDGET_UROUND)
      );
      L_S_ROUND + 5: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
      L_S_ROUND + 6:
      word_o = lp(u_shake_secret(ABS_TREE_FF, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
      L_S_ROUND + 7: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
      L_S_ROUND + 8: word_o = lp(u_tree_sign_reg(TR_CAPTURE, TREG_CMT1));
      L_S_ROUND + 9: word_o = lp(sec(u_absorb(ABS_TREE, 2'd0)));
      L_S_ROUND + 10: word_o = lp(u_tree_sign_reg(TR_EMIT, TREG_CMT1));
      L_S_ROUND + 11: word_o = lp(u_jump(COND_FIRST_ROUND, 1'b0, L_S_ROUND + 15));
      L_S_ROUND + 12: word_o = lp(prev(u_tree_sign(TR_LEAF)));
      L_S_ROUND + 13:
      word_o =
          lp(prev(u_shake_secret(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO)));
      L_S_ROUND + 14:
      word_o = lp(u_emit_sign(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2));
      L_S_ROUND + 15: word_o = u_loop_next(L_S_ROUND);

      // cmt_0 of the last round, Merkle root, dig_cmt1 and dig_cmt
      L_S_LAST + 0: word_o = u_tree_sign(TR_LEAF);
      L_S_LAST + 1:
      word_o = u_shake_secret(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_S_LAST + 2:
      word_o = u_emit_sign(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2);
      L_S_LAST + 3: word_o = u_tree_sign(TR_TREE_ROOT);
      L_S_LAST + 4: word_o = u_wait(M_TREE | M_SHAKE | M_PACK | M_ARITH | M_SAMPLE);
      L_S_LAST + 5: word_o = sec(u_finish(ABS_NONE, 2'd0));
      L_S_LAST + 6: word_o = u_tree_sign_reg(TR_CAPTURE, TREG_DIG_CMT1);
      L_S_LAST + 7:
      word_o = u_shake_secret(ABS_TREE_FF, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_S_LAST + 8: word_o = u_tree_sign(TR_EMIT_CMT_IN);
      L_S_LAST + 9: word_o = u_tree_sign_reg(TR_CAPTURE, TREG_DIG_CMT);
      L_S_LAST + 10: word_o = u_jump(COND_PRESIGN, 1'b0, L_S_PARK);

      // message digest, dig_chall1 and chall1
      L_S_MSG + 0: word_o = u_tree_sign_reg(TR_CAPTURE, TREG_DIG_MSG);
      L_S_MSG + 1: word_o = u_jump(COND_MSG_EMPTY, 1'b0, L_S_EMPTY);
      L_S_MSG + 2: word_o = u_shake(ABS_DMA, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_S_MSG + 3: word_o = u_read(ADDR_MSG, VAL_MSG_LEN, RDST_SHAKE);
      L_S_MSG + 4: word_o = u_jump(COND_ALWAYS, 1'b0, L_S_CHALL);

      L_S_EMPTY + 0: word_o = u_shake(ABS_NONE, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);

      L_S_CHALL + 0:
      word_o = u_shake_secret(ABS_TREE, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_S_CHALL + 1: word_o = u_tree_sign(TR_EMIT_CHALL1_IN);
      L_S_CHALL + 2: word_o = u_tree_sign_reg(TR_CAPTURE, TREG_DIG_CHALL1);
      L_S_CHALL + 3: word_o = u_arith(AR_CHALL1_LOAD);
      L_S_CHALL + 4: word_o = u_sample(SMP_FP_STAR, SDST_ARITH, VAL_T, VAL_BUDGET_C1);
      L_S_CHALL + 5:
      word_o = u_shake_secret(ABS_TREE, DSEL_C3T_M1, SQZ_FIFO_P, VAL_BUDGET_C1, SQZ_NONE, VAL_ZERO);
      L_S_CHALL + 6: word_o = u_tree_sign_reg(TR_EMIT, TREG_DIG_CHALL1);
      L_S_CHALL + 7: word_o = u_loop_start();

      // second loop: y[i - 1] into dig_chall2 while round i is squeezed
      L_S_RESP + 0: word_o = lp(u_arith(AR_RESPONSE_STORED));
      L_S_RESP + 1: word_o = lp(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND));
      L_S_RESP + 2: word_o = lp(u_tree_sign(TR_ROUND_SEED));
      L_S_RESP + 3:
      word_o = lp(
        u_shake_secret(
          ABS_TREE_FF, DSEL_CROUND, SQZ_DISCARD, VAL_BUDGET_EROUND, SQZ_FIFO_P, VAL_BUDGET_UROUND)
      );
      L_S_RESP + 4: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
      L_S_RESP + 5: word_o = lp(u_jump(COND_FIRST_ROUND, 1'b0, L_S_RESP + 8));
      L_S_RESP + 6: word_o = lp(prev(sec(u_absorb(ABS_PACK, 2'd1))));
      L_S_RESP + 7:
      word_o = lp(u_emit_sign(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));
      L_S_RESP + 8: word_o = u_loop_next(L_S_RESP);

      // y of the last round, dig_chall2, chall2 and the reference tree
      L_S_CHALL2 + 0: word_o = sec(u_absorb(ABS_PACK, 2'd1));
      L_S_CHALL2 + 1:
      word_o = u_emit_sign(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO);
      L_S_CHALL2 + 2: word_o = sec(u_finish(ABS_TREE, 2'd1));
      L_S_CHALL2 + 3: word_o = u_tree_sign_reg(TR_EMIT, TREG_DIG_CHALL1);
      L_S_CHALL2 + 4: word_o = u_tree_sign_reg(TR_CAPTURE, TREG_DIG_CHALL2);
      L_S_CHALL2 + 5: word_o = u_sample(SMP_CHALL2, SDST_ARITH, VAL_T, VAL_BUDGET_C2);
      L_S_CHALL2 + 6:
      word_o = u_shake_secret(ABS_TREE, DSEL_C3T, SQZ_FIFO_C, VAL_BUDGET_C2, SQZ_NONE, VAL_ZERO);
      L_S_CHALL2 + 7: word_o = u_tree_sign_reg(TR_EMIT, TREG_DIG_CHALL2);
      L_S_CHALL2 + 8: word_o = u_wait(M_ALL & ~M_DMA);
      L_S_CHALL2 + 9: word_o = u_tree_sign(TR_REF_BUILD);

      // header
      L_S_CHALL2 + 10: word_o = u_write(ADDR_SIG, VAL_LB6);
      L_S_CHALL2 + 11: word_o = u_out_sign(SEC_SALT, VAL_LB2, SEC_TREE, VAL_LB2, SEC_TREE, VAL_LB2);
      L_S_CHALL2 + 12: word_o = u_tree_out(TR_EMIT, TREG_DIG_CMT);
      L_S_CHALL2 + 13: word_o = u_tree_out(TR_EMIT, TREG_DIG_CHALL2);
      L_S_CHALL2 + 14: word_o = u_cursor(1'b1, VAL_LB6);
      L_S_CHALL2 + 15: word_o = u_loop_start();

      // body: y, v and cmt_1 of every hidden round, the Merkle half of every node pair
      L_S_OUT + 0: word_o = lp(u_jump(COND_REVEALED, 1'b0, L_S_OUT_NODE));
      L_S_OUT + 1: word_o = lp(u_wait(M_TREE));
      L_S_OUT + 2: word_o = lp(u_tree_hidden(TR_COVER_QUERY));
      L_S_OUT + 3: word_o = lp(u_wait(M_TREE));
      L_S_OUT + 4: word_o = lp(u_arith(AR_RESPONSE_STORED));
      L_S_OUT + 5: word_o = lp(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND));
      L_S_OUT + 6: word_o = lp(u_tree_sign(TR_ROUND_SEED));
      L_S_OUT + 7:
      word_o = lp(
        u_shake_secret(
          ABS_TREE_FF, DSEL_CROUND, SQZ_DISCARD, VAL_BUDGET_EROUND, SQZ_FIFO_P, VAL_BUDGET_UROUND)
      );
      L_S_OUT + 8: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
      L_S_OUT + 9:
      word_o = lp(u_shake_secret(ABS_TREE_FF, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
      L_S_OUT + 10: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
      L_S_OUT + 11: word_o = lp(u_tree_sign_reg(TR_CAPTURE, TREG_CMT1));
      L_S_OUT + 12: word_o = lp(u_write(ADDR_CURSOR, VAL_RESP_BYTES));
      L_S_OUT + 13:
      word_o = lp(u_out_sign(SEC_ARITH_Y, VAL_N, SEC_MAT_V, VAL_NV, SEC_TREE, VAL_LB2));
      L_S_OUT + 14: word_o = lp(u_tree_out(TR_EMIT, TREG_CMT1));
      L_S_OUT + 15: word_o = lp(u_cursor(1'b0, VAL_RESP_BYTES));
      L_S_OUT + 16: word_o = lp(u_jump(COND_ALWAYS, 1'b0, L_S_OUT_NEXT));

      L_S_OUT_NODE + 0: word_o = lp(u_wait(M_TREE));
      L_S_OUT_NODE + 1: word_o = lp(u_tree_sign(TR_COVER_QUERY));
      L_S_OUT_NODE + 2: word_o = lp(u_wait(M_TREE));
      L_S_OUT_NODE + 3: word_o = lp(u_jump(COND_EQUAL, 1'b1, L_S_OUT_NEXT));
      L_S_OUT_NODE + 4: word_o = lp(u_write(ADDR_CURSOR_LB, VAL_LB2));
      L_S_OUT_NODE + 5:
      word_o = lp(u_out_sign(SEC_TREE, VAL_LB2, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));
      L_S_OUT_NODE + 6: word_o = lp(u_tree_out(TR_EMIT_BODY, TREG_DIG_CMT0));
      L_S_OUT_NODE + 7: word_o = lp(u_cursor(1'b0, VAL_LB3));

      L_S_OUT_NEXT + 0: word_o = u_loop_next(L_S_OUT);

      // zero tail, then the seed half of every node pair
      L_S_TAIL + 0: word_o = u_jump(COND_TAIL_EMPTY, 1'b0, L_S_TAIL + 2);
      L_S_TAIL + 1: word_o = u_write_zero(ADDR_CURSOR, VAL_SIG_TAIL);
      L_S_TAIL + 2: word_o = u_jump(COND_VERIFY_AFTER, 1'b0, L_S_VAS);
      L_S_TAIL + 3: word_o = u_cursor(1'b1, VAL_LB6);
      L_S_TAIL + 4: word_o = u_loop_start();

      L_S_PATH + 0: word_o = lp(u_jump(COND_REVEALED, 1'b0, L_S_PATH + 3));
      L_S_PATH + 1: word_o = lp(u_cursor(1'b0, VAL_RESP_BYTES));
      L_S_PATH + 2: word_o = lp(u_jump(COND_ALWAYS, 1'b0, L_S_PATH_NEXT));
      L_S_PATH + 3: word_o = lp(u_wait(M_TREE));
      L_S_PATH + 4: word_o = lp(u_tree_sign(TR_COVER_QUERY));
      L_S_PATH + 5: word_o = lp(u_wait(M_TREE));
      L_S_PATH + 6: word_o = lp(u_jump(COND_EQUAL, 1'b1, L_S_PATH_NEXT));
      L_S_PATH + 7: word_o = lp(u_write(ADDR_CURSOR, VAL_LB));
      L_S_PATH + 8:
      word_o = lp(u_out_sign(SEC_TREE, VAL_LB, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));
      L_S_PATH + 9: word_o = lp(u_tree_out(TR_EMIT_BODY, TREG_SEED));
      L_S_PATH + 10: word_o = lp(u_cursor(1'b0, VAL_LB3));

      L_S_PATH_NEXT + 0: word_o = u_loop_next(L_S_PATH);

      // working memory cleared before the completion
      L_S_DONE + 0: word_o = u_wait(M_ALL);
      L_S_DONE + 1: word_o = u_mat(MAT_CLEAR);
      L_S_DONE + 2: word_o = u_tree_sign(TR_CLEAR);
      L_S_DONE + 3: word_o = u_arith(AR_CLEAR);
      L_S_DONE + 4: word_o = u_end(ST_OK);

      // clean-up of a signing job: the bytes written are overwritten with zeros
      L_S_CLEAN + 0: word_o = u_jump(COND_SIGNING, 1'b1, L_CLEAN + 3);
      L_S_CLEAN + 1: word_o = u_arith(AR_CLEAR);
      L_S_CLEAN + 2: word_o = u_jump(COND_WRITTEN, 1'b1, L_CLEAN + 3);
      L_S_CLEAN + 3: word_o = u_write_zero(ADDR_SIG, VAL_SIG_BYTES);
      L_S_CLEAN + 4: word_o = u_wait(M_WRITE);
      L_S_CLEAN + 5: word_o = u_jump(COND_ALWAYS, 1'b0, L_CLEAN + 3);

      // A KEYGEN or IMPORT_PK always zeroizes its slot. A signing job zeroizes
      // its slot after a fault or an abort, and keeps it after BUS_ERROR or NO_ENTROPY.
      // A job register that fails its parity names no slot or buffer that can
      // be trusted, so only the working memories are cleared.
      L_SLOT_CLEAN + 0: word_o = u_jump(COND_JOB_BAD, 1'b0, L_CLEAN + 3);
      L_SLOT_CLEAN + 1: word_o = u_jump(COND_SIGNING, 1'b1, L_K_CLEAN);
      L_SLOT_CLEAN + 2: word_o = u_jump(COND_KEEP_SLOT, 1'b0, L_S_CLEAN);
      L_SLOT_CLEAN + 3: word_o = u_jump(COND_ALWAYS, 1'b0, L_K_CLEAN);

      // working memory of a presign discarded while no job runs
      L_SCRUB + 0: word_o = u_mat(MAT_CLEAR);
      L_SCRUB + 1: word_o = u_tree_sign(TR_CLEAR);
      L_SCRUB + 2: word_o = u_end(ST_OK);

      // slot of a KEYGEN or IMPORT_PK that the job queue ended with BUS_ERROR
      L_REVOKE + 0: word_o = u_key(KEY_ZEROIZE);
      L_REVOKE + 1: word_o = u_end(ST_OK);

      // PRESIGN parks with everything up to dig_cmt in place
      L_S_PARK + 0: word_o = u_end(ST_OK);

      // Verify after sign re-expands the matrices and reads the signature
      // back once every write has its response. It reads no message byte:
      // dig_chall1 takes the SIGN's own dig_msg from the Sign side, and the
      // VERIFY program goes on from there. A rejection ends as a fault.
      L_S_VAS + 0: word_o = u_wait(M_ALL);
      L_S_VAS + 1: word_o = u_mat(MAT_TAG_CLEAR);
      L_S_VAS + 2: word_o = u_key(KEY_SELECT);
      L_S_VAS + 3: word_o = u_jump(COND_VARIANT_G, 1'b1, L_VAS_EXPAND_V);
      L_S_VAS + 4: word_o = u_mat(MAT_EXPAND_W);
      L_S_VAS + 5: word_o = u_sample(SMP_FZ, SDST_MAT, VAL_W_ELEMS, VAL_BUDGET_W);
      L_S_VAS + 6: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_S_VAS + 7:
      word_o =
          u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_Z, VAL_BUDGET_W, SQZ_FIFO_P, VAL_BUDGET_V);
      L_S_VAS + 8: word_o = u_key(KEY_READ_SEEDPK);
      L_S_VAS + 9: word_o = u_mat(MAT_EXPAND_V);
      L_S_VAS + 10: word_o = u_jump(COND_ALWAYS, 1'b0, L_VAS_TAG);

      L_VAS_EXPAND_V + 0: word_o = u_mat(MAT_EXPAND_V);
      L_VAS_EXPAND_V + 1: word_o = u_sample(SMP_FP, SDST_MAT, VAL_V_ELEMS, VAL_BUDGET_V);
      L_VAS_EXPAND_V + 2:
      word_o = u_shake(ABS_KEY_PUBLIC, DSEL_C3T_P2, SQZ_FIFO_P, VAL_BUDGET_V, SQZ_NONE, VAL_ZERO);
      L_VAS_EXPAND_V + 3: word_o = u_key(KEY_READ_SEEDPK);

      L_VAS_TAG + 0: word_o = u_wait(M_MAT | M_SAMPLE | M_SHAKE | M_KEYS);
      L_VAS_TAG + 1: word_o = u_mat(MAT_TAG_SET);

      // s row and signature header as in VERIFY, then dig_chall1
      L_VAS_HEADER + 0:  word_o = u_mat(MAT_LOAD_S);
      L_VAS_HEADER + 1:  word_o = u_key(KEY_READ_S);
      L_VAS_HEADER + 2:  word_o = u_tree(TR_LOAD, TREG_SALT);
      L_VAS_HEADER + 3:  word_o = u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2);
      L_VAS_HEADER + 4:  word_o = u_read(ADDR_SIG, VAL_LB6, RDST_PACK);
      L_VAS_HEADER + 5:  word_o = u_tree(TR_LOAD, TREG_DIG_CMT);
      L_VAS_HEADER + 6:  word_o = u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2);
      L_VAS_HEADER + 7:  word_o = u_tree(TR_LOAD, TREG_DIG_CHALL2);
      L_VAS_HEADER + 8:  word_o = u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2);
      L_VAS_HEADER + 9:  word_o = u_shake(ABS_TREE, DSEL_H0, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
      L_VAS_HEADER + 10: word_o = u_tree_own_msg(TR_EMIT_CHALL1_IN);
      L_VAS_HEADER + 11: word_o = u_jump(COND_ALWAYS, 1'b0, L_V_CHALL + 2);

      // path seed of a cover node from the Sign-side seed tree
      L_VAS_SEED + 0: word_o = lp(u_jump(COND_EQUAL, 1'b1, L_VAS_SEED + 4));
      L_VAS_SEED + 1: word_o = lp(u_tree_path(TR_EMIT_BODY, TREG_SEED));
      L_VAS_SEED + 2: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_DROP, 1'b0, VAL_LB));
      L_VAS_SEED + 3: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2));
      L_VAS_SEED + 4: word_o = lp(u_tree(TR_ROUND_SEED, TREG_SALT));
      L_VAS_SEED + 5: word_o = lp(u_jump(COND_ALWAYS, 1'b0, L_V_ROUND + 8));

      default: begin
        word_o = '0;
        word_o.kind = UOP_TRAP;
      end
    endcase

    // ROUND PAIRS
    // With two paths the three round loops of Sign and Verify run over pairs
    // (round 2j on path 0, 2j + 1 on path 1). Each loop start of the one-path
    // table becomes a jump to its paired loop, which returns to the word after
    // the one-path loop. Every other word is the one-path table's.
    if (PATHS > 1) begin
      case (int'(addr_i))
        L_S_SECRET + 15: word_o = u_jump(COND_ALWAYS, 1'b0, L_P_SIGN);
        L_S_CHALL + 7:   word_o = u_jump(COND_ALWAYS, 1'b0, L_P_RESP);
        L_V_CHALL + 13:  word_o = u_jump(COND_ALWAYS, 1'b0, L_P_VERIFY);

        // First loop. Each core squeezes its round first and hashes cmt_0 of
        // an older round last, so a product never waits for a cmt_0 hash.
        // Core 0 takes cmt_0 of round a - 2 in the pair, core 1 that of
        // round b - 4, and the tree reads each digest a pair later, after
        // the next seeds, so it never holds a seed back behind a hash.
        L_P_SIGN + 0: word_o = u_loop_pairs();
        L_P_SIGN + 1: word_o = lp(u_tree_sign(TR_ROUND_SEED));
        L_P_SIGN + 2: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
        L_P_SIGN + 3: word_o = lp(u_arith(AR_COMMIT));
        L_P_SIGN + 4: word_o = lp(u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_EROUND));
        L_P_SIGN + 5: word_o = lp(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND));
        L_P_SIGN + 6:
        word_o = lp(
          u_shake_secret(
            ABS_TREE_FF, DSEL_CROUND, SQZ_FIFO_Z, VAL_BUDGET_EROUND, SQZ_FIFO_P, VAL_BUDGET_UROUND)
        );
        L_P_SIGN + 7: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
        L_P_SIGN + 8: word_o = lp(back2(u_jump(COND_FIRST_ROUND, 1'b0, L_P_SIGN + 12)));
        L_P_SIGN + 9: word_o = lp(back2(u_tree_sign(TR_LEAF)));
        L_P_SIGN + 10:
        word_o = lp(back2(p1(u_emit_sign(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT,
                                         VAL_LB2))));
        L_P_SIGN + 11:
        word_o = lp(back2(p1(u_shake_secret(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE,
                                            VAL_ZERO))));
        L_P_SIGN + 12: word_o = lp(u_jump(COND_FIRST_ROUND, 1'b0, L_P_SIGN + 16));
        L_P_SIGN + 13: word_o = lp(prev(p1(u_tree_sign_reg(TR_CAPTURE, TREG_CMT1))));
        L_P_SIGN + 14: word_o = lp(back2(u_jump(COND_FIRST_ROUND, 1'b0, L_P_SIGN + 16)));
        L_P_SIGN + 15: word_o = lp(back2(p1(u_tree_sign(TR_LEAF))));
        L_P_SIGN + 16: word_o = lp(p1(u_tree_sign(TR_ROUND_SEED)));
        L_P_SIGN + 17: word_o = lp(p1(u_tree_sign(TR_EMIT_SEED_SALT)));
        L_P_SIGN + 18: word_o = lp(p1(u_arith(AR_COMMIT)));
        L_P_SIGN + 19: word_o = lp(p1(u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_EROUND)));
        L_P_SIGN + 20: word_o = lp(p1(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND)));
        L_P_SIGN + 21:
        word_o = lp(
          p1(
            u_shake_secret(
              ABS_TREE_FF,
              DSEL_CROUND,
              SQZ_FIFO_Z,
              VAL_BUDGET_EROUND,
              SQZ_FIFO_P,
              VAL_BUDGET_UROUND))
        );
        L_P_SIGN + 22: word_o = lp(p1(u_tree_sign(TR_EMIT_SEED_SALT)));
        L_P_SIGN + 23:
        word_o =
            lp(u_shake_secret(ABS_TREE_FF, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
        L_P_SIGN + 24: word_o = lp(u_tree_sign_reg(TR_CAPTURE, TREG_CMT1));
        L_P_SIGN + 25: word_o = lp(u_jump(COND_FIRST_ROUND, 1'b0, L_P_SIGN + 28));
        L_P_SIGN + 26: word_o = lp(prev(h1(sec(u_absorb(ABS_TREE, 2'd0)))));
        L_P_SIGN + 27: word_o = lp(prev(p1(u_tree_sign_reg(TR_EMIT, TREG_CMT1))));
        L_P_SIGN + 28: word_o = lp(sec(u_absorb(ABS_TREE, 2'd0)));
        L_P_SIGN + 29: word_o = lp(u_tree_sign_reg(TR_EMIT, TREG_CMT1));
        L_P_SIGN + 30: word_o = lp(u_jump(COND_FIRST_ROUND, 1'b0, L_P_SIGN + 33));
        L_P_SIGN + 31:
        word_o =
            lp(prev(u_emit_sign(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2)));
        L_P_SIGN + 32:
        word_o =
            lp(prev(u_shake_secret(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO)));
        L_P_SIGN + 33:
        word_o =
            lp(p1(u_shake_secret(ABS_TREE_FF, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO)));
        // The last pair hashes cmt_0 of round b - 2 inside the loop, so
        // after the loop each core owes only the hashes of its own round.
        L_P_SIGN + 34: word_o = lp(u_jump(COND_LAST_PAIR, 1'b1, L_P_SIGN + 37));
        L_P_SIGN + 35:
        word_o = lp(prev(p1(u_emit_sign(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT,
                                        VAL_LB2))));
        L_P_SIGN + 36:
        word_o = lp(
            prev(p1(u_shake_secret(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO))));
        L_P_SIGN + 37: word_o = u_loop_next(L_P_SIGN + 1);

        // What the pair after the last would take: cmt_1 of round b, the
        // leaves not yet taken of the last two pairs, cmt_0 of the last pair
        // and cmt_1 of round b into context 0. The rounds of the pair before
        // the last are two rounds back here.
        L_P_SIGN_LAST + 0: word_o = p1(u_tree_sign_reg(TR_CAPTURE, TREG_CMT1));
        L_P_SIGN_LAST + 1: word_o = back2(u_jump(COND_FIRST_ROUND, 1'b0, L_P_SIGN_LAST + 4));
        L_P_SIGN_LAST + 2: word_o = back2(u_tree_sign(TR_LEAF));
        L_P_SIGN_LAST + 3: word_o = back2(p1(u_tree_sign(TR_LEAF)));
        L_P_SIGN_LAST + 4:
        word_o = u_emit_sign(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2);
        L_P_SIGN_LAST + 5:
        word_o = u_shake_secret(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO);
        L_P_SIGN_LAST + 6: word_o = u_tree_sign(TR_LEAF);
        L_P_SIGN_LAST + 7:
        word_o = p1(u_emit_sign(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2));
        L_P_SIGN_LAST + 8:
        word_o = p1(u_shake_secret(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
        L_P_SIGN_LAST + 9: word_o = p1(u_tree_sign(TR_LEAF));
        L_P_SIGN_LAST + 10: word_o = h1(sec(u_absorb(ABS_TREE, 2'd0)));
        L_P_SIGN_LAST + 11: word_o = p1(u_tree_sign_reg(TR_EMIT, TREG_CMT1));
        L_P_SIGN_LAST + 12: word_o = u_jump(COND_ALWAYS, 1'b0, L_S_LAST + 3);

        // Second loop. Both cores squeeze their round's u' ahead of cel_arith
        // and both products are issued before core 0 takes y of the previous
        // pair into context 1, so the product of round b never waits behind
        // those absorbs.
        L_P_RESP + 0: word_o = u_loop_pairs();
        L_P_RESP + 1: word_o = lp(u_tree_sign(TR_ROUND_SEED));
        L_P_RESP + 2:
        word_o = lp(
          u_shake_secret(
            ABS_TREE_FF, DSEL_CROUND, SQZ_DISCARD, VAL_BUDGET_EROUND, SQZ_FIFO_P, VAL_BUDGET_UROUND)
        );
        L_P_RESP + 3: word_o = lp(u_tree_sign(TR_EMIT_SEED_SALT));
        L_P_RESP + 4: word_o = lp(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND));
        L_P_RESP + 5: word_o = lp(p1(u_tree_sign(TR_ROUND_SEED)));
        L_P_RESP + 6:
        word_o = lp(
          p1(
            u_shake_secret(
              ABS_TREE_FF,
              DSEL_CROUND,
              SQZ_DISCARD,
              VAL_BUDGET_EROUND,
              SQZ_FIFO_P,
              VAL_BUDGET_UROUND))
        );
        L_P_RESP + 7: word_o = lp(p1(u_tree_sign(TR_EMIT_SEED_SALT)));
        L_P_RESP + 8: word_o = lp(p1(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND)));
        L_P_RESP + 9: word_o = lp(u_arith(AR_RESPONSE_STORED));
        L_P_RESP + 10: word_o = lp(p1(u_arith(AR_RESPONSE_STORED)));
        L_P_RESP + 11: word_o = lp(u_jump(COND_FIRST_ROUND, 1'b0, L_P_RESP + 16));
        L_P_RESP + 12: word_o = lp(prev(sec(u_absorb(ABS_PACK, 2'd1))));
        L_P_RESP + 13:
        word_o = lp(u_emit_sign(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));
        L_P_RESP + 14: word_o = lp(prev(h1(sec(u_absorb(ABS_PACK, 2'd1)))));
        L_P_RESP + 15:
        word_o =
            lp(prev(h1(u_emit_sign(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO))));
        L_P_RESP + 16: word_o = u_loop_next(L_P_RESP + 1);

        // y of the last pair
        L_P_RESP_LAST + 0: word_o = sec(u_absorb(ABS_PACK, 2'd1));
        L_P_RESP_LAST + 1:
        word_o = u_emit_sign(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO);
        L_P_RESP_LAST + 2: word_o = h1(sec(u_absorb(ABS_PACK, 2'd1)));
        L_P_RESP_LAST + 3:
        word_o = h1(u_emit_sign(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));
        L_P_RESP_LAST + 4: word_o = u_jump(COND_ALWAYS, 1'b0, L_S_CHALL2 + 2);

        // Verify loop: round 2j, round 2j + 1, y[2j] into context 1, both
        // cmt_1 into context 0, y[2j + 1] into context 1, then the leaves.
        L_P_VERIFY + 0: word_o = u_loop_pairs();

        // revealed round 2j, its seeds expanded on core 1
        L_P_V_SEED + 0: word_o = lp(u_jump(COND_REVEALED, 1'b1, L_P_V_HIDDEN));
        L_P_V_SEED + 1: word_o = lp(u_wait(M_TREE));
        L_P_V_SEED + 2: word_o = lp(u_tree(TR_COVER_QUERY, TREG_SALT));
        L_P_V_SEED + 3: word_o = lp(u_wait(M_TREE));
        L_P_V_SEED + 4: word_o = lp(u_jump(COND_SIGNING, 1'b0, L_P_VAS));
        L_P_V_SEED + 5: word_o = lp(u_tree(TR_ROUND_SEED, TREG_SALT));
        L_P_V_SEED + 6: word_o = lp(u_jump(COND_EQUAL, 1'b1, L_P_V_SEED + 8));
        L_P_V_SEED + 7: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB3));
        L_P_V_SEED + 8:
        word_o = lp(u_shake(ABS_TREE_FF, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
        L_P_V_SEED + 9: word_o = lp(u_tree(TR_EMIT_SEED_SALT, TREG_SALT));
        L_P_V_SEED + 10: word_o = lp(u_tree(TR_CAPTURE, TREG_CMT1));
        L_P_V_SEED + 11: word_o = lp(u_arith(AR_RESPONSE));
        L_P_V_SEED + 12: word_o = lp(u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_EROUND));
        L_P_V_SEED + 13: word_o = lp(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND));
        L_P_V_SEED + 14:
        word_o = lp(
          u_shake(
            ABS_TREE_FF, DSEL_CROUND, SQZ_FIFO_Z, VAL_BUDGET_EROUND, SQZ_FIFO_P, VAL_BUDGET_UROUND)
        );
        L_P_V_SEED + 15: word_o = lp(u_tree(TR_EMIT_SEED_SALT, TREG_SALT));
        // the leaf takes the cover node's Merkle value before round 2j + 1 loads another
        L_P_V_SEED + 16: word_o = lp(u_tree(TR_LEAF, TREG_SALT));
        L_P_V_SEED + 17: word_o = lp(u_jump(COND_ALWAYS, 1'b0, L_P_V_SEED1));

        // unrevealed round 2j: y, v and cmt_1 from the body, cmt_0 on core 0
        L_P_V_HIDDEN + 0: word_o = lp(u_wait(M_PACK));
        L_P_V_HIDDEN + 1: word_o = lp(u_arith(AR_VERIFY_ZERO));
        L_P_V_HIDDEN + 2: word_o = lp(u_parse(PK_PARSE_ELEMS, PDST_ARITH, 1'b0, VAL_N));
        L_P_V_HIDDEN + 3: word_o = lp(u_mat(MAT_LOAD_V));
        L_P_V_HIDDEN + 4: word_o = lp(u_parse(PK_PARSE_ELEMS, PDST_MAT, 1'b1, VAL_NV));
        L_P_V_HIDDEN + 5: word_o = lp(u_tree(TR_LOAD, TREG_CMT1));
        L_P_V_HIDDEN + 6: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2));
        L_P_V_HIDDEN + 7:
        word_o = lp(u_shake(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO));
        L_P_V_HIDDEN + 8:
        word_o = lp(u_emit(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2));

        // Revealed round 2j + 1. The last pair of an odd t skips its path-1 words but
        // stops at the path-0 wait, so no leaf is owed core 0 at cmt_1[2j]'s absorb.
        L_P_V_SEED1 + 0: word_o = lp(p1(u_jump(COND_REVEALED, 1'b1, L_P_V_HIDDEN1)));
        L_P_V_SEED1 + 1: word_o = lp(u_wait(M_TREE));
        L_P_V_SEED1 + 2: word_o = lp(p1(u_tree(TR_COVER_QUERY, TREG_SALT)));
        L_P_V_SEED1 + 3: word_o = lp(p1(u_wait(M_TREE)));
        L_P_V_SEED1 + 4: word_o = lp(p1(u_jump(COND_SIGNING, 1'b0, L_P_VAS1)));
        L_P_V_SEED1 + 5: word_o = lp(p1(u_tree(TR_ROUND_SEED, TREG_SALT)));
        L_P_V_SEED1 + 6: word_o = lp(p1(u_jump(COND_EQUAL, 1'b1, L_P_V_SEED1 + 8)));
        L_P_V_SEED1 + 7: word_o = lp(p1(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB3)));
        L_P_V_SEED1 + 8:
        word_o = lp(p1(u_shake(ABS_TREE_FF, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO)));
        L_P_V_SEED1 + 9: word_o = lp(p1(u_tree(TR_EMIT_SEED_SALT, TREG_SALT)));
        L_P_V_SEED1 + 10: word_o = lp(p1(u_tree(TR_CAPTURE, TREG_CMT1)));
        L_P_V_SEED1 + 11: word_o = lp(p1(u_arith(AR_RESPONSE)));
        L_P_V_SEED1 + 12: word_o = lp(p1(u_sample(SMP_FZ, SDST_ARITH, VAL_NV, VAL_BUDGET_EROUND)));
        L_P_V_SEED1 + 13: word_o = lp(p1(u_sample(SMP_FP, SDST_ARITH, VAL_N, VAL_BUDGET_UROUND)));
        L_P_V_SEED1 + 14:
        word_o = lp(
          p1(
            u_shake(
              ABS_TREE_FF,
              DSEL_CROUND,
              SQZ_FIFO_Z,
              VAL_BUDGET_EROUND,
              SQZ_FIFO_P,
              VAL_BUDGET_UROUND))
        );
        L_P_V_SEED1 + 15: word_o = lp(p1(u_tree(TR_EMIT_SEED_SALT, TREG_SALT)));

        // y[2j] into context 1 once the parser has handed over round 2j + 1's node pair
        L_P_V_Y + 0: word_o = lp(u_absorb(ABS_PACK, 2'd1));
        L_P_V_Y + 1:
        word_o = lp(u_emit(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));

        // both cmt_1 into context 0, then y[2j + 1] into context 1, all on core 0
        L_P_V_CMT1 + 0: word_o = lp(u_absorb(ABS_TREE, 2'd0));
        L_P_V_CMT1 + 1: word_o = lp(u_tree(TR_EMIT, TREG_CMT1));
        L_P_V_CMT1 + 2: word_o = lp(h1(u_absorb(ABS_TREE, 2'd0)));
        L_P_V_CMT1 + 3: word_o = lp(p1(u_tree(TR_EMIT, TREG_CMT1)));
        L_P_V_CMT1 + 4: word_o = lp(h1(u_absorb(ABS_PACK, 2'd1)));
        L_P_V_CMT1 + 5:
        word_o = lp(h1(u_emit(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO)));

        // leaves in round order; a revealed round 2j and an unrevealed pair took theirs earlier
        L_P_V_LEAF + 0: word_o = lp(u_jump(COND_REVEALED, 1'b0, L_P_V_LEAF + 3));
        L_P_V_LEAF + 1: word_o = lp(p1(u_jump(COND_REVEALED, 1'b1, L_P_V_LEAF + 3)));
        L_P_V_LEAF + 2: word_o = lp(u_tree(TR_LEAF, TREG_SALT));
        L_P_V_LEAF + 3: word_o = lp(p1(u_tree(TR_LEAF, TREG_SALT)));
        L_P_V_LEAF + 4: word_o = u_loop_next(L_P_V_SEED);
        L_P_V_LEAF + 5: word_o = u_jump(COND_ALWAYS, 1'b0, L_V_FINAL);

        // Unrevealed round 2j + 1. An unrevealed round 2j takes its leaf here,
        // so its sibling hashes on core 1 end before core 1 squeezes this
        // round's cmt_0 towards the tree. y[2j] leaves cel_arith before s' of
        // this round.
        L_P_V_HIDDEN1 + 0: word_o = lp(p1(u_wait(M_PACK)));
        L_P_V_HIDDEN1 + 1: word_o = lp(p1(u_arith(AR_VERIFY_ZERO)));
        L_P_V_HIDDEN1 + 2: word_o = lp(p1(u_parse(PK_PARSE_ELEMS, PDST_ARITH, 1'b0, VAL_N)));
        L_P_V_HIDDEN1 + 3: word_o = lp(p1(u_mat(MAT_LOAD_V)));
        L_P_V_HIDDEN1 + 4: word_o = lp(p1(u_parse(PK_PARSE_ELEMS, PDST_MAT, 1'b1, VAL_NV)));
        L_P_V_HIDDEN1 + 5: word_o = lp(p1(u_tree(TR_LOAD, TREG_CMT1)));
        L_P_V_HIDDEN1 + 6: word_o = lp(p1(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2)));
        L_P_V_HIDDEN1 + 7: word_o = lp(u_jump(COND_REVEALED, 1'b0, L_P_V_HIDDEN1 + 9));
        L_P_V_HIDDEN1 + 8: word_o = lp(u_tree(TR_LEAF, TREG_SALT));
        L_P_V_HIDDEN1 + 9: word_o = lp(u_absorb(ABS_PACK, 2'd1));
        L_P_V_HIDDEN1 + 10:
        word_o = lp(u_emit(SEC_ARITH_Y, VAL_N, SEC_NONE, VAL_ZERO, SEC_NONE, VAL_ZERO));
        L_P_V_HIDDEN1 + 11:
        word_o = lp(p1(u_shake(ABS_PACK, DSEL_HROUND, SQZ_TREE, VAL_LB2, SQZ_NONE, VAL_ZERO)));
        L_P_V_HIDDEN1 + 12:
        word_o = lp(p1(u_emit(SEC_ARITH_S, VAL_N_MINUS_K, SEC_MAT_V, VAL_NV, SEC_SALT, VAL_LB2)));
        L_P_V_HIDDEN1 + 13: word_o = lp(u_jump(COND_ALWAYS, 1'b0, L_P_V_CMT1));

        // verify after sign: path seed of a cover node from the Sign-side seed tree
        L_P_VAS + 0: word_o = lp(u_jump(COND_EQUAL, 1'b1, L_P_VAS + 4));
        L_P_VAS + 1: word_o = lp(u_tree_path(TR_EMIT_BODY, TREG_SEED));
        L_P_VAS + 2: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_DROP, 1'b0, VAL_LB));
        L_P_VAS + 3: word_o = lp(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2));
        L_P_VAS + 4: word_o = lp(u_tree(TR_ROUND_SEED, TREG_SALT));
        L_P_VAS + 5: word_o = lp(u_jump(COND_ALWAYS, 1'b0, L_P_V_SEED + 8));

        L_P_VAS1 + 0: word_o = lp(p1(u_jump(COND_EQUAL, 1'b1, L_P_VAS1 + 4)));
        L_P_VAS1 + 1: word_o = lp(p1(u_tree_path(TR_EMIT_BODY, TREG_SEED)));
        L_P_VAS1 + 2: word_o = lp(p1(u_parse(PK_PARSE_BYTES, PDST_DROP, 1'b0, VAL_LB)));
        L_P_VAS1 + 3: word_o = lp(p1(u_parse(PK_PARSE_BYTES, PDST_TREE, 1'b0, VAL_LB2)));
        L_P_VAS1 + 4: word_o = lp(p1(u_tree(TR_ROUND_SEED, TREG_SALT)));
        L_P_VAS1 + 5: word_o = lp(p1(u_jump(COND_ALWAYS, 1'b0, L_P_V_SEED1 + 8)));

        default: ;
      endcase
    end
  end

endmodule
