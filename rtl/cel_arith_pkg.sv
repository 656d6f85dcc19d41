// Widths and column mapping shared by the arithmetic lanes and the matrix bank.
package cel_arith_pkg;
  import cel_pkg::*;

  // ---------------------------------------------------------------------------
  // REDUCTION
  // ---------------------------------------------------------------------------
  localparam int unsigned RED_IN_W = 22;  // reducer input, accumulators included
  localparam int unsigned RED_SHIFT = 22;  // mu = floor(2^22 / q)
  localparam int unsigned RED_MU_W = 21;  // q >= 3
  localparam int unsigned FOLD_SHIFT = 20;  // accumulators fold bits 21:20 back with 2^20 mod q
  localparam int unsigned PROD_W = 2 * ELEM_W;

  // per-set constants built at load
  typedef struct packed {
    logic [ELEM_W-1:0]   p;
    logic [ELEM_W-1:0]   z;
    logic [RED_MU_W-1:0] mu_p;
    logic [RED_MU_W-1:0] mu_z;
    logic [ELEM_W-1:0]   fold_p;  // 2^20 mod p
    logic [ELEM_W-1:0]   fold_z;  // 2^20 mod z
  } red_const_t;

  // reduction constants of one pass
  typedef struct packed {
    logic [ELEM_W-1:0] modulus;
    logic [RED_MU_W-1:0] mu;
    logic [ELEM_W-1:0] fold;  // 2^20 mod q
  } pass_red_t;

  function automatic pass_red_t pass_red(input red_const_t constants, input logic reduce_z);
    pass_red_t red;
    red.modulus = reduce_z ? constants.z : constants.p;
    red.mu = reduce_z ? constants.mu_z : constants.mu_p;
    red.fold = reduce_z ? constants.fold_z : constants.fold_p;
    return red;
  endfunction

  // The row-pair fields lead this struct and the next, so the other fields keep their bits in
  // every build.

  // one pass of row broadcasts through the lanes, then a drain
  typedef struct packed {
    logic pair;  // two rows a cycle, LANES = 16 only
    logic dual;  // row columns split over both halves
    logic reduce_z;  // reduces modulo z
    logic [N_W-1:0] rows;  // matrix rows
    logic [2:0] chunks;  // bank words per row and half, 1 to 4
    logic s_row;  // one more row: s times the s-row element
    logic id_row;  // one more row: the identity part, times 1
    logic [N_W-1:0] cols;  // result columns
  } pass_cfg_t;

  // row issued by a pass, as it meets the bank data
  typedef struct packed {
    logic pair;  // the upper lanes take the next row
    elem_t elem_hi;  // element of the upper lanes' row
    logic valid;
    logic id_row;
    logic first;
    logic [2:0] slot;
    elem_t elem;
  } pass_meta_t;

  localparam int unsigned RED_STAGES = 5;  // Barrett reducer
  localparam int unsigned RED_DELAY = RED_STAGES + 1;  // drain to reduced column

  // ROW PAIRS
  // At 16 lanes a row of up to 128 columns fills the lower eight lanes of a half, so the upper
  // eight take the next row and the two partial sums are added at the drain.
  localparam int unsigned PAIR_LANES = 16;
  localparam int unsigned PAIR_COLS = PAIR_LANES / 2 * COLS_PER_GROUP;

  function automatic bit pairs_built(input int unsigned lanes);
    return lanes == PAIR_LANES;
  endfunction

  // drain add: lane value registered, the upper lane's value carried over, then the sum
  function automatic int unsigned pair_stages(input int unsigned lanes);
    return pairs_built(lanes) ? 2 : 0;
  endfunction

  function automatic logic row_pairs(input int unsigned lanes, input logic [N_W-1:0] cols);
    return pairs_built(lanes) && (32'(cols) <= PAIR_COLS);
  endfunction

  // where the element pipeline sends a result pair
  localparam logic [1:0] DEST_FIFO = 2'd0;  // u of a matrix row, to the row broadcast
  localparam logic [1:0] DEST_ID_ROW = 2'd1;  // u of the identity part
  localparam logic [1:0] DEST_Y = 2'd2;  // y or u' times g^x, into the y bank

  // ---------------------------------------------------------------------------
  // MEMORY WORDS
  // ---------------------------------------------------------------------------
  localparam int unsigned GTAB_DEPTH = 1024;  // entries per set, z < 1024
  localparam int unsigned GTAB_ADDR_W = $clog2(PARAM_SETS * GTAB_DEPTH);
  localparam int unsigned GTAB_CHECK_W = cel_secded_pkg::hamming_bits(ELEM_W) + 1;
  localparam int unsigned GTAB_WORD_W = ELEM_W + GTAB_CHECK_W;

  localparam int unsigned CHALL1_DATA_W = 2 * ELEM_W;  // two elements per word
  localparam int unsigned CHALL1_DEPTH = MAX_T / 2;
  localparam int unsigned CHALL1_ADDR_W = $clog2(CHALL1_DEPTH);
  localparam int unsigned CHALL1_CHECK_W = cel_secded_pkg::hamming_bits(CHALL1_DATA_W) + 1;
  localparam int unsigned CHALL1_WORD_W = CHALL1_DATA_W + CHALL1_CHECK_W;

  localparam int unsigned BANK_DATA_W = COLS_PER_GROUP * ELEM_W;
  localparam int unsigned BANK_CHECK_W = cel_secded_pkg::hamming_bits(BANK_DATA_W) + 1;
  localparam int unsigned BANK_WORD_W = BANK_DATA_W + BANK_CHECK_W;
  localparam int unsigned BANK_ADDR_W = 9;
  localparam int unsigned COL_W = $clog2(COLS_PER_GROUP);
  localparam int unsigned DRAIN_W = COL_W + 3;  // {slot, column} of a drain

  // Rows of up to 255 columns need up to four chunks of one half at four
  // lanes, so the bank is twice as deep there.
  function automatic int unsigned bank_depth(input int unsigned lanes);
    return (lanes <= 4) ? 512 : 256;
  endfunction

  // accumulators per column: chunks of one half that a row of MAX_N columns needs
  function automatic int unsigned acc_slots(input int unsigned lanes);
    return MAX_N / (lanes * COLS_PER_GROUP);
  endfunction

  // element sources of the matrix bank's row writer
  typedef enum logic [1:0] {
    SrcP,
    SrcZ,
    SrcS
  } mat_src_e;

  // ---------------------------------------------------------------------------
  // E' STORE
  // ---------------------------------------------------------------------------
  // Word address {round, word}; each word keeps its own address under the check
  // bits, and the top address bits pick one of the macros.
  localparam int unsigned EST_ELEMS = 4;  // elements per word
  localparam int unsigned EST_DATA_W = EST_ELEMS * ELEM_W;
  localparam int unsigned EST_WORD_IDX_W = $clog2(MAX_N / EST_ELEMS);
  localparam int unsigned EST_ADDR_W = ROUND_W + EST_WORD_IDX_W;
  localparam int unsigned EST_CODE_W = EST_ADDR_W + 1 + EST_DATA_W;  // address, flag, data
  localparam int unsigned EST_CHECK_W = cel_secded_pkg::hamming_bits(EST_CODE_W) + 1;
  localparam int unsigned EST_WORD_W = EST_CHECK_W + EST_CODE_W;  // one 64-bit macro word
  localparam int unsigned EST_MACRO_DEPTH = 2048;
  localparam int unsigned EST_LOCAL_W = $clog2(EST_MACRO_DEPTH);
  localparam int unsigned EST_MACROS = 1 << (EST_ADDR_W - EST_LOCAL_W);

  // start of one e' vector transfer between cel_arith and cel_mat
  typedef struct packed {
    logic read;  // from the store to cel_arith, else from cel_arith into the store
    logic [ROUND_W-1:0] round;
    logic round_parity;  // taken with the command, checked by the store
    logic buffer;  // v buffer that receives e - e'
  } ep_start_t;

  // two elements of e-bar written into the e flops
  typedef struct packed {
    logic [N_W-1:0] index;
    logic [1:0] valid;
    elem_t [1:0] elem;
  } e_write_t;

  // element offset + i of a vector, for the one-hot index i
  function automatic elem_t pick_hot(input elem_t [MAX_N-1:0] vector, input logic [MAX_N-1:0] hot,
                                     input int unsigned offset);
    elem_t value;
    value = '0;
    for (int unsigned j = 0; j + offset < MAX_N; j++) begin
      value = value | (vector[j+offset] & {ELEM_W{hot[j]}});
    end
    return value;
  endfunction

endpackage
