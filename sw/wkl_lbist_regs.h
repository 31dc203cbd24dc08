/* Wakatipu-LBIST register map, byte offsets within the 4 KB APB window, where every
   access takes three cycles (one wait state) */

#ifndef WKL_LBIST_REGS_H
#define WKL_LBIST_REGS_H

/* Identification */
#define WKL_REG_ID                  0x000u
#define WKL_REG_BUILD               0x004u
#define WKL_ID_VALUE                0x574B4C01u

#define WKL_BUILD_HYBRID_SHIFT      0u
#define WKL_BUILD_HYBRID_MASK       0x00000001u
#define WKL_BUILD_PARTITIONS_SHIFT  8u
#define WKL_BUILD_PARTITIONS_MASK   0x0000FF00u
#define WKL_BUILD_CHAINS_SHIFT      16u
#define WKL_BUILD_CHAINS_MASK       0xFFFF0000u

/* Control and status */
#define WKL_REG_CTRL                0x008u
#define WKL_CTRL_START_MASK         0x00000001u
#define WKL_CTRL_ABORT_MASK         0x00000002u
#define WKL_CTRL_MBIST_START_MASK   0x00000004u
#define WKL_CTRL_STORED_START_MASK  0x00000008u

#define WKL_REG_STATUS              0x00Cu
#define WKL_STATUS_BUSY_SHIFT       0u
#define WKL_STATUS_BUSY_MASK        0x00000001u
#define WKL_STATUS_PHASE_SHIFT      1u
#define WKL_STATUS_PHASE_MASK       0x0000001Eu
#define WKL_STATUS_RESULT_SHIFT     5u
#define WKL_STATUS_RESULT_MASK      0x00000060u
#define WKL_STATUS_ABORT_PIN_MASK   0x00000100u
#define WKL_STATUS_PLL_UNLOCKED_MASK 0x00000200u
#define WKL_STATUS_PARITY_ERROR_MASK 0x00000400u
#define WKL_STATUS_FIFO_OVERFLOW_MASK 0x00000800u
#define WKL_STATUS_NO_MAJORITY_MASK 0x00001000u
#define WKL_STATUS_UNRECORDED_MASK  0x00002000u
#define WKL_STATUS_START_ALLOWED_MASK 0x00004000u
#define WKL_STATUS_MBIST_MASK       0x00008000u
#define WKL_STATUS_CHAIN_BUSY_MASK  0x00010000u
#define WKL_STATUS_STORED_MASK      0x00020000u
#define WKL_STATUS_STORED_ALLOWED_MASK 0x00040000u

/* Session phases, STATUS.PHASE */
#define WKL_PHASE_IDLE              0u
#define WKL_PHASE_QUIESCE           1u
#define WKL_PHASE_HOLD              2u
#define WKL_PHASE_SWITCH            3u
#define WKL_PHASE_SEED              4u
#define WKL_PHASE_SHIFT             5u
#define WKL_PHASE_CAPTURE           6u
#define WKL_PHASE_CHECK             7u
#define WKL_PHASE_RESTORE           8u
#define WKL_PHASE_RELEASE           9u
#define WKL_PHASE_SYNC              10u
#define WKL_PHASE_MARCH             11u
#define WKL_PHASE_COLLECT           12u
#define WKL_PHASE_COMMIT            13u
#define WKL_PHASE_HEADER            14u
#define WKL_PHASE_FILL              15u

/* Session results, STATUS.RESULT */
#define WKL_RESULT_NONE             0u
#define WKL_RESULT_PASS             1u
#define WKL_RESULT_FAIL             2u
#define WKL_RESULT_ABORTED          3u

/* Error classes, ERROR and lbist_soc_alarm */
#define WKL_REG_ERROR               0x010u
#define WKL_ERROR_SIGNATURE_MASK    0x00000001u
#define WKL_ERROR_PARITY_MASK       0x00000002u
#define WKL_ERROR_WATCHDOG_MASK     0x00000004u
#define WKL_ERROR_ABORT_MASK        0x00000008u
#define WKL_ERROR_MEMORY_MASK       0x00000010u
#define WKL_ERROR_IMAGE_MASK        0x00000020u
#define WKL_ERROR_ALL_MASK          0x0000003Fu

#define WKL_REG_IRQ_STATUS          0x014u
#define WKL_IRQ_STATUS_DONE_MASK    0x00000001u

#define WKL_REG_IRQ_ENABLE          0x018u
#define WKL_IRQ_ENABLE_ERRORS_MASK  0x0000000Fu
#define WKL_IRQ_ENABLE_DONE_MASK    0x00000010u
#define WKL_IRQ_ENABLE_MEMORY_MASK  0x00000020u
#define WKL_IRQ_ENABLE_IMAGE_MASK   0x00000040u

#define WKL_REG_FENCE               0x01Cu
#define WKL_FENCE_MASK              0x0000FFFFu

/* Session configuration, locked during a session */
#define WKL_REG_PATTERNS            0x020u
#define WKL_PATTERNS_MASK           0x0000FFFFu
#define WKL_REG_SHIFT_LENGTH        0x024u
#define WKL_SHIFT_LENGTH_MASK       0x000000FFu

#define WKL_REG_CLOCK_CFG           0x028u
#define WKL_CLOCK_CFG_SETTLE_SHIFT  0u
#define WKL_CLOCK_CFG_SETTLE_MASK   0x0000001Fu
#define WKL_CLOCK_CFG_SINGLE_PULSE_MASK 0x00000100u
#define WKL_CLOCK_CFG_PE_FORCE_CAPTURE_MASK 0x00000200u
#define WKL_CLOCK_CFG_LOW_TOGGLE_SHIFT 12u
#define WKL_CLOCK_CFG_LOW_TOGGLE_MASK 0x00003000u
#define WKL_SETTLE_MIN              1u
#define WKL_SETTLE_MAX              20u

#define WKL_LOW_TOGGLE_OFF          0u
#define WKL_LOW_TOGGLE_HALF         1u
#define WKL_LOW_TOGGLE_QUARTER      2u
#define WKL_LOW_TOGGLE_EIGHTH       3u

#define WKL_REG_RESEED_CFG          0x02Cu
#define WKL_RESEED_CFG_R_MASK       0x000000FFu
#define WKL_REG_COMPARE_ENABLE      0x030u
#define WKL_COMPARE_ENABLE_MASK     0x0000FFFFu
#define WKL_REG_CAPTURE_ENABLE      0x034u
#define WKL_CAPTURE_ENABLE_MASK     0x0001FFFFu
#define WKL_REG_MACRO_BOUND         0x038u
#define WKL_MACRO_BOUND_MASK        0x0001FFFFu
#define WKL_REG_CHECK_CFG           0x03Cu
#define WKL_CHECK_CFG_GOLDEN_ENABLE_MASK 0x00000001u
#define WKL_REG_QUIESCE_TIMEOUT     0x040u
#define WKL_QUIESCE_TIMEOUT_MASK    0x000FFFFFu
#define WKL_REG_WATCHDOG_LIMIT      0x044u
#define WKL_WATCHDOG_LIMIT_MASK     0x000FFFFFu

/* Scheduler and counters */
#define WKL_REG_SCHED_PERIOD        0x048u
#define WKL_REG_COUNTER_CLEAR       0x050u
#define WKL_COUNTER_CLEAR_RUN_MASK  0x00000001u
#define WKL_COUNTER_CLEAR_FAIL_MASK 0x00000002u
#define WKL_COUNTER_CLEAR_ABORT_MASK 0x00000004u
#define WKL_COUNTER_CLEAR_SKIP_MASK 0x00000008u
#define WKL_COUNTER_CLEAR_MBIST_MASK 0x00000010u
#define WKL_COUNTER_CLEAR_REPAIR_MASK 0x00000020u
#define WKL_COUNTER_CLEAR_TRANSIENT_MASK 0x00000040u
#define WKL_REG_COUNT_RUN           0x054u
#define WKL_REG_COUNT_FAIL          0x058u
#define WKL_REG_COUNT_ABORT         0x05Cu
#define WKL_REG_COUNT_SKIP          0x060u

#define WKL_REG_PROGRESS            0x064u
#define WKL_PROGRESS_PATTERN_SHIFT  0u
#define WKL_PROGRESS_PATTERN_MASK   0x0000FFFFu
#define WKL_PROGRESS_VOTED_SHIFT    16u
#define WKL_PROGRESS_VOTED_MASK     0xFFFF0000u

/* Fail FIFO */
#define WKL_REG_FAIL_STATUS         0x068u
#define WKL_FAIL_STATUS_COUNT_SHIFT 0u
#define WKL_FAIL_STATUS_COUNT_MASK  0x0000007Fu
#define WKL_FAIL_STATUS_DROPPED_SHIFT 16u
#define WKL_FAIL_STATUS_DROPPED_MASK 0xFFFF0000u

#define WKL_REG_FAIL_ENTRY_LO       0x06Cu
#define WKL_FAIL_LO_MISMATCH_SHIFT  0u
#define WKL_FAIL_LO_MISMATCH_MASK   0x0000FFFFu
#define WKL_FAIL_LO_SHIFT_SHIFT     16u
#define WKL_FAIL_LO_SHIFT_MASK      0x00FF0000u
#define WKL_FAIL_LO_CLUSTER_SHIFT   24u
#define WKL_FAIL_LO_CLUSTER_MASK    0x0F000000u
#define WKL_FAIL_LO_NO_MAJORITY_MASK 0x10000000u
#define WKL_FAIL_LO_VALID_MASK      0x80000000u

#define WKL_REG_FAIL_ENTRY_HI       0x070u
#define WKL_FAIL_HI_PATTERN_SHIFT   0u
#define WKL_FAIL_HI_PATTERN_MASK    0x0000FFFFu
#define WKL_FAIL_HI_VALID_MASK      0x80000000u
#define WKL_FAIL_FIFO_DEPTH         64u

/* Signature history */
#define WKL_REG_HIST_INDEX          0x074u
#define WKL_HIST_INDEX_MASK         0x0000007Fu
#define WKL_REG_HIST_DATA_LO        0x078u
#define WKL_REG_HIST_DATA_HI        0x07Cu
#define WKL_REG_HIST_STATUS         0x080u
#define WKL_HIST_STATUS_COUNT_SHIFT 0u
#define WKL_HIST_STATUS_COUNT_MASK  0x000000FFu
#define WKL_HIST_STATUS_UNRECORDED_MASK 0x00000100u
#define WKL_REG_HIST_NO_MAJORITY(i) (0x084u + 4u * (unsigned)(i))
#define WKL_HIST_DEPTH              128u

/* Parity protection */
#define WKL_REG_ERR_INJECT          0x094u
#define WKL_ERR_INJECT_INDEX_SHIFT  0u
#define WKL_ERR_INJECT_INDEX_MASK   0x0000001Fu
#define WKL_ERR_INJECT_FLIP_MASK    0x80000000u
#define WKL_REG_PARITY_STATUS       0x098u
#define WKL_PARITY_STATUS_MASK      0x0003FFFFu
#define WKL_PROTECTED_SEED_LO(s)    (2u * (unsigned)(s))
#define WKL_PROTECTED_SEED_HI(s)    (2u * (unsigned)(s) + 1u)
#define WKL_PROTECTED_GOLDEN_CLUSTER 16u
#define WKL_PROTECTED_GOLDEN_SHARED 17u

/* Compressed configuration, hybrid build only, locked during a session */
#define WKL_REG_COMP_CFG            0x0A0u
#define WKL_COMP_CFG_COMPRESSED_MASK 0x00000001u
#define WKL_COMP_CFG_ISO_OFF_MASK   0x00000002u
#define WKL_COMP_CFG_MASK_ENTRIES_SHIFT 2u
#define WKL_COMP_CFG_MASK_ENTRIES_MASK 0x0000001Cu
#define WKL_COMP_CFG_INIT_CYCLES_SHIFT 8u
#define WKL_COMP_CFG_INIT_CYCLES_MASK 0x00000F00u
#define WKL_MASK_ENTRIES_MAX        4u
#define WKL_INIT_CYCLES_MIN         4u
#define WKL_INIT_CYCLES_MAX         15u
#define WKL_REG_CHAN_CLUSTER_ENABLE 0x0A4u
#define WKL_CHAN_CLUSTER_ENABLE_MASK 0x0000FFFFu

/* Per-cluster results */
#define WKL_REG_FIRST_FAIL(c)       (0x100u + 4u * (unsigned)(c))
#define WKL_FIRST_FAIL_SHIFT_SHIFT  0u
#define WKL_FIRST_FAIL_SHIFT_MASK   0x000000FFu
#define WKL_FIRST_FAIL_PATTERN_SHIFT 8u
#define WKL_FIRST_FAIL_PATTERN_MASK 0x00FFFF00u
#define WKL_FIRST_FAIL_VALID_MASK   0x80000000u

#define WKL_REG_VOTE_FAIL(c)        (0x140u + 4u * (unsigned)(c))
#define WKL_VOTE_FAIL_INTERVAL_SHIFT 0u
#define WKL_VOTE_FAIL_INTERVAL_MASK 0x000003FFu
#define WKL_VOTE_FAIL_VALID_MASK    0x80000000u

#define WKL_REG_SIGNATURE(p)        (0x180u + 4u * (unsigned)(p))

/* Seeds and golden signatures */
#define WKL_REG_SEED_LO(s)          (0x200u + 8u * (unsigned)(s))
#define WKL_REG_SEED_HI(s)          (0x204u + 8u * (unsigned)(s))
#define WKL_REG_GOLDEN_CLUSTER      0x240u
#define WKL_REG_GOLDEN_SHARED       0x244u

/* Masks */
#define WKL_REG_STATIC_MASK_CLU(i)  (0x300u + 4u * (unsigned)(i))
#define WKL_STATIC_MASK_CLU1_MASK   0x0FFFFFFFu
#define WKL_REG_STATIC_MASK_SHR(i)  (0x308u + 4u * (unsigned)(i))
#define WKL_REG_WINDOW(w)           (0x340u + 4u * (unsigned)(w))
#define WKL_WINDOW_VALID_MASK       0x00000001u
#define WKL_WINDOW_CLASS_SHIFT      1u
#define WKL_WINDOW_CLASS_MASK       0x00000002u
#define WKL_WINDOW_CHAIN_SHIFT      2u
#define WKL_WINDOW_CHAIN_MASK       0x000000FCu
#define WKL_WINDOW_FIRST_SHIFT      8u
#define WKL_WINDOW_FIRST_MASK       0x0000FF00u
#define WKL_WINDOW_LAST_SHIFT       16u
#define WKL_WINDOW_LAST_MASK        0x00FF0000u
#define WKL_NUM_WINDOWS             16u

/* Memory BIST results */
#define WKL_REG_MBIST_FAIL_MAP(p)   (0x400u + 4u * (unsigned)(p))
#define WKL_MBIST_POSITIONS         32u

#define WKL_REG_MEM_FAIL_STATUS     0x444u
#define WKL_MEM_FAIL_STATUS_COUNT_SHIFT 0u
#define WKL_MEM_FAIL_STATUS_COUNT_MASK 0x0000007Fu
#define WKL_MEM_FAIL_STATUS_DROPPED_SHIFT 16u
#define WKL_MEM_FAIL_STATUS_DROPPED_MASK 0xFFFF0000u
#define WKL_MEM_FAIL_FIFO_DEPTH     64u

#define WKL_REG_MEM_FAIL_ENTRY      0x448u
#define WKL_MEM_FAIL_ADDRESS_SHIFT  0u
#define WKL_MEM_FAIL_ADDRESS_MASK   0x00000FFFu
#define WKL_MEM_FAIL_OPERATION_SHIFT 12u
#define WKL_MEM_FAIL_OPERATION_MASK 0x00007000u
#define WKL_MEM_FAIL_ELEMENT_SHIFT  15u
#define WKL_MEM_FAIL_ELEMENT_MASK   0x00038000u
#define WKL_MEM_FAIL_BACKGROUND_SHIFT 18u
#define WKL_MEM_FAIL_BACKGROUND_MASK 0x000C0000u
#define WKL_MEM_FAIL_PASS2_MASK     0x00100000u
#define WKL_MEM_FAIL_POSITION_SHIFT 21u
#define WKL_MEM_FAIL_POSITION_MASK  0x03E00000u
#define WKL_MEM_FAIL_PARTITION_SHIFT 26u
#define WKL_MEM_FAIL_PARTITION_MASK 0x7C000000u
#define WKL_MEM_FAIL_VALID_MASK     0x80000000u

#define WKL_REG_MBIST_STATUS        0x44Cu
#define WKL_MBIST_STATUS_RESULT_SHIFT 0u
#define WKL_MBIST_STATUS_RESULT_MASK 0x00000007u
#define WKL_MBIST_STATUS_PASS2_MASK 0x00000008u

/* Memory BIST session results, MBIST_STATUS.RESULT */
#define WKL_MBIST_RESULT_NONE       0u
#define WKL_MBIST_RESULT_PASS       1u
#define WKL_MBIST_RESULT_REPAIRED   2u
#define WKL_MBIST_RESULT_FAIL       3u
#define WKL_MBIST_RESULT_ABORTED    4u

/* Memory BIST configuration, locked during a session except MBIST_SCHED */
#define WKL_REG_MBIST_CFG           0x450u
#define WKL_MBIST_CFG_REPAIR_MASK   0x00000001u
#define WKL_MBIST_CFG_FRESH_MASK    0x00000002u
#define WKL_MBIST_CFG_BACKGROUNDS_SHIFT 4u
#define WKL_MBIST_CFG_BACKGROUNDS_MASK 0x000000F0u

#define WKL_BACKGROUND_SOLID        0u
#define WKL_BACKGROUND_CHECKERBOARD 1u
#define WKL_BACKGROUND_ROW_STRIPE   2u
#define WKL_BACKGROUND_COLUMN_STRIPE 3u

#define WKL_REG_MBIST_SCHED         0x454u
#define WKL_MBIST_SCHED_EVERY_MASK  0x000000FFu

#define WKL_REG_MBIST_DEPTH         0x458u
#define WKL_MBIST_DEPTH_CLUSTER_SHIFT 0u
#define WKL_MBIST_DEPTH_CLUSTER_MASK 0x00000FFFu
#define WKL_MBIST_DEPTH_SHARED_SHIFT 16u
#define WKL_MBIST_DEPTH_SHARED_MASK 0x0FFF0000u
#define WKL_REG_MBIST_POS_CLU       0x45Cu
#define WKL_REG_MBIST_POS_SHR       0x460u

#define WKL_REG_MARCH_LENGTH        0x464u
#define WKL_MARCH_LENGTH_MASK       0x0000000Fu
#define WKL_MARCH_ELEMENTS          8u
#define WKL_REG_PAUSE_LENGTH        0x468u
#define WKL_PAUSE_LENGTH_MASK       0x000FFFFFu

#define WKL_REG_MARCH_ELEM(e)       (0x470u + 4u * (unsigned)(e))
#define WKL_MARCH_OPS_SHIFT         0u
#define WKL_MARCH_OPS_MASK          0x00000007u
#define WKL_MARCH_DOWN_MASK         0x00000008u
#define WKL_MARCH_PAUSE_MASK        0x00000010u
#define WKL_MARCH_WRITE_MASK(i)     (0x00000100u << (2u * (unsigned)(i)))
#define WKL_MARCH_INVERT_MASK(i)    (0x00000200u << (2u * (unsigned)(i)))
#define WKL_MARCH_MAX_OPS           6u

/* Memory BIST counters */
#define WKL_REG_COUNT_MBIST         0x490u
#define WKL_REG_COUNT_REPAIR        0x494u
#define WKL_REG_COUNT_TRANSIENT     0x498u

/* Repair chain */
#define WKL_REG_CHAIN_SELECT        0x4A0u
#define WKL_CHAIN_SELECT_MASK       0x0000001Fu
#define WKL_REG_CHAIN_CTRL          0x4A4u
#define WKL_CHAIN_CTRL_CAPTURE_MASK 0x00000001u
#define WKL_CHAIN_CTRL_UPDATE_MASK  0x00000002u
#define WKL_REG_CHAIN_DATA          0x4A8u

/* Stored-pattern sessions: image window, bus attributes and status. The window registers
   are locked during a session, STORED_SCHED is not. */
#define WKL_REG_IMAGE_BASE_LO       0x4C0u
#define WKL_IMAGE_BASE_LO_MASK      0xFFFFFFF8u
#define WKL_REG_IMAGE_BASE_HI       0x4C4u
#define WKL_REG_IMAGE_SIZE          0x4C8u
#define WKL_IMAGE_SIZE_MASK         0xFFFFFFF8u
#define WKL_IMAGE_SIZE_MIN          128u
#define WKL_REG_IMAGE_CFG           0x4CCu
#define WKL_IMAGE_CFG_ARCACHE_SHIFT 0u
#define WKL_IMAGE_CFG_ARCACHE_MASK  0x0000000Fu
#define WKL_IMAGE_CFG_ARPROT_SHIFT  4u
#define WKL_IMAGE_CFG_ARPROT_MASK   0x00000070u

#define WKL_REG_IMAGE_STATUS        0x4D0u
#define WKL_IMAGE_STATUS_CAUSE_SHIFT 0u
#define WKL_IMAGE_STATUS_CAUSE_MASK 0x0000000Fu
#define WKL_IMAGE_STATUS_DRAIN_MASK 0x00000100u
#define WKL_IMAGE_STATUS_BUS_RESET_MASK 0x00000200u
#define WKL_IMAGE_STATUS_HEADER_OK_MASK 0x00000400u
#define WKL_REG_IMAGE_BAD_ADDR_LO   0x4D4u
#define WKL_REG_IMAGE_BAD_ADDR_HI   0x4D8u
#define WKL_REG_SKIP_PERIODS        0x4DCu
#define WKL_REG_STORED_SCHED        0x4E0u
#define WKL_STORED_SCHED_EVERY_MASK 0x000000FFu

/* Image error causes, IMAGE_STATUS.CAUSE */
#define WKL_IMAGE_CAUSE_NONE        0u
#define WKL_IMAGE_CAUSE_WINDOW      1u
#define WKL_IMAGE_CAUSE_IDENT       2u
#define WKL_IMAGE_CAUSE_VERSION     3u
#define WKL_IMAGE_CAUSE_FORMAT      4u
#define WKL_IMAGE_CAUSE_SIZE        5u
#define WKL_IMAGE_CAUSE_SETTINGS    6u
#define WKL_IMAGE_CAUSE_SLVERR      7u
#define WKL_IMAGE_CAUSE_DECERR      8u
#define WKL_IMAGE_CAUSE_NUMBER      9u
#define WKL_IMAGE_CAUSE_CHECK       10u
#define WKL_IMAGE_CAUSE_CRC         11u
#define WKL_IMAGE_CAUSE_BUS_RESET   12u

/* Image format: identifier, version and the header's size in 64-bit words */
#define WKL_IMAGE_IDENT             0x574B5350u
#define WKL_IMAGE_VERSION           1u
#define WKL_IMAGE_HEADER_WORDS      16u
#define WKL_IMAGE_TRAILER_WORDS     2u

/* Field helpers */
#define WKL_FIELD_GET(value, mask, shift) (((value) & (mask)) >> (shift))
#define WKL_FIELD_PUT(field, mask, shift) (((unsigned)(field) << (shift)) & (mask))

#define WKL_WINDOW_ENTRY(shared, chain, first, last)                    \
  (WKL_WINDOW_VALID_MASK |                                              \
   WKL_FIELD_PUT(shared, WKL_WINDOW_CLASS_MASK, WKL_WINDOW_CLASS_SHIFT) | \
   WKL_FIELD_PUT(chain, WKL_WINDOW_CHAIN_MASK, WKL_WINDOW_CHAIN_SHIFT) | \
   WKL_FIELD_PUT(first, WKL_WINDOW_FIRST_MASK, WKL_WINDOW_FIRST_SHIFT) | \
   WKL_FIELD_PUT(last, WKL_WINDOW_LAST_MASK, WKL_WINDOW_LAST_SHIFT))

#endif
