/* Callington-PDCCH polar decoder register map: byte offsets, field shifts and in-place masks */
#ifndef CAL_POLAR_REGS_H
#define CAL_POLAR_REGS_H

/*
 * Read timing: a transfer takes two cycles, setup and access, with no wait state. A read returns
 * the register as it stood in its setup cycle, so it includes every write completed before that
 * cycle and every event counted up to the cycle before it. A read right after a write to the same
 * register returns the written value. An access already in its access phase when the reset ends
 * gets one wait state.
 */

/* Identification and build */
#define CAL_POLAR_REG_ID                    0x000u
#define CAL_POLAR_ID_VALUE                  0x504F4C52u

#define CAL_POLAR_REG_BUILD                 0x004u
#define CAL_POLAR_BUILD_LIST_SIZE_SHIFT     0u
#define CAL_POLAR_BUILD_LIST_SIZE_MASK      0x000000FFu
#define CAL_POLAR_BUILD_PE_PER_PATH_SHIFT   8u
#define CAL_POLAR_BUILD_PE_PER_PATH_MASK    0x0000FF00u
#define CAL_POLAR_BUILD_SIZES_SHIFT         16u
#define CAL_POLAR_BUILD_SIZES_MASK          0x000F0000u
#define CAL_POLAR_BUILD_RNTIS_SHIFT         20u
#define CAL_POLAR_BUILD_RNTIS_MASK          0x00F00000u
#define CAL_POLAR_BUILD_CHAN_LLR_BITS_SHIFT 24u
#define CAL_POLAR_BUILD_CHAN_LLR_BITS_MASK  0x0F000000u
#define CAL_POLAR_BUILD_INT_LLR_BITS_SHIFT  28u
#define CAL_POLAR_BUILD_INT_LLR_BITS_MASK   0xF0000000u
#define CAL_POLAR_BUILD_VALUE               0x87841008u

/* Status */
#define CAL_POLAR_REG_STATUS                0x008u
#define CAL_POLAR_STATUS_IDLE_SHIFT         0u
#define CAL_POLAR_STATUS_IDLE_MASK          0x00000001u
#define CAL_POLAR_STATUS_CORE_BUSY_SHIFT    1u
#define CAL_POLAR_STATUS_CORE_BUSY_MASK     0x00000002u
#define CAL_POLAR_STATUS_RSP_VALID_SHIFT    2u
#define CAL_POLAR_STATUS_RSP_VALID_MASK     0x00000004u

/* Interrupts, write 1 to clear a status bit */
#define CAL_POLAR_REG_IRQ_STATUS            0x00Cu
#define CAL_POLAR_REG_IRQ_ENABLE            0x010u
#define CAL_POLAR_IRQ_REQ_ERROR_SHIFT       0u
#define CAL_POLAR_IRQ_REQ_ERROR_MASK        0x00000001u
#define CAL_POLAR_IRQ_LLR_ERROR_SHIFT       1u
#define CAL_POLAR_IRQ_LLR_ERROR_MASK        0x00000002u
#define CAL_POLAR_IRQ_ALL_MASK              0x00000003u

/* Counters: 32 bits, saturating, cleared by any write */
#define CAL_POLAR_REG_JOBS                  0x020u
#define CAL_POLAR_REG_DECODES               0x024u
#define CAL_POLAR_REG_FOUND                 0x028u
#define CAL_POLAR_REG_CRC_STOPS             0x02Cu
#define CAL_POLAR_REG_METRIC_STOPS          0x030u
#define CAL_POLAR_REG_SIZES_SKIPPED         0x034u
#define CAL_POLAR_REG_REQ_ERRORS            0x038u
#define CAL_POLAR_REG_LLR_ERRORS            0x03Cu
#define CAL_POLAR_REG_ID_DISCARDS           0x040u
#define CAL_POLAR_NUM_COUNTERS              9u
#define CAL_POLAR_COUNTER_MAX               0xFFFFFFFFu

/* Response status */
#define CAL_POLAR_RSP_NOT_FOUND             0u
#define CAL_POLAR_RSP_FOUND                 1u
#define CAL_POLAR_RSP_REQ_ERROR             2u
#define CAL_POLAR_RSP_LLR_ERROR             3u

#endif /* CAL_POLAR_REGS_H */
