// Byte layouts and sponge commands shared by both sides of the tree unit.
package cel_tree_pkg;
  import cel_pkg::*;

  localparam int unsigned WORD_W = 64;
  localparam int unsigned WCNT_W = 4;  // words of one register, up to 8
  localparam int unsigned RX_WORDS = 12;  // 3 LB bytes at lambda 256
  localparam int unsigned RX_W = RX_WORDS * WORD_W;
  localparam int unsigned VERIFY_REGS = 10;  // TREG_SALT .. TREG_CALC_CHALL2
  localparam int unsigned SIGN_REGS = 12;  // every tree_reg_e value
  localparam int unsigned FAST_LEAF_BASE = 5;  // fast tree: root, four middles, then leaves

  // register-file sources of an absorb or packer stream
  typedef enum logic [1:0] {
    EK_REG,
    EK_CHALL1_IN,
    EK_LEAF,
    EK_MIDS
  } emit_kind_e;

  // fast-forward inputs
  typedef enum logic [1:0] {
    FK_CMT_IN,
    FK_SEED_SALT,
    FK_MERKLE
  } ff_kind_e;

  function automatic logic [DIGEST_W-1:0] dig_mask(input logic [5:0] bytes);
    unique case (bytes)
      6'd16:   return {{(DIGEST_W - 256) {1'b0}}, {256{1'b1}}};
      6'd24:   return {{(DIGEST_W - 384) {1'b0}}, {384{1'b1}}};
      default: return {DIGEST_W{1'b1}};
    endcase
  endfunction

  function automatic logic [SEED_W-1:0] seed_mask(input logic [5:0] bytes);
    unique case (bytes)
      6'd16:   return {{(SEED_W - 128) {1'b0}}, {128{1'b1}}};
      6'd24:   return {{(SEED_W - 192) {1'b0}}, {192{1'b1}}};
      default: return {SEED_W{1'b1}};
    endcase
  endfunction

  // a || b for two digests of 2 LB bytes
  function automatic logic [FF_W-1:0] join_digests(
      input logic [DIGEST_W-1:0] a, input logic [DIGEST_W-1:0] b, input logic [5:0] bytes);
    unique case (bytes)
      6'd16:   return FF_W'({b[255:0], a[255:0]});
      6'd24:   return FF_W'({b[383:0], a[383:0]});
      default: return FF_W'({b, a});
    endcase
  endfunction

  // seed || salt
  function automatic logic [FF_W-1:0] join_seed_salt(
      input logic [SEED_W-1:0] seed, input logic [DIGEST_W-1:0] salt, input logic [5:0] bytes);
    unique case (bytes)
      6'd16:   return FF_W'({salt[255:0], seed[127:0]});
      6'd24:   return FF_W'({salt[383:0], seed[191:0]});
      default: return FF_W'({salt, seed});
    endcase
  endfunction

  // the 2 LB bytes that follow the first LB bytes of a buffer
  function automatic logic [DIGEST_W-1:0] after_seed(input logic [RX_W-1:128] rx,
                                                     input logic [5:0] bytes);
    unique case (bytes)
      6'd16:   return DIGEST_W'(rx[383:128]);
      6'd24:   return DIGEST_W'(rx[575:192]);
      default: return rx[767:256];
    endcase
  endfunction

  // CSPRNG_index or Hash_index with one squeezed output towards the tree
  function automatic shake_cmd_t sponge(input logic shake256_sel, input logic hash,
                                        input logic [DS_W-1:0] index, input absorb_src_e src,
                                        input logic squeeze, input logic [BUDGET_W-1:0] len);
    shake_cmd_t c;
    c = '0;
    c.shake256 = shake256_sel;
    c.src = src;
    c.append_ds = 1'b1;
    c.ds = hash ? DS_HASH_BASE + index : index;
    c.dst0 = squeeze ? SQZ_TREE : SQZ_NONE;
    c.len0 = squeeze ? len : '0;
    c.dst1 = SQZ_NONE;
    return c;
  endfunction

endpackage
