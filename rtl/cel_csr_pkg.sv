// Register map and local encodings of the register block.
package cel_csr_pkg;

  localparam int unsigned REG_IDX_W = 10;  // word index, paddr[11:2]

  // corrected-upset pulses: arithmetic, matrix, trees, keys, DMA, job queue, sequencer
  localparam int unsigned SEC_SOURCES = 7;
  // and the register block's own: the parameter-set table and the wait bounds
  localparam int unsigned COUNT_SOURCES = SEC_SOURCES + 2;
  localparam int unsigned SEC_SUM_W = $clog2(COUNT_SOURCES + 1);

  // ---------------------------------------------------------------------------
  // REGISTER WORD INDICES
  // ---------------------------------------------------------------------------
  localparam logic [REG_IDX_W-1:0] REG_ID = 10'h000;
  localparam logic [REG_IDX_W-1:0] REG_HWCFG = 10'h001;
  localparam logic [REG_IDX_W-1:0] REG_CTRL = 10'h002;
  localparam logic [REG_IDX_W-1:0] REG_STATUS = 10'h003;
  localparam logic [REG_IDX_W-1:0] REG_RING_BASE_LO = 10'h004;
  localparam logic [REG_IDX_W-1:0] REG_RING_BASE_HI = 10'h005;
  localparam logic [REG_IDX_W-1:0] REG_RING_SIZE = 10'h006;
  localparam logic [REG_IDX_W-1:0] REG_RING_PROD = 10'h007;
  localparam logic [REG_IDX_W-1:0] REG_RING_CONS = 10'h008;
  localparam logic [REG_IDX_W-1:0] REG_CPL_BASE_LO = 10'h009;
  localparam logic [REG_IDX_W-1:0] REG_CPL_BASE_HI = 10'h00A;
  localparam logic [REG_IDX_W-1:0] REG_CPL_PROD = 10'h00B;
  localparam logic [REG_IDX_W-1:0] REG_CPL_CONS = 10'h00C;
  localparam logic [REG_IDX_W-1:0] REG_ABORT = 10'h00D;
  localparam logic [REG_IDX_W-1:0] REG_RUNNING = 10'h00E;
  localparam logic [REG_IDX_W-1:0] REG_IRQ_STATUS = 10'h010;
  localparam logic [REG_IDX_W-1:0] REG_IRQ_ENABLE = 10'h011;
  localparam logic [REG_IDX_W-1:0] REG_COAL_COUNT = 10'h012;
  localparam logic [REG_IDX_W-1:0] REG_COAL_TIMER = 10'h013;
  localparam logic [REG_IDX_W-1:0] REG_ALARM_CAUSE = 10'h014;
  localparam logic [REG_IDX_W-1:0] REG_LC_STATE = 10'h015;
  localparam logic [REG_IDX_W-1:0] REG_CORR_COUNT = 10'h016;
  localparam logic [REG_IDX_W-1:0] REG_CYCLES_LO = 10'h018;
  localparam logic [REG_IDX_W-1:0] REG_CYCLES_HI = 10'h019;
  localparam logic [REG_IDX_W-1:0] REG_SHAKE_BUSY_LO = 10'h01A;
  localparam logic [REG_IDX_W-1:0] REG_SHAKE_BUSY_HI = 10'h01B;
  localparam logic [REG_IDX_W-1:0] REG_CNT_CTRL = 10'h01C;
  localparam logic [REG_IDX_W-1:0] REG_BUS_BOUND = 10'h01D;
  localparam logic [REG_IDX_W-1:0] REG_ENT_BOUND = 10'h01E;
  localparam logic [REG_IDX_W-1:0] REG_PS_MODE = 10'h020;
  localparam logic [REG_IDX_W-1:0] REG_PS_P = 10'h021;
  localparam logic [REG_IDX_W-1:0] REG_PS_Z = 10'h022;
  localparam logic [REG_IDX_W-1:0] REG_PS_G = 10'h023;
  localparam logic [REG_IDX_W-1:0] REG_PS_N = 10'h024;
  localparam logic [REG_IDX_W-1:0] REG_PS_K = 10'h025;
  localparam logic [REG_IDX_W-1:0] REG_PS_M = 10'h026;
  localparam logic [REG_IDX_W-1:0] REG_PS_T = 10'h027;
  localparam logic [REG_IDX_W-1:0] REG_PS_W = 10'h028;
  localparam logic [REG_IDX_W-1:0] REG_PS_BUDGET_V = 10'h029;
  localparam logic [REG_IDX_W-1:0] REG_PS_BUDGET_W = 10'h02A;
  localparam logic [REG_IDX_W-1:0] REG_PS_BUDGET_E = 10'h02B;
  localparam logic [REG_IDX_W-1:0] REG_PS_BUDGET_EROUND = 10'h02C;
  localparam logic [REG_IDX_W-1:0] REG_PS_BUDGET_UROUND = 10'h02D;
  localparam logic [REG_IDX_W-1:0] REG_PS_BUDGET_C1 = 10'h02E;
  localparam logic [REG_IDX_W-1:0] REG_PS_BUDGET_C2 = 10'h02F;
  localparam logic [REG_IDX_W-1:0] REG_PS_LOAD = 10'h030;
  localparam logic [REG_IDX_W-1:0] REG_PS_STATUS = 10'h031;
  localparam logic [REG_IDX_W-1:0] REG_PS_SEL = 10'h032;
  localparam logic [REG_IDX_W-1:0] REG_PS_GEN = 10'h033;
  localparam logic [REG_IDX_W-1:0] REG_PS_SIG_BYTES = 10'h034;
  localparam logic [REG_IDX_W-1:0] REG_PS_PK_BYTES = 10'h035;
  localparam logic [REG_IDX_W-5:0] REG_TEST_SEED_PAGE = 6'h04;  // 0x100 .. 0x13C
  localparam logic [REG_IDX_W-5:0] REG_TEST_SALT_PAGE = 6'h05;  // 0x140 .. 0x17C
  localparam logic [REG_IDX_W-1:0] REG_SLOT_VALID = 10'h060;
  localparam logic [REG_IDX_W-1:0] REG_SLOT_SEL = 10'h061;
  localparam logic [REG_IDX_W-1:0] REG_SLOT_INFO = 10'h062;
  localparam logic [REG_IDX_W-1:0] REG_PRESIGN = 10'h064;

  localparam logic [31:0] ID_VALUE = 32'h43454C31;

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  // CTRL bits that hold state, RING_RESET is a pulse
  typedef struct packed {
    logic test_seeds;
    logic quiesce;
    logic ring_en;
  } ctrl_t;

  typedef struct packed {
    logic load_done;
    logic alarm;
    logic ring_error;
    logic cpl;
  } irq_t;

  typedef struct packed {
    logic bus_stall;
    logic verify_reject;
    logic lc_invalid;
    logic lc_change;
    logic parity;
    logic watchdog;
    logic budget;
    logic illegal_state;
    logic sram_ded;
    logic keccak;
  } alarm_cause_t;

  // APB request captured in its setup phase
  typedef struct packed {
    logic                 write;
    logic [REG_IDX_W-1:0] index;
    logic [31:0]          wdata;
    logic [3:0]           strb;
  } apb_req_t;

  localparam int unsigned TEST_WORDS = 16;
  localparam int unsigned TEST_WORD_W = $clog2(TEST_WORDS);
  localparam int unsigned TEST_BYTE_W = TEST_WORD_W + 2;

  // ---------------------------------------------------------------------------
  // LOAD RESULTS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    LOAD_OK = 4'd0,
    LOAD_SET_BUSY = 4'd1,
    LOAD_RANGE = 4'd2,
    LOAD_ORDER = 4'd3,
    LOAD_NOT_READY = 4'd4
  } load_result_e;

  // ---------------------------------------------------------------------------
  // LIFECYCLE CLASSES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LC_CLASS_PROD = 2'd0,
    LC_CLASS_TEST = 2'd1,
    LC_CLASS_INVALID = 2'd2
  } lc_class_e;

endpackage
