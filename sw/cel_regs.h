/* Celandine-PQC register and record layout */
#ifndef CEL_REGS_H
#define CEL_REGS_H

/* REGISTER OFFSETS */
#define CEL_REG_ID              0x000u
#define CEL_REG_HWCFG           0x004u
#define CEL_REG_CTRL            0x008u
#define CEL_REG_STATUS          0x00Cu
#define CEL_REG_RING_BASE_LO    0x010u
#define CEL_REG_RING_BASE_HI    0x014u
#define CEL_REG_RING_SIZE       0x018u
#define CEL_REG_RING_PROD       0x01Cu
#define CEL_REG_RING_CONS       0x020u
#define CEL_REG_CPL_BASE_LO     0x024u
#define CEL_REG_CPL_BASE_HI     0x028u
#define CEL_REG_CPL_PROD        0x02Cu
#define CEL_REG_CPL_CONS        0x030u
#define CEL_REG_ABORT           0x034u
#define CEL_REG_RUNNING         0x038u
#define CEL_REG_IRQ_STATUS      0x040u
#define CEL_REG_IRQ_ENABLE      0x044u
#define CEL_REG_COAL_COUNT      0x048u
#define CEL_REG_COAL_TIMER      0x04Cu
#define CEL_REG_ALARM_CAUSE     0x050u
#define CEL_REG_LC_STATE        0x054u
#define CEL_REG_CORR_COUNT      0x058u
#define CEL_REG_CYCLES_LO       0x060u
#define CEL_REG_CYCLES_HI       0x064u
#define CEL_REG_SHAKE_BUSY_LO   0x068u
#define CEL_REG_SHAKE_BUSY_HI   0x06Cu
#define CEL_REG_CNT_CTRL        0x070u
#define CEL_REG_BUS_BOUND       0x074u
#define CEL_REG_ENT_BOUND       0x078u
#define CEL_REG_PS_MODE         0x080u
#define CEL_REG_PS_P            0x084u
#define CEL_REG_PS_Z            0x088u
#define CEL_REG_PS_G            0x08Cu
#define CEL_REG_PS_N            0x090u
#define CEL_REG_PS_K            0x094u
#define CEL_REG_PS_M            0x098u
#define CEL_REG_PS_T            0x09Cu
#define CEL_REG_PS_W            0x0A0u
#define CEL_REG_PS_BUDGET_V     0x0A4u
#define CEL_REG_PS_BUDGET_W     0x0A8u
#define CEL_REG_PS_BUDGET_E     0x0ACu
#define CEL_REG_PS_BUDGET_EROUND 0x0B0u
#define CEL_REG_PS_BUDGET_UROUND 0x0B4u
#define CEL_REG_PS_BUDGET_C1    0x0B8u
#define CEL_REG_PS_BUDGET_C2    0x0BCu
#define CEL_REG_PS_LOAD         0x0C0u
#define CEL_REG_PS_STATUS       0x0C4u
#define CEL_REG_PS_SEL          0x0C8u
#define CEL_REG_PS_GEN          0x0CCu
#define CEL_REG_PS_SIG_BYTES    0x0D0u
#define CEL_REG_PS_PK_BYTES     0x0D4u
#define CEL_REG_TEST_SEED(j)    (0x100u + 4u * (unsigned)(j))
#define CEL_REG_TEST_SALT(j)    (0x140u + 4u * (unsigned)(j))
#define CEL_TEST_WORDS          16u
#define CEL_REG_SLOT_VALID      0x180u
#define CEL_REG_SLOT_SEL        0x184u
#define CEL_REG_SLOT_INFO       0x188u
#define CEL_REG_PRESIGN         0x190u

/* ID */
#define CEL_ID_VALUE            0x43454C31u

/* HWCFG */
#define CEL_HWCFG_LANES_SHIFT          0u
#define CEL_HWCFG_LANES_MASK           0x1Fu
#define CEL_HWCFG_KECCAK_ROUNDS_SHIFT  5u
#define CEL_HWCFG_KECCAK_ROUNDS_MASK   0x7u
#define CEL_HWCFG_KEY_SLOTS_SHIFT      8u
#define CEL_HWCFG_KEY_SLOTS_MASK       0x3Fu
#define CEL_HWCFG_DESC_PREFETCH_SHIFT  14u
#define CEL_HWCFG_DESC_PREFETCH_MASK   0xFu
#define CEL_HWCFG_PARAM_SETS_SHIFT     18u
#define CEL_HWCFG_PARAM_SETS_MASK      0x7u
#define CEL_HWCFG_PATHS_SHIFT          21u
#define CEL_HWCFG_PATHS_MASK           0x3u

/* CTRL */
#define CEL_CTRL_RING_EN        (1u << 0)
#define CEL_CTRL_QUIESCE        (1u << 1)
#define CEL_CTRL_RING_RESET     (1u << 2)
#define CEL_CTRL_TEST_SEEDS     (1u << 3)

/* STATUS */
#define CEL_STATUS_IDLE         (1u << 0)
#define CEL_STATUS_READY        (1u << 1)
#define CEL_STATUS_RING_STOPPED (1u << 2)
#define CEL_STATUS_JOB_ACTIVE   (1u << 3)
#define CEL_STATUS_LC_TEST      (1u << 4)
#define CEL_STATUS_LOAD_BUSY    (1u << 5)
#define CEL_STATUS_ABANDONED    (1u << 6)

/* RING AND COMPLETION REGISTERS */
#define CEL_RING_BASE_LO_MASK   0xFFFFFFC0u
#define CEL_RING_BASE_HI_MASK   0xFFu
#define CEL_CPL_BASE_LO_MASK    0xFFFFFFF0u
#define CEL_CPL_BASE_HI_MASK    0xFFu
#define CEL_RING_SIZE_MASK      0x7Fu
#define CEL_RING_IDX_MASK       0x7Fu
#define CEL_RING_IDX_MODULUS    128u
#define CEL_RING_SIZE_MIN       2u
#define CEL_RING_SIZE_MAX       64u
#define CEL_RUNNING_ACTIVE      (1u << 31)
#define CEL_RUNNING_IDX_MASK    0x7Fu

/* IRQ_STATUS AND IRQ_ENABLE */
#define CEL_IRQ_CPL             (1u << 0)
#define CEL_IRQ_RING_ERROR      (1u << 1)
#define CEL_IRQ_ALARM           (1u << 2)
#define CEL_IRQ_LOAD_DONE       (1u << 3)

#define CEL_COAL_COUNT_MASK     0xFFu
#define CEL_COAL_TIMER_MASK     0xFFFFu

/* ALARM_CAUSE */
#define CEL_ALARM_KECCAK        (1u << 0)
#define CEL_ALARM_SRAM_DED      (1u << 1)
#define CEL_ALARM_ILLEGAL_STATE (1u << 2)
#define CEL_ALARM_BUDGET        (1u << 3)
#define CEL_ALARM_WATCHDOG      (1u << 4)
#define CEL_ALARM_PARITY        (1u << 5)
#define CEL_ALARM_LC_CHANGE     (1u << 6)
#define CEL_ALARM_LC_INVALID    (1u << 7)
#define CEL_ALARM_VERIFY_REJECT (1u << 8)
#define CEL_ALARM_BUS_STALL     (1u << 9)

/* BUS_BOUND AND ENT_BOUND */
#define CEL_BOUND_MASK          0xFFFFFFu
#define CEL_BOUND_FLOOR         0x1000u
#define CEL_BOUND_RESET         0x100000u

/* LIFECYCLE */
#define CEL_LC_STATE_MASK       0xFFu
#define CEL_LC_TEST             0xA5u
#define CEL_LC_PROD             0x3Cu

/* CNT_CTRL */
#define CEL_CNT_CTRL_ENABLE     (1u << 0)
#define CEL_CNT_CTRL_CLEAR      (1u << 1)

/* PS_MODE */
#define CEL_PS_MODE_VARIANT_SHIFT 0u
#define CEL_PS_MODE_VARIANT_MASK  0x1u
#define CEL_PS_MODE_TREE_SHIFT    1u
#define CEL_PS_MODE_TREE_MASK     0x1u
#define CEL_PS_MODE_LAMBDA_SHIFT  2u
#define CEL_PS_MODE_LAMBDA_MASK   0x3u
#define CEL_VARIANT_RSDP        0u
#define CEL_VARIANT_RSDPG       1u
#define CEL_TREE_TRUNCATED      0u
#define CEL_TREE_FAST           1u
#define CEL_LAMBDA_128          0u
#define CEL_LAMBDA_192          1u
#define CEL_LAMBDA_256          2u
#define CEL_PS_MODE(variant, tree, lambda)                 \
  ((((unsigned)(variant) & CEL_PS_MODE_VARIANT_MASK)       \
    << CEL_PS_MODE_VARIANT_SHIFT) |                        \
   (((unsigned)(tree) & CEL_PS_MODE_TREE_MASK)             \
    << CEL_PS_MODE_TREE_SHIFT) |                           \
   (((unsigned)(lambda) & CEL_PS_MODE_LAMBDA_MASK)         \
    << CEL_PS_MODE_LAMBDA_SHIFT))

/* PS field widths */
#define CEL_PS_ELEM_MASK        0x3FFu
#define CEL_PS_NKM_MASK         0x1FFu
#define CEL_PS_TW_MASK          0x7FFu
#define CEL_PS_BUDGET_MASK      0xFFFFu

/* PS_LOAD, PS_SEL */
#define CEL_PS_SET_MASK         0x3u
#define CEL_PARAM_SETS          4u

/* PS_STATUS */
#define CEL_PS_STATUS_BUSY          (1u << 0)
#define CEL_PS_STATUS_RESULT_SHIFT  8u
#define CEL_PS_STATUS_RESULT_MASK   0xFu
#define CEL_PS_STATUS_LOADED_SHIFT  16u
#define CEL_PS_STATUS_LOADED_MASK   0xFu

/* load results */
#define CEL_LOAD_OK             0u
#define CEL_LOAD_SET_BUSY       1u
#define CEL_LOAD_RANGE          2u
#define CEL_LOAD_ORDER          3u
#define CEL_LOAD_NOT_READY      4u

#define CEL_PS_GEN_MASK         0xFFu

/* SLOT_SEL, SLOT_INFO, PRESIGN */
#define CEL_SLOT_SEL_MASK           0x1Fu
#define CEL_SLOT_INFO_VALID         (1u << 0)
#define CEL_SLOT_INFO_POLICY_SHIFT  1u
#define CEL_SLOT_INFO_POLICY_MASK   0x3u
#define CEL_SLOT_INFO_SET_SHIFT     4u
#define CEL_SLOT_INFO_SET_MASK      0x3u
#define CEL_SLOT_INFO_GEN_SHIFT     8u
#define CEL_SLOT_INFO_GEN_MASK      0xFFu
#define CEL_POLICY_NONE         0u
#define CEL_POLICY_VERIFY       1u
#define CEL_POLICY_SIGN_VERIFY  3u
#define CEL_PRESIGN_PARKED      (1u << 0)
#define CEL_PRESIGN_SLOT_SHIFT  1u
#define CEL_PRESIGN_SLOT_MASK   0x1Fu
#define CEL_PRESIGN_SET_SHIFT   6u
#define CEL_PRESIGN_SET_MASK    0x3u

/* JOB DESCRIPTOR */
#define CEL_DESC_BYTES          64u
#define CEL_DESC_OPCODE         0x00u
#define CEL_DESC_FLAGS          0x01u
#define CEL_DESC_SET            0x02u
#define CEL_DESC_SLOT           0x03u
#define CEL_DESC_TAG            0x04u
#define CEL_DESC_MSG_ADDR       0x08u
#define CEL_DESC_MSG_LEN        0x10u
#define CEL_DESC_SIG_LEN        0x14u
#define CEL_DESC_SIG_ADDR       0x18u
#define CEL_DESC_PK_ADDR        0x20u
#define CEL_DESC_PK_LEN         0x28u
#define CEL_DESC_RESERVED       0x2Cu
#define CEL_DESC_RESERVED_BYTES 20u
#define CEL_ADDR_BITS           40u

/* opcodes */
#define CEL_OP_KEYGEN           1u
#define CEL_OP_SIGN             2u
#define CEL_OP_PRESIGN          3u
#define CEL_OP_VERIFY           4u
#define CEL_OP_IMPORT_PK        5u
#define CEL_OP_ZEROIZE_SLOT     6u

/* job flags */
#define CEL_FLAG_VERIFY_AFTER_SIGN (1u << 0)
#define CEL_FLAG_USE_PRESIGN       (1u << 1)

/* COMPLETION RECORD */
#define CEL_CPL_BYTES           16u
#define CEL_CPL_TAG             0x00u
#define CEL_CPL_STATUS          0x04u
#define CEL_CPL_INDEX           0x05u
#define CEL_CPL_STATUS_N        0x06u   /* complement of the status byte */
#define CEL_CPL_OUT_BYTES       0x08u
#define CEL_CPL_INDEX_MASK      0x7Fu
#define CEL_CPL_PHASE           (1u << 7)

/* completion status */
#define CEL_ST_OK               0u
#define CEL_ST_INVALID          1u
#define CEL_ST_FAULT            2u
#define CEL_ST_ABORTED          3u
#define CEL_ST_BUS_ERROR        4u
#define CEL_ST_BAD_JOB          5u
#define CEL_ST_KEY_POLICY       6u
#define CEL_ST_NO_PRESIGN       7u
#define CEL_ST_NO_ENTROPY       8u

#endif
