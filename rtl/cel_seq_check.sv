// Job checks at start: opcode, set, slot, buffers, key policy and length.
module cel_seq_check
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT
) (
    input  job_t                         job_i,
    input  set_cfg_t                     cfg_i,
    input  logic        [PARAM_SETS-1:0] set_loaded_i,
    input  slot_info_t  [ KEY_SLOTS-1:0] slot_info_i,
    input  logic                         presign_match_i,
    output job_status_e                  status_o,
    output pc_digits_t                   entry_o,
    output logic        [   UADDR_W-1:0] entry_addr_o      // the same entry, linear
);
  logic       op_keygen;
  logic       op_verify;
  logic       op_import;
  logic       op_zeroize;
  logic       op_sign;
  logic       op_presign;
  logic       op_built;
  logic       set_ok;
  logic       slot_ok;
  logic       buffer_ok;
  logic       policy_ok;
  logic       length_ok;
  logic       use_presign;
  logic       presign_ok;
  slot_info_t slot;

  assign op_keygen = (job_i.opcode == 8'(OP_KEYGEN));
  assign op_verify = (job_i.opcode == 8'(OP_VERIFY));
  assign op_import = (job_i.opcode == 8'(OP_IMPORT_PK));
  assign op_zeroize = (job_i.opcode == 8'(OP_ZEROIZE_SLOT));
  assign op_sign = (job_i.opcode == 8'(OP_SIGN));
  assign op_presign = (job_i.opcode == 8'(OP_PRESIGN));

  assign op_built = op_keygen || op_verify || op_import || op_zeroize || op_sign || op_presign;

  assign set_ok = op_zeroize ||
                  ((job_i.set < 8'(PARAM_SETS)) && set_loaded_i[job_i.set[SET_W-1:0]]);
  assign slot_ok = (job_i.slot < 8'(KEY_SLOTS));
  always_comb begin
    buffer_ok = 1'b1;
    if (op_import) buffer_ok = (job_i.pk_len == LEN_W'(cfg_i.pk_bytes));
    if (op_keygen) buffer_ok = (job_i.pk_len >= LEN_W'(cfg_i.pk_bytes));
    if (op_sign) buffer_ok = (job_i.sig_len >= cfg_i.sig_bytes);
  end

  always_comb begin
    slot = '0;
    for (int unsigned s = 0; s < KEY_SLOTS; s++) begin
      if (job_i.slot == 8'(s)) slot = slot_info_i[s];
    end
  end

  always_comb begin
    policy_ok = 1'b1;
    if (op_verify) begin
      policy_ok = slot.valid && slot.policy[0] && (slot.set == job_i.set[SET_W-1:0]) &&
                  (slot.gen == cfg_i.gen);
    end else if (op_sign || op_presign) begin
      policy_ok = slot.valid && (slot.policy == POLICY_SIGN_VERIFY) &&
                  (slot.set == job_i.set[SET_W-1:0]) && (slot.gen == cfg_i.gen);
    end else if (op_import || op_keygen) begin
      policy_ok = !slot.valid;
    end
  end

  assign length_ok   = !op_verify || (job_i.sig_len == cfg_i.sig_bytes);
  assign use_presign = op_sign && job_i.flags[JOB_FLAG_USE_PRESIGN];
  assign presign_ok  = !use_presign || presign_match_i;

  always_comb begin
    if (!op_built || !set_ok || !slot_ok || !buffer_ok) status_o = ST_BAD_JOB;
    else if (!policy_ok) status_o = ST_KEY_POLICY;
    else if (!presign_ok) status_o = ST_NO_PRESIGN;
    else if (!length_ok) status_o = ST_INVALID;
    else status_o = ST_OK;
  end

  always_comb begin
    if (op_keygen) begin
      entry_o = pc_digits(ENTRY_KEYGEN);
      entry_addr_o = UADDR_W'(ENTRY_KEYGEN);
    end else if (op_sign || op_presign) begin
      entry_o = pc_digits(ENTRY_SIGN);
      entry_addr_o = UADDR_W'(ENTRY_SIGN);
    end else if (op_verify) begin
      entry_o = pc_digits(ENTRY_VERIFY);
      entry_addr_o = UADDR_W'(ENTRY_VERIFY);
    end else if (op_import) begin
      entry_o = pc_digits(ENTRY_IMPORT);
      entry_addr_o = UADDR_W'(ENTRY_IMPORT);
    end else begin
      entry_o = pc_digits(ENTRY_ZEROIZE);
      entry_addr_o = UADDR_W'(ENTRY_ZEROIZE);
    end
  end
endmodule
