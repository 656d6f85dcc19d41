// Micro-instruction format and selectors of the job sequencer.
package cel_seq_pkg;
  import cel_pkg::*;

  // ---------------------------------------------------------------------------
  // UNITS ON THE SCOREBOARD
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    UNIT_KEYS = 4'd0,
    UNIT_SHAKE = 4'd1,
    UNIT_SAMPLE = 4'd2,
    UNIT_ARITH = 4'd3,
    UNIT_MAT = 4'd4,
    UNIT_TREE = 4'd5,
    UNIT_PACK = 4'd6,
    UNIT_READ = 4'd7,
    UNIT_WRITE = 4'd8,
    UNIT_RNG = 4'd9,  // random bytes from cel_csr, done when the request is taken
    UNIT_SHAKE1 = 4'd10,  // path 1 of a two-path build
    UNIT_SAMPLE1 = 4'd11
  } unit_e;

  localparam int unsigned UNITS = 12;
  localparam int unsigned UNITS_ONE_PATH = 10;  // the path-1 units come last
  localparam int unsigned COUNT_W = 4;  // commands outstanding per unit

  typedef logic [UNITS-1:0] unit_mask_t;

  localparam unit_mask_t M_KEYS = unit_mask_t'(1) << UNIT_KEYS;
  localparam unit_mask_t M_SHAKE = unit_mask_t'(1) << UNIT_SHAKE;
  localparam unit_mask_t M_SAMPLE = unit_mask_t'(1) << UNIT_SAMPLE;
  localparam unit_mask_t M_ARITH = unit_mask_t'(1) << UNIT_ARITH;
  localparam unit_mask_t M_MAT = unit_mask_t'(1) << UNIT_MAT;
  localparam unit_mask_t M_TREE = unit_mask_t'(1) << UNIT_TREE;
  localparam unit_mask_t M_PACK = unit_mask_t'(1) << UNIT_PACK;
  localparam unit_mask_t M_READ = unit_mask_t'(1) << UNIT_READ;
  localparam unit_mask_t M_WRITE = unit_mask_t'(1) << UNIT_WRITE;
  localparam unit_mask_t M_RNG = unit_mask_t'(1) << UNIT_RNG;
  localparam unit_mask_t M_SHAKE1 = unit_mask_t'(1) << UNIT_SHAKE1;
  localparam unit_mask_t M_SAMPLE1 = unit_mask_t'(1) << UNIT_SAMPLE1;
  localparam unit_mask_t M_DMA = M_READ | M_WRITE;
  localparam unit_mask_t M_ALL = '1;

  // program counter digits
  localparam int unsigned PC_DIGITS = 15;  // D3_CODE[1..15] carry digits 0..14
  localparam int unsigned PC_DIGIT_W = 4;
  localparam int unsigned PC_LEVELS = 3;
  localparam int unsigned UADDR_W = 12;  // linear microcode address, every digit value reachable

  // ---------------------------------------------------------------------------
  // MICRO-INSTRUCTIONS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    UOP_ISSUE = 3'd0,  // one command to one unit
    UOP_WAIT = 3'd1,  // until every unit in the mask has nothing outstanding
    UOP_JUMP = 3'd2,  // to target when the condition holds
    UOP_LOOP_START = 3'd3,  // round := 0, round pairs with the path bit
    UOP_LOOP_NEXT = 3'd4,  // next round or pair and jump to target, fall through after the last
    UOP_END = 3'd5,  // wait for every unit, then return the status
    UOP_CURSOR = 3'd6,  // signature write cursor: restart at, or advance by, len0
    UOP_TRAP = 3'd7  // unused address, an illegal state
  } uop_e;

  typedef enum logic [4:0] {
    COND_ALWAYS = 5'd0,
    COND_TAG_HIT = 5'd1,  // last MAT_TAG_CHECK
    COND_REVEALED = 5'd2,  // chall2 bit of the word's round
    COND_EQUAL = 5'd3,  // last TR_COVER_QUERY or TR_COMPARE
    COND_INVALID = 5'd4,  // last PK_PARSE_END
    COND_VARIANT_G = 5'd5,
    COND_MSG_EMPTY = 5'd6,
    COND_FAULT = 5'd7,  // the job ends with FAULT
    COND_SLOT_SECRET = 5'd8,  // KEYGEN, IMPORT_PK, SIGN or PRESIGN: the slot is zeroized in the clean-up
    COND_FIRST_ROUND = 5'd9,
    COND_TAIL_EMPTY = 5'd10,  // the write cursor has reached sig_bytes
    COND_VERIFY_AFTER = 5'd11,  // flag verify after sign
    COND_KEEP_SLOT = 5'd12,  // the job ends with BUS_ERROR or NO_ENTROPY
    COND_PRESIGN = 5'd13,  // the job is a PRESIGN
    COND_SIGNING = 5'd14,  // the job is a SIGN or PRESIGN
    COND_WRITTEN = 5'd15,  // the job has issued a signature write
    COND_USE_PRESIGN = 5'd16,  // flag use presign
    COND_JOB_BAD = 5'd17,  // the job register fails its parity check
    COND_LAST_PAIR = 5'd18  // two paths: the last pair of a loop of two pairs or more
  } cond_e;

  // lengths, counts and budgets taken from the set and the job
  typedef enum logic [4:0] {
    VAL_ZERO = 5'd0,
    VAL_LB2 = 5'd1,
    VAL_LB3 = 5'd2,
    VAL_LB6 = 5'd3,
    VAL_N = 5'd4,
    VAL_NV = 5'd5,
    VAL_N_MINUS_K = 5'd6,
    VAL_T = 5'd7,
    VAL_V_ELEMS = 5'd8,  // k (n - k)
    VAL_W_ELEMS = 5'd9,  // m (n - m)
    VAL_BUDGET_V = 5'd10,
    VAL_BUDGET_W = 5'd11,
    VAL_BUDGET_E = 5'd12,
    VAL_BUDGET_EROUND = 5'd13,
    VAL_BUDGET_UROUND = 5'd14,
    VAL_BUDGET_C1 = 5'd15,
    VAL_BUDGET_C2 = 5'd16,
    VAL_PK_BYTES = 5'd17,
    VAL_MSG_LEN = 5'd18,
    VAL_SIG_BODY = 5'd19,  // sig_bytes - 6 LB, a job constant
    VAL_LB = 5'd20,
    VAL_RESP_BYTES = 5'd21,
    VAL_SIG_BYTES = 5'd22,
    VAL_SIG_TAIL = 5'd23  // sig_bytes - cursor
  } val_e;

  typedef enum logic [2:0] {
    ADDR_MSG = 3'd0,
    ADDR_SIG = 3'd1,
    ADDR_SIG_BODY = 3'd2,  // sig_addr + 6 LB
    ADDR_PK = 3'd3,
    ADDR_CURSOR = 3'd4,  // sig_addr + cursor
    ADDR_CURSOR_LB = 3'd5  // sig_addr + cursor + LB, the Merkle half of a node pair
  } addr_e;

  typedef enum logic [3:0] {
    DSEL_NONE = 4'd0,  // no domain value appended
    DSEL_H0 = 4'd1,  // Hash_0
    DSEL_HROUND = 4'd2,  // Hash_{2t-1+i}
    DSEL_CROUND = 4'd3,  // CSPRNG_{2t-1+i}
    DSEL_C3T_M1 = 4'd4,  // CSPRNG_{3t-1}
    DSEL_C3T = 4'd5,  // CSPRNG_{3t}
    DSEL_C3T_P2 = 4'd6,  // CSPRNG_{3t+2}
    DSEL_C3T_P1 = 4'd7,  // CSPRNG_{3t+1}
    DSEL_C3T_P3 = 4'd8  // CSPRNG_{3t+3}
  } ds_e;

  typedef enum logic [1:0] {
    RES_NEVER = 2'd0,
    RES_ALWAYS = 2'd1,
    RES_AFTER_FIRST = 2'd2  // resume in every round but round 0
  } resume_e;

  typedef struct packed {
    section_e src;
    val_e     count;
  } usec_t;

  // One word of the microcode ROM. Fields that a unit does not use are zero.
  typedef struct packed {
    uop_e                            kind;
    logic                            in_loop;  // must run inside the round loop
    logic                            prev;     // the command belongs to the round or pair before round_q
    logic                            path;     // round round_q + 1 of a pair, skipped past round t - 1
    logic                            core;     // tree and pack: core 1
    unit_e                           unit;
    logic [3:0]                      op;       // opcode of the unit's command
    unit_mask_t                      mask;
    cond_e                           cond;
    logic                            negate;
    logic [PC_DIGIT_W*PC_LEVELS-1:0] target;   // base-15 digits
    logic [UADDR_W-1:0]              target_addr;  // the same target, linear
    job_status_e                     status;
    absorb_src_e                     src;
    logic                            secret;   // sponge input is secret-derived
    ds_e                             ds;
    resume_e                         resume;
    logic                            suspend;
    logic [1:0]                      ctx;
    squeeze_dst_e                    dst0;
    val_e                            len0;     // also the count of sample, parse and read commands
    squeeze_dst_e                    dst1;
    val_e                            len1;     // also the budget of sample commands
    logic [2:0]                      dst;      // sample, parse or read destination
    logic                            field_z;
    logic                            to_dma;   // also the tree's to_pack
    logic                            zero;     // write: zero bytes, nothing taken from the stream
    logic                            to_path;  // tree: Sign-side seed or dig_msg towards the Verify side
    logic                            hidden;   // tree: the round must not be revealed
    logic                            restart;  // cursor: restart at len0; two paths, with prev: two steps back
    tree_side_e                      side;
    tree_reg_e                       reg_sel;
    addr_e                           addr;
    usec_t [2:0]                     sec;
  } uword_t;

  // values fixed for the whole job, taken once the job's set is selected
  typedef struct packed {
    logic [7:0]            lb2;
    logic [7:0]            lb3;
    logic [8:0]            lb6;
    logic [14:0]           v_elems;
    logic [14:0]           w_elems;
    logic [DS_W-1:0]       ds_round_base;      // 2t - 1
    logic [DS_W-1:0]       ds_c3t;
    logic [ROUND_W-1:0]    round_before_last;  // t - 2
    logic [AXI_ADDR_W-1:0] sig_body_addr;
    logic [LEN_W-1:0]      sig_body_len;
    logic [LEN_W-1:0]      sig_bytes;
  } job_const_t;

  localparam int unsigned CURSOR_W = 20;  // byte offset into the signature

  // ---------------------------------------------------------------------------
  // CODED STATE
  // ---------------------------------------------------------------------------

  typedef enum logic [D3_W-1:0] {
    JOB_IDLE = D3_CODE[1],
    JOB_START = D3_CODE[2],
    JOB_RUN = D3_CODE[3],
    JOB_ABORT = D3_CODE[4],
    JOB_CLEAN = D3_CODE[5],
    JOB_RESULT = D3_CODE[6],
    JOB_SCRUB = D3_CODE[7],  // scrub or slot revoke, no job
    JOB_QUIET = D3_CODE[8]  // two paths: units stopped and cleared after the program, no alarm
  } job_state_e;

  typedef enum logic [D3_W-1:0] {
    LOOP_OFF = D3_CODE[8],
    LOOP_FIRST = D3_CODE[9],
    LOOP_MID = D3_CODE[10],
    LOOP_LAST = D3_CODE[11],
    // round pairs of a two-path build
    LOOP_PAIR_FIRST = D3_CODE[12],
    LOOP_PAIR_MID = D3_CODE[13],
    LOOP_PAIR_LAST = D3_CODE[14],
    LOOP_PAIR_ONLY = D3_CODE[15]  // first pair and last
  } loop_state_e;

  // program entry points
  localparam int unsigned ENTRY_ZEROIZE = 0;
  localparam int unsigned ENTRY_IMPORT = 2;
  localparam int unsigned ENTRY_CLEAN = 14;
  localparam int unsigned ENTRY_VERIFY = 20;
  localparam int unsigned ENTRY_KEYGEN = 123;
  localparam int unsigned ENTRY_SIGN = 163;
  localparam int unsigned ENTRY_SCRUB = 400;
  localparam int unsigned ENTRY_REVOKE = 403;

  typedef logic [PC_LEVELS*PC_DIGIT_W-1:0] pc_digits_t;

  // branch target as base-15 digits, most significant first
  function automatic pc_digits_t pc_digits(input int unsigned addr);
    return {
      4'(addr / (PC_DIGITS * PC_DIGITS)), 4'((addr / PC_DIGITS) % PC_DIGITS), 4'(addr % PC_DIGITS)
    };
  endfunction

endpackage
