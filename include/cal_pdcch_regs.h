/* Callington-PDCCH register map: byte offsets, field shifts and in-place masks */
#ifndef CAL_PDCCH_REGS_H
#define CAL_PDCCH_REGS_H

/* Identification and build */
#define CAL_REG_ID                      0x0000u
#define CAL_ID_VALUE                    0x43414C31u

#define CAL_REG_BUILD                   0x0004u
#define CAL_BUILD_CELLS_SHIFT           0u
#define CAL_BUILD_CELLS_MASK            0x0000000Fu
#define CAL_BUILD_LANES_SHIFT           4u
#define CAL_BUILD_LANES_MASK            0x000000F0u
#define CAL_BUILD_JOB_BYTES_SHIFT       8u
#define CAL_BUILD_JOB_BYTES_MASK        0x0000FF00u
#define CAL_BUILD_CROSS_CARRIER_SHIFT   16u
#define CAL_BUILD_CROSS_CARRIER_MASK    0x00010000u

/* Global controls */
#define CAL_REG_EPOCH                   0x0008u
#define CAL_EPOCH_SHIFT                 0u
#define CAL_EPOCH_MASK                  0x00000003u

#define CAL_REG_DEADLINE                0x000Cu
#define CAL_DEADLINE_SHIFT              0u
#define CAL_DEADLINE_MASK               0x0000FFFFu
#define CAL_DEADLINE_RESET              8000u

#define CAL_REG_CELL_ACTIVE             0x0010u
#define CAL_CELL_ACTIVE_MASK            0x000000FFu
#define CAL_CELL_ACTIVE_BIT(c)          (1u << (c))

#define CAL_REG_STATUS                  0x0014u
#define CAL_STATUS_INIT_DONE_SHIFT      0u
#define CAL_STATUS_INIT_DONE_MASK       0x00000001u
#define CAL_STATUS_PENDING_SHIFT        8u
#define CAL_STATUS_PENDING_MASK         0x0000FF00u
#define CAL_STATUS_CONFIGURED_SHIFT     16u
#define CAL_STATUS_CONFIGURED_MASK      0x00FF0000u

/* Interrupts */
#define CAL_REG_IRQ_STATUS              0x0100u
#define CAL_REG_IRQ_ENABLE              0x0104u
#define CAL_IRQ_COMMIT_REFUSED_SHIFT    0u
#define CAL_IRQ_COMMIT_REFUSED_MASK     0x00000001u
#define CAL_IRQ_TICK_ERROR_SHIFT        1u
#define CAL_IRQ_TICK_ERROR_MASK         0x00000002u
#define CAL_IRQ_COMMON_OVERFLOW_SHIFT   2u
#define CAL_IRQ_COMMON_OVERFLOW_MASK    0x00000004u
#define CAL_IRQ_LATE_PLAN_SHIFT         3u
#define CAL_IRQ_LATE_PLAN_MASK          0x00000008u
#define CAL_IRQ_BAD_RESULT_SHIFT        4u
#define CAL_IRQ_BAD_RESULT_MASK         0x00000010u
#define CAL_IRQ_ALL_MASK                0x0000001Fu

/* Global error counters */
#define CAL_REG_TICK_ERRORS             0x0110u
#define CAL_REG_STALE_RESULTS           0x0114u
#define CAL_REG_BAD_RESULTS             0x0118u

/* Per-cell configuration block */
#define CAL_MAX_CELLS                   8u
#define CAL_NUM_CORESETS                3u
#define CAL_NUM_SETS                    10u
#define CAL_ROW_WORDS                   4u

#define CAL_CELL_BASE(c)                (0x1000u + 0x400u * (unsigned)(c))

#define CAL_CELL_COMMIT                 0x000u
#define CAL_COMMIT_REQUEST_SHIFT        0u
#define CAL_COMMIT_REQUEST_MASK         0x00000001u

#define CAL_CELL_STATUS                 0x004u
#define CAL_CELL_STATUS_PENDING_SHIFT   0u
#define CAL_CELL_STATUS_PENDING_MASK    0x00000001u
#define CAL_CELL_STATUS_CONFIGURED_SHIFT 1u
#define CAL_CELL_STATUS_CONFIGURED_MASK 0x00000002u
#define CAL_CELL_STATUS_REFUSED_SHIFT   2u
#define CAL_CELL_STATUS_REFUSED_MASK    0x00000004u
#define CAL_CELL_STATUS_AT_SWAP_SHIFT   3u
#define CAL_CELL_STATUS_AT_SWAP_MASK    0x00000008u
#define CAL_CELL_STATUS_REASON_SHIFT    4u
#define CAL_CELL_STATUS_REASON_MASK     0x000000F0u
#define CAL_CELL_STATUS_SCHEDULED_SHIFT 8u
#define CAL_CELL_STATUS_SCHEDULED_MASK  0x00000100u

/* Refusal reasons */
#define CAL_REFUSE_NONE                 0u
#define CAL_REFUSE_NUMEROLOGY           1u
#define CAL_REFUSE_PERIODICITY          2u
#define CAL_REFUSE_OFFSET               3u
#define CAL_REFUSE_DURATION             4u
#define CAL_REFUSE_M                    5u
#define CAL_REFUSE_N_CCE                6u
#define CAL_REFUSE_LIMIT                7u
#define CAL_REFUSE_SYMBOL               8u
#define CAL_REFUSE_HASH                 9u
#define CAL_REFUSE_PRIORITY             10u
#define CAL_REFUSE_OCCASIONS            11u
#define CAL_REFUSE_DCI_SIZE             12u
#define CAL_REFUSE_CORESET              13u
#define CAL_REFUSE_SCHEDULING           14u
#define CAL_REFUSE_VARIANTS             15u

/* Shadow settings */
#define CAL_CELL_LIMITS                 0x010u
#define CAL_LIMITS_CAND_SHIFT           0u
#define CAL_LIMITS_CAND_MASK            0x000007FFu
#define CAL_LIMITS_CCE_SHIFT            16u
#define CAL_LIMITS_CCE_MASK             0x0FFF0000u

#define CAL_CELL_IDENTITY               0x014u
#define CAL_IDENTITY_C_RNTI_SHIFT       0u
#define CAL_IDENTITY_C_RNTI_MASK        0x0000FFFFu
#define CAL_IDENTITY_CELL_ID_SHIFT      16u
#define CAL_IDENTITY_CELL_ID_MASK       0x03FF0000u

#define CAL_CELL_HASH_D                 0x018u
#define CAL_CELL_HASH_A(p)              (0x01Cu + 4u * (unsigned)(p))
#define CAL_HASH_VALUE_SHIFT            0u
#define CAL_HASH_VALUE_MASK             0x0001FFFFu

#define CAL_CELL_SCHEDULING             0x028u
#define CAL_SCHED_NUMEROLOGY_SHIFT      0u
#define CAL_SCHED_NUMEROLOGY_MASK       0x00000007u
#define CAL_SCHED_N_CI_SHIFT            4u
#define CAL_SCHED_N_CI_MASK             0x00000070u
#define CAL_SCHED_CELL_SHIFT            8u
#define CAL_SCHED_CELL_MASK             0x00000700u
#define CAL_SCHED_SCHEDULED_SHIFT       12u
#define CAL_SCHED_SCHEDULED_MASK        0x00001000u

#define CAL_CELL_DELAYS                 0x02Cu
#define CAL_DELAYS_SWITCH_SHIFT         0u
#define CAL_DELAYS_SWITCH_MASK          0x0000000Fu
#define CAL_DELAYS_SKIP_SHIFT           4u
#define CAL_DELAYS_SKIP_MASK            0x000000F0u
#define CAL_DELAYS_FALLBACK_SHIFT       8u
#define CAL_DELAYS_FALLBACK_MASK        0x00000F00u
#define CAL_DELAYS_TIMER_SHIFT          16u
#define CAL_DELAYS_TIMER_MASK           0xFFFF0000u

#define CAL_CELL_SKIP_DURATIONS         0x030u
#define CAL_SKIP_DURATION_SHIFT(i)      (8u * (unsigned)(i))
#define CAL_SKIP_DURATION_MASK(i)       (0xFFu << CAL_SKIP_DURATION_SHIFT(i))

/* Table rows, word w of CORESET p or set k */
#define CAL_CELL_CORESET_WORD(p, w)     (0x100u + 0x10u * (unsigned)(p) + 4u * (unsigned)(w))
#define CAL_CELL_SET_WORD(k, w)         (0x200u + 0x10u * (unsigned)(k) + 4u * (unsigned)(w))
#define CAL_CORESET_WORD(c, p, w)       (CAL_CELL_BASE(c) + CAL_CELL_CORESET_WORD(p, w))
#define CAL_SET_WORD(c, k, w)           (CAL_CELL_BASE(c) + CAL_CELL_SET_WORD(k, w))

/* CORESET row word 0 */
#define CAL_CORESET_N_CCE_SHIFT         0u
#define CAL_CORESET_N_CCE_MASK          0x000001FFu
#define CAL_CORESET_DURATION_SHIFT      16u
#define CAL_CORESET_DURATION_MASK       0x00030000u
#define CAL_CORESET_ENABLE_SHIFT        31u
#define CAL_CORESET_ENABLE_MASK         0x80000000u
/* CORESET row word 1 */
#define CAL_CORESET_SCRAMBLING_ID_SHIFT 0u
#define CAL_CORESET_SCRAMBLING_ID_MASK  0x0000FFFFu

/* Set row word 0 */
#define CAL_SET_SYMBOLS_SHIFT           0u
#define CAL_SET_SYMBOLS_MASK            0x00003FFFu
#define CAL_SET_PRIO_SHIFT              16u
#define CAL_SET_PRIO_MASK               0x000F0000u
#define CAL_SET_CORESET_SHIFT           20u
#define CAL_SET_CORESET_MASK            0x00300000u
#define CAL_SET_COMMON_SHIFT            22u
#define CAL_SET_COMMON_MASK             0x00400000u
#define CAL_SET_SCRAMBLING_CLASS_SHIFT  23u
#define CAL_SET_SCRAMBLING_CLASS_MASK   0x00800000u
#define CAL_SET_GROUP_MASK_SHIFT        24u
#define CAL_SET_GROUP_MASK_MASK         0x03000000u
#define CAL_SET_ENABLE_SHIFT            31u
#define CAL_SET_ENABLE_MASK             0x80000000u
/* Set row word 1 */
#define CAL_SET_PERIODICITY_SHIFT       0u
#define CAL_SET_PERIODICITY_MASK        0x00000FFFu
#define CAL_SET_OFFSET_SHIFT            16u
#define CAL_SET_OFFSET_MASK             0x0FFF0000u
/* Set row word 2 */
#define CAL_SET_DURATION_SHIFT          0u
#define CAL_SET_DURATION_MASK           0x00000FFFu
#define CAL_SET_DCI_SIZE0_SHIFT         16u
#define CAL_SET_DCI_SIZE0_MASK          0x00FF0000u
#define CAL_SET_DCI_SIZE1_SHIFT         24u
#define CAL_SET_DCI_SIZE1_MASK          0xFF000000u
/* Set row word 3, M for L = 1, 2, 4, 8, 16 at level index i */
#define CAL_SET_M_SHIFT(i)              (4u * (unsigned)(i))
#define CAL_SET_M_MASK(i)               (0xFu << CAL_SET_M_SHIFT(i))

/* Per-cell counter block */
#define CAL_COUNTER_BASE(c)             (0x8000u + 0x100u * (unsigned)(c))

#define CAL_CNT_TICKS                   0x00u
#define CAL_CNT_PLANNED_SLOTS           0x04u
#define CAL_CNT_KEPT_CANDIDATES         0x08u
#define CAL_CNT_JOBS                    0x0Cu
#define CAL_CNT_CE_REQUESTS             0x10u
#define CAL_CNT_DROPPED_SETS            0x14u
#define CAL_CNT_COMMON_OVERFLOWS        0x18u
#define CAL_CNT_RESULTS_FOUND           0x1Cu
#define CAL_CNT_SWITCHES                0x20u
#define CAL_CNT_SKIPS                   0x24u
#define CAL_CNT_FALLBACKS               0x28u
#define CAL_CNT_LATE_PLANS              0x2Cu

#define CAL_CELL_STATE                  0x40u
#define CAL_STATE_GROUP1_SHIFT          0u
#define CAL_STATE_GROUP1_MASK           0x00000001u
#define CAL_STATE_SKIPPING_SHIFT        1u
#define CAL_STATE_SKIPPING_MASK         0x00000002u
#define CAL_STATE_SKIP_COUNT_SHIFT      8u
#define CAL_STATE_SKIP_COUNT_MASK       0x0000FF00u
#define CAL_STATE_TIMER_SHIFT           16u
#define CAL_STATE_TIMER_MASK            0xFFFF0000u

#define CAL_CELL_EVENTS                 0x44u
#define CAL_EVENT_COMMON_OVERFLOW_SHIFT 0u
#define CAL_EVENT_COMMON_OVERFLOW_MASK  0x00000001u
#define CAL_EVENT_SET_DROPPED_SHIFT     1u
#define CAL_EVENT_SET_DROPPED_MASK      0x00000002u
#define CAL_EVENT_LEVEL_EMPTY_SHIFT     2u
#define CAL_EVENT_LEVEL_EMPTY_MASK      0x00000004u
#define CAL_EVENT_LATE_PLAN_SHIFT       3u
#define CAL_EVENT_LATE_PLAN_MASK        0x00000008u

#define CAL_CELL_LAST_PLAN              0x48u
#define CAL_LAST_PLAN_CANDIDATES_SHIFT  0u
#define CAL_LAST_PLAN_CANDIDATES_MASK   0x0000FFFFu
#define CAL_LAST_PLAN_CCES_SHIFT        16u
#define CAL_LAST_PLAN_CCES_MASK         0x0FFF0000u
#define CAL_LAST_PLAN_DROPPED_SHIFT     28u
#define CAL_LAST_PLAN_DROPPED_MASK      0xF0000000u

#define CAL_CELL_LAST_PLAN_SLOT         0x4Cu
#define CAL_LAST_PLAN_SLOT_SLOT_SHIFT   0u
#define CAL_LAST_PLAN_SLOT_SLOT_MASK    0x0000007Fu
#define CAL_LAST_PLAN_SLOT_FRAME_SHIFT  16u
#define CAL_LAST_PLAN_SLOT_FRAME_MASK   0x03FF0000u
#define CAL_LAST_PLAN_SLOT_SCHED_SHIFT  28u
#define CAL_LAST_PLAN_SLOT_SCHED_MASK   0x70000000u
#define CAL_LAST_PLAN_SLOT_VALID_SHIFT  31u
#define CAL_LAST_PLAN_SLOT_VALID_MASK   0x80000000u

#endif /* CAL_PDCCH_REGS_H */
