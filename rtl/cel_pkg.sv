// Shared widths, encodings, command structs and record layouts of the engine.
package cel_pkg;

  // ---------------------------------------------------------------------------
  // BUILD PARAMETERS (shipped defaults)
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES_DEFAULT = 8;
  localparam int unsigned KECCAK_ROUNDS_DEFAULT = 2;
  localparam int unsigned KEY_SLOTS_DEFAULT = 16;
  localparam int unsigned DESC_PREFETCH_DEFAULT = 4;
  localparam int unsigned PARAM_SETS = 4;
  localparam int unsigned PATHS_DEFAULT = 1;  // CROSS-ID paths, 1 or 2
  localparam int unsigned MAX_PATHS = 2;

  // ---------------------------------------------------------------------------
  // SCHEME LIMITS
  // ---------------------------------------------------------------------------
  localparam int unsigned ELEM_W = 10;  // F_p and F_z elements
  localparam int unsigned MAX_N = 256;
  localparam int unsigned MAX_T = 1024;
  localparam int unsigned N_W = 9;  // n, k, m up to 256
  localparam int unsigned T_W = 11;  // t, w up to 1024
  localparam int unsigned ROUND_W = 10;  // round index 0..t-1
  localparam int unsigned TREE_NODES = 2 * MAX_T - 1;
  localparam int unsigned NODE_IDX_W = 11;
  localparam int unsigned TREE_DEPTH_W = 4;
  localparam int unsigned MAX_LAMBDA_BYTES = 32;
  localparam int unsigned SEED_W = 8 * MAX_LAMBDA_BYTES;  // lambda bits
  localparam int unsigned DIGEST_W = 16 * MAX_LAMBDA_BYTES;  // 2 lambda bits
  localparam int unsigned FF_W = 4 * SEED_W;  // widest fast-forward input
  localparam int unsigned BUDGET_W = 16;  // squeeze budget in bytes
  localparam int unsigned DS_W = 16;  // domain separation value
  localparam int unsigned COLS_PER_GROUP = 16;  // columns per lane and half
  localparam int unsigned ELEMS_PER_BEAT = 4;  // element stream width
  localparam int unsigned EPB_W = 3;  // 0..ELEMS_PER_BEAT
  localparam int unsigned GEN_W = 8;  // descriptor set generation
  localparam int unsigned SET_W = $clog2(PARAM_SETS);
  localparam int unsigned SLOT_W = 5;  // up to 32 slots
  localparam int unsigned VBUF_W = 2;  // v buffer: round[0], or round[1:0] with two paths

  // ---------------------------------------------------------------------------
  // BUS WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_MAX_READS = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned LEN_W = 32;  // buffer lengths in bytes
  localparam int unsigned RING_IDX_W = 7;  // free-running, modulo 128
  localparam int unsigned MAX_RING = 64;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // ---------------------------------------------------------------------------
  // DOMAIN SEPARATION
  // ---------------------------------------------------------------------------
  localparam logic [DS_W-1:0] DS_HASH_BASE = 16'h8000;  // Hash_i appends 2^15 + i

  // ---------------------------------------------------------------------------
  // PARAMETER SETS
  // ---------------------------------------------------------------------------
  typedef enum logic {
    VARIANT_RSDP  = 1'b0,
    VARIANT_RSDPG = 1'b1
  } variant_e;

  typedef enum logic {
    TREE_TRUNCATED = 1'b0,
    TREE_FAST = 1'b1
  } tree_shape_e;

  typedef enum logic [1:0] {
    LAMBDA_128 = 2'd0,
    LAMBDA_192 = 2'd1,
    LAMBDA_256 = 2'd2
  } lambda_e;

  // squeeze budgets, one per sampled object
  typedef struct packed {
    logic [BUDGET_W-1:0] mat_v;  // V^T
    logic [BUDGET_W-1:0] mat_w;  // W (RSDP(G) only)
    logic [BUDGET_W-1:0] err;  // e or e_G
    logic [BUDGET_W-1:0] err_round;  // e'[i] or e'_G[i]
    logic [BUDGET_W-1:0] u_round;  // u'[i]
    logic [BUDGET_W-1:0] chall1;
    logic [BUDGET_W-1:0] chall2;
  } budgets_t;

  // descriptor fields as firmware loads them
  typedef struct packed {
    variant_e variant;
    tree_shape_e tree;
    lambda_e lambda;
    logic [ELEM_W-1:0] p;
    logic [ELEM_W-1:0] z;
    logic [ELEM_W-1:0] g;
    logic [N_W-1:0] n;
    logic [N_W-1:0] k;
    logic [N_W-1:0] m;
    logic [T_W-1:0] t;
    logic [T_W-1:0] w;
    budgets_t budget;
  } set_desc_t;

  // descriptor plus values derived at load, broadcast for the running job
  typedef struct packed {
    set_desc_t desc;
    logic [GEN_W-1:0] gen;
    logic [5:0] lambda_bytes;  // 16, 24 or 32
    logic [3:0] width_p;  // bit length of p-1
    logic [3:0] width_z;  // bit length of z-1
    logic [N_W-1:0] n_minus_k;
    logic [N_W-1:0] n_minus_m;
    logic [N_W-1:0] v_count;  // n (RSDP) or m (RSDP(G)) elements in v
    logic [TREE_DEPTH_W-1:0] depth;  // ceil(log2 t)
    logic [T_W-1:0] nodes_max;  // node pairs in the signature body
    logic [9:0] y_bytes;  // packed y[i]
    logic [9:0] v_bytes;  // packed v[i] or v_G[i]
    logic [9:0] s_bytes;  // packed s
    logic [10:0] resp_bytes;  // y, v and cmt_1 of one round
    logic [LEN_W-1:0] sig_bytes;
    logic [15:0] pk_bytes;
  } set_cfg_t;

  // ---------------------------------------------------------------------------
  // JOBS
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    OP_KEYGEN = 8'd1,
    OP_SIGN = 8'd2,
    OP_PRESIGN = 8'd3,
    OP_VERIFY = 8'd4,
    OP_IMPORT_PK = 8'd5,
    OP_ZEROIZE_SLOT = 8'd6
  } job_op_e;

  typedef enum logic [7:0] {
    ST_OK = 8'd0,
    ST_INVALID = 8'd1,
    ST_FAULT = 8'd2,
    ST_ABORTED = 8'd3,
    ST_BUS_ERROR = 8'd4,
    ST_BAD_JOB = 8'd5,
    ST_KEY_POLICY = 8'd6,
    ST_NO_PRESIGN = 8'd7,
    ST_NO_ENTROPY = 8'd8
  } job_status_e;

  // bus and entropy wait bounds, in cycles
  localparam int unsigned BOUND_W = 24;
  localparam logic [BOUND_W-1:0] BOUND_RESET = 24'h100000;
  localparam logic [BOUND_W-1:0] BOUND_FLOOR = 24'h001000;

  localparam int unsigned JOB_FLAG_VERIFY_AFTER_SIGN = 0;
  localparam int unsigned JOB_FLAG_USE_PRESIGN = 1;

  localparam int unsigned JOB_DESC_BYTES = 64;
  localparam int unsigned CPL_BYTES = 16;

  // decoded job handed from the job queue to the sequencer
  typedef struct packed {
    logic [7:0] opcode;
    logic [7:0] flags;
    logic [7:0] set;
    logic [7:0] slot;
    logic [31:0] tag;
    logic [RING_IDX_W-1:0] ring_idx;
    logic [AXI_ADDR_W-1:0] msg_addr;
    logic [LEN_W-1:0] msg_len;
    logic [AXI_ADDR_W-1:0] sig_addr;
    logic [LEN_W-1:0] sig_len;
    logic [AXI_ADDR_W-1:0] pk_addr;
    logic [LEN_W-1:0] pk_len;
  } job_t;

  typedef struct packed {
    job_status_e status;
    logic [LEN_W-1:0] out_bytes;
  } job_result_t;

  // ---------------------------------------------------------------------------
  // STREAMS
  // ---------------------------------------------------------------------------
  // byte stream beat: bytes [0 .. nbytes-1] of data are valid, lowest first
  typedef struct packed {
    logic [63:0] data;
    logic [3:0] nbytes;  // 1..8
    logic last;
  } bs_beat_t;

  typedef logic [ELEM_W-1:0] elem_t;

  // element stream beat: elem[0 .. count-1] are valid, elem[0] first
  typedef struct packed {
    elem_t [ELEMS_PER_BEAT-1:0] elem;
    logic [EPB_W-1:0] count;  // 1..ELEMS_PER_BEAT
    logic last;
  } es_beat_t;

  // fast-forward absorb: whole input in one transfer
  typedef struct packed {
    logic [FF_W-1:0] data;  // byte 0 in bits [7:0]
    logic [7:0] nbytes;  // 3 LB or 4 LB
  } ff_beat_t;

  // ---------------------------------------------------------------------------
  // FAULTS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic keccak_mismatch;
    logic sram_ded;
    logic illegal_state;
    logic budget;
    logic watchdog;
    logic parity;
    logic lc_change;
    logic verify_reject;    // verify-after-sign rejected the signature
  } fault_t;

  localparam int unsigned FAULT_CAUSES = $bits(fault_t);

  // ---------------------------------------------------------------------------
  // CEL_SHAKE COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ABS_NONE = 3'd0,
    ABS_DMA = 3'd1,  // message bytes from the DMA read stream
    ABS_PACK = 3'd2,  // packed sections from cel_pack
    ABS_TREE = 3'd3,  // byte stream from cel_tree
    ABS_TREE_FF = 3'd4,  // fast-forward input from cel_tree
    ABS_KEY_SECRET = 3'd5,  // seed_sk from cel_keys
    ABS_KEY_PUBLIC = 3'd6  // seed_pk from cel_keys
  } absorb_src_e;

  typedef enum logic [2:0] {
    SQZ_NONE = 3'd0,
    SQZ_FIFO_P = 3'd1,
    SQZ_FIFO_Z = 3'd2,
    SQZ_FIFO_C = 3'd3,
    SQZ_TREE = 3'd4,
    SQZ_KEYS = 3'd5,
    SQZ_DISCARD = 3'd6
  } squeeze_dst_e;

  // One sponge operation: optionally resume a context, absorb one source
  // until its last beat, then either suspend into a context or append the
  // domain value, pad and squeeze up to two back-to-back outputs.
  typedef struct packed {
    logic shake256;  // SHAKE-256 when set
    logic secret;  // run the shadow state in lockstep
    logic resume;  // start from context ctx instead of the zero state
    logic suspend;  // save into context ctx after absorbing, no squeeze
    logic [1:0] ctx;  // context 0..2
    absorb_src_e src;
    logic append_ds;  // append ds (two bytes, low byte first) before padding
    logic [DS_W-1:0] ds;
    squeeze_dst_e dst0;
    logic [BUDGET_W-1:0] len0;  // bytes
    squeeze_dst_e dst1;
    logic [BUDGET_W-1:0] len1;  // bytes, follows len0 in the same output
  } shake_cmd_t;

  // ---------------------------------------------------------------------------
  // CEL_SAMPLE COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SMP_FP = 3'd0,  // uniform F_p from FIFO P
    SMP_FZ = 3'd1,  // uniform F_z from FIFO Z
    SMP_FP_STAR = 3'd2,  // chall1 over F_p* from FIFO P
    SMP_CHALL2 = 3'd3  // Fisher-Yates weight w from FIFO C
  } sample_op_e;

  typedef enum logic [1:0] {
    SDST_ARITH = 2'd0,
    SDST_MAT   = 2'd1
  } sample_dst_e;

  typedef struct packed {
    sample_op_e op;
    sample_dst_e dst;
    logic [14:0] count;  // elements (up to 128 x 128)
    logic [BUDGET_W-1:0] budget;  // bytes of the FIFO stream this object owns
  } sample_cmd_t;

  // ---------------------------------------------------------------------------
  // CEL_ARITH COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    AR_CHALL1_LOAD = 3'd0,  // t elements of F_p* from cel_sample
    AR_VERIFY_ZERO = 3'd1,  // y from cel_pack, v from cel_mat: s' = y'H^T - c s
    AR_RESPONSE = 3'd2,  // e' and u' from cel_sample: y = u' + c g^e'
    AR_KEYGEN_SYN = 3'd3,  // e from cel_sample: e into cel_mat, s = g^e H^T
    AR_COMMIT = 3'd4,  // Sign round: u = g^v u', s' = u H^T
    AR_CLEAR = 3'd5,  // zero chall1, y and s' buffers
    AR_RESPONSE_STORED = 3'd6  // e' from the e' store: y = u' + c g^e', v = e - e'
  } arith_op_e;

  typedef struct packed {
    arith_op_e op;
    logic [SET_W-1:0] set;  // g^x table and constants to use
    logic path;  // sampler of the round's e' and u'
    logic [ROUND_W-1:0] round;
  } arith_cmd_t;

  // ---------------------------------------------------------------------------
  // CEL_MAT COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    MAT_TAG_CHECK = 4'd0,  // result: hit when tag equals (seed_pk, set, gen)
    MAT_EXPAND_V = 4'd1,  // V^T rows from cel_sample (F_p)
    MAT_EXPAND_W = 4'd2,  // W rows from cel_sample (F_z)
    MAT_TAG_SET = 4'd3,  // expansion complete, tag := (seed_pk, set, gen)
    MAT_TAG_CLEAR = 4'd4,
    MAT_LOAD_S = 4'd5,  // s row from cel_keys
    MAT_LOAD_V = 4'd6,  // v buffer cmd.buffer from cel_pack
    MAT_CLEAR = 4'd7  // zero e, v buffers and e' store
  } mat_op_e;

  typedef struct packed {
    mat_op_e op;
    logic [VBUF_W-1:0] buffer;  // v buffer select
    logic [DIGEST_W-1:0] seed_pk;  // tag value, low bytes first
  } mat_cmd_t;

  // ---------------------------------------------------------------------------
  // CEL_TREE COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TSIDE_VERIFY = 2'd0,
    TSIDE_SIGN   = 2'd1
  } tree_side_e;

  // digest and seed registers of each side
  typedef enum logic [3:0] {
    TREG_SALT = 4'd0,
    TREG_DIG_CMT = 4'd1,  // from the signature
    TREG_DIG_CHALL2 = 4'd2,  // from the signature
    TREG_DIG_MSG = 4'd3,
    TREG_DIG_CHALL1 = 4'd4,
    TREG_DIG_CMT0 = 4'd5,
    TREG_DIG_CMT1 = 4'd6,
    TREG_CMT1 = 4'd7,  // cmt_1 of the current round
    TREG_CALC_CMT = 4'd8,  // recomputed dig_cmt
    TREG_CALC_CHALL2 = 4'd9,  // recomputed dig_chall2
    TREG_SEED = 4'd10,  // root seed (Sign)
    TREG_SEED_E = 4'd11  // seed_e (secret)
  } tree_reg_e;

  typedef enum logic [3:0] {
    TR_LOAD = 4'd0,  // bytes from cel_pack into reg
    TR_CAPTURE = 4'd1,  // squeezed bytes into reg
    TR_EMIT = 4'd2,  // reg bytes onto the absorb stream
    TR_EMIT_CHALL1_IN = 4'd3,  // dig_msg || dig_cmt || salt
    TR_EMIT_CMT_IN = 4'd4,  // dig_cmt0 || dig_cmt1
    TR_REF_BUILD = 4'd5,  // reference tree and cover from chall2
    TR_COVER_QUERY = 4'd6,  // result: round starts a cover node
    TR_ROUND_SEED = 4'd7,  // make seed[round] ready
    TR_EMIT_SEED_SALT = 4'd8,  // seed[round] || salt, fast-forward
    TR_LEAF = 4'd9,  // Merkle leaf of round: cmt_0 squeezed or cover node
    TR_ROOT = 4'd10,  // finish the Merkle root into dig_cmt0
    TR_COMPARE = 4'd11,  // result: recomputed digests equal the signature's
    TR_CLEAR = 4'd12,
    TR_SEED_LEAVES = 4'd13,  // Sign: seed tree from the root seed and salt
    TR_TREE_ROOT = 4'd14,  // Sign: Merkle root from the stored leaves into dig_cmt0
    TR_EMIT_BODY = 4'd15  // Sign: node pair or resp position of round, see the specification
  } tree_op_e;

  typedef struct packed {
    tree_op_e op;
    tree_side_e side;
    tree_reg_e reg_sel;
    logic to_pack;  // emit towards cel_pack instead of cel_shake
    logic to_path;  // verify after sign: Sign-side seed or dig_msg towards the Verify side
    logic hidden;  // Sign-side TR_COVER_QUERY of a round taken as unrevealed
    logic core;  // core of the round's seeds, cmt_1 and leaf
    logic [ROUND_W-1:0] round;
  } tree_cmd_t;

  // ---------------------------------------------------------------------------
  // CEL_PACK COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PDST_TREE  = 3'd0,
    PDST_KEYS  = 3'd1,
    PDST_ARITH = 3'd2,
    PDST_MAT   = 3'd3,
    PDST_DROP  = 3'd4
  } parse_dst_e;

  typedef enum logic [2:0] {
    PK_PARSE_BYTES = 3'd0,  // forward count bytes to dst
    PK_PARSE_ELEMS = 3'd1,  // unpack count elements of F_p or F_z to dst
    PK_PARSE_END = 3'd2,  // rest of the read must be zero; result: invalid
    PK_EMIT = 3'd3  // pack up to three sections to the shake or the DMA
  } pack_op_e;

  typedef enum logic [2:0] {
    SEC_NONE = 3'd0,
    SEC_ARITH_S = 3'd1,  // s' or s from cel_arith, F_p
    SEC_ARITH_Y = 3'd2,  // y from cel_arith, F_p
    SEC_MAT_V = 3'd3,  // v buffer from cel_mat, F_z
    SEC_SALT = 3'd4,  // salt bytes of the tree side
    SEC_TREE = 3'd5,  // byte stream from cel_tree
    SEC_KEY_SEEDPK = 3'd6,  // seed_pk bytes from cel_keys
    SEC_KEY_S = 3'd7  // s elements from cel_keys, F_p
  } section_e;

  typedef struct packed {
    section_e src;
    logic [N_W-1:0] count;  // elements, or bytes for SEC_SALT and SEC_TREE
  } section_t;

  typedef struct packed {
    pack_op_e op;
    parse_dst_e dst;
    logic field_z;  // parse: F_z elements (else F_p)
    logic [15:0] count;  // parse: bytes or elements
    logic to_dma;  // emit: to the DMA write stream (else to cel_shake)
    tree_side_e side;  // salt of this side
    logic core;  // emit: core of the sponge
    section_t [2:0] sec;
  } pack_cmd_t;

  // ---------------------------------------------------------------------------
  // CEL_KEYS COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    KEY_IMPORT = 4'd0,  // seed_pk bytes then s elements from cel_pack
    KEY_READ_SEEDPK = 4'd1,  // seed_pk on the public absorb port
    KEY_READ_S = 4'd2,  // s elements to cel_mat
    KEY_READ_SK = 4'd3,  // seed_sk on the secret absorb port
    KEY_STORE_SK = 4'd4,  // KEYGEN: seed_sk from the random bytes
    KEY_ZEROIZE = 4'd5,
    KEY_SELECT = 4'd6,  // seed_pk_o := seed_pk of the slot
    KEY_COMMIT = 4'd7,  // imported slot becomes valid with verify policy
    KEY_STORE_SEEDPK = 4'd8,  // KEYGEN: seed_pk from the squeeze stream
    KEY_STORE_S = 4'd9,  // KEYGEN: s elements from cel_arith
    KEY_EMIT_PK = 4'd10,  // seed_pk bytes and s elements towards cel_pack
    KEY_COMMIT_SIGN = 4'd11  // generated slot becomes valid with sign and verify policy
  } key_op_e;

  typedef enum logic [1:0] {
    POLICY_NONE = 2'd0,
    POLICY_VERIFY = 2'd1,
    POLICY_SIGN_VERIFY = 2'd3
  } key_policy_e;

  typedef struct packed {
    key_op_e op;
    logic [SLOT_W-1:0] slot;
    logic [SET_W-1:0] set;
    logic [GEN_W-1:0] gen;
  } key_cmd_t;

  typedef struct packed {
    logic valid;
    key_policy_e policy;
    logic [SET_W-1:0] set;
    logic [GEN_W-1:0] gen;
  } slot_info_t;

  // ---------------------------------------------------------------------------
  // CEL_DMA COMMANDS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RDST_SHAKE = 2'd0,
    RDST_PACK  = 2'd1
  } read_dst_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0] len;  // bytes, at least one
    read_dst_e dst;
  } dma_read_cmd_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0] len;  // bytes, at least one
    logic zero;  // write zero bytes and take nothing from the byte stream
  } dma_write_cmd_t;

  // ---------------------------------------------------------------------------
  // LIFECYCLE AND RANDOM BYTES
  // ---------------------------------------------------------------------------
  localparam int unsigned LC_W = 8;
  localparam logic [LC_W-1:0] LC_TEST = 8'hA5;
  localparam logic [LC_W-1:0] LC_PROD = 8'h3C;  // any value but LC_TEST acts as PROD

  typedef enum logic [1:0] {
    RNG_SEED_SK = 2'd0,  // test seed registers or TRNG
    RNG_SEED = 2'd1,  // test seed registers or TRNG
    RNG_SALT = 2'd2  // test salt registers or TRNG
  } rng_kind_e;

  typedef enum logic {
    RNG_TO_KEYS = 1'b0,
    RNG_TO_TREE = 1'b1
  } rng_dst_e;

  typedef struct packed {
    rng_kind_e  kind;
    rng_dst_e   dst;
    logic [6:0] len;   // bytes, up to 64
  } rng_req_t;

  // ---------------------------------------------------------------------------
  // CODED STATES
  // ---------------------------------------------------------------------------
  // Seven-bit codes at pairwise Hamming distance three, for state registers
  // that a single upset must not move to another legal state. Code 0 is
  // never used as a state so that a cleared register reads as illegal.
  localparam int unsigned D3_W = 7;
  localparam logic [D3_W-1:0] D3_CODE[16] = '{
      7'b0000000,
      7'b0000111,
      7'b0011001,
      7'b0011110,
      7'b0101010,
      7'b0101101,
      7'b0110011,
      7'b0110100,
      7'b1001011,
      7'b1001100,
      7'b1010010,
      7'b1010101,
      7'b1100001,
      7'b1100110,
      7'b1111000,
      7'b1111111
  };

endpackage
