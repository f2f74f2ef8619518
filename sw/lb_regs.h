/* Lindsborg-LBIST register map, offsets relative to the block base */
#ifndef LB_REGS_H
#define LB_REGS_H

#include <stdint.h>

#define LB_FIELD_GET(reg, field) (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)
#define LB_FIELD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Sizes */
#define LB_NUM_CHAINS    32u
#define LB_NUM_INTERVALS 8u
#define LB_NUM_WSETS     4u
#define LB_WCODE_BITS    3u
#define LB_MAX_SHIFT_LEN 256u

/* CTRL */
#define LB_CTRL                  0x000u
#define LB_CTRL_START_SHIFT      0u
#define LB_CTRL_START_MASK       0x00000001u
#define LB_CTRL_PERIOD_EN_SHIFT  1u
#define LB_CTRL_PERIOD_EN_MASK   0x00000002u
#define LB_CTRL_IRQ_EN_SHIFT     2u
#define LB_CTRL_IRQ_EN_MASK      0x00000004u

/* STATUS, DONE and MISSED_TICK are write-one-to-clear */
#define LB_STATUS                    0x004u
#define LB_STATUS_BUSY_SHIFT         0u
#define LB_STATUS_BUSY_MASK          0x00000001u
#define LB_STATUS_DONE_SHIFT         1u
#define LB_STATUS_DONE_MASK          0x00000002u
#define LB_STATUS_PASS_SHIFT         2u
#define LB_STATUS_PASS_MASK          0x00000004u
#define LB_STATUS_FAIL_SHIFT         3u
#define LB_STATUS_FAIL_MASK          0x00000008u
#define LB_STATUS_ABORTED_SHIFT      4u
#define LB_STATUS_ABORTED_MASK       0x00000010u
#define LB_STATUS_TIMEOUT_SHIFT      5u
#define LB_STATUS_TIMEOUT_MASK       0x00000020u
#define LB_STATUS_LOCK_SHIFT         6u
#define LB_STATUS_LOCK_MASK          0x00000040u
#define LB_STATUS_MISSED_TICK_SHIFT  7u
#define LB_STATUS_MISSED_TICK_MASK   0x00000080u
#define LB_STATUS_POST_PENDING_SHIFT 8u
#define LB_STATUS_POST_PENDING_MASK  0x00000100u
#define LB_STATUS_SOURCE_SHIFT       9u
#define LB_STATUS_SOURCE_MASK        0x00000600u
#define LB_STATUS_ERR_SHIFT          12u
#define LB_STATUS_ERR_MASK           0x0000F000u
#define LB_STATUS_FAIL_MAP_SHIFT     16u
#define LB_STATUS_FAIL_MAP_MASK      0x00FF0000u
#define LB_STATUS_W1C_MASK           (LB_STATUS_DONE_MASK | LB_STATUS_MISSED_TICK_MASK)

/* STATUS.SOURCE values */
#define LB_SRC_POST  0u
#define LB_SRC_JTAG  1u
#define LB_SRC_APB   2u
#define LB_SRC_TIMER 3u

/* STATUS.ERR values, the lowest failing check is reported */
#define LB_ERR_NONE        0u
#define LB_ERR_SHIFT_DIV   1u
#define LB_ERR_SHIFT_LEN   2u
#define LB_ERR_SHORT_SHIFT 3u
#define LB_ERR_COUNT       4u
#define LB_ERR_SCHEDULE    5u
#define LB_ERR_FIELD       6u
#define LB_ERR_WINDOW      7u
#define LB_ERR_ODD_WINDOW  8u
#define LB_ERR_ZERO_SEED   9u
#define LB_ERR_UNMASKED_X  10u
#define LB_ERR_MODE        11u

/* ID */
#define LB_ID               0x008u
#define LB_ID_MFG_SHIFT     0u
#define LB_ID_MFG_MASK      0x00000001u
#define LB_ID_VERSION_SHIFT 8u
#define LB_ID_VERSION_MASK  0x0000FF00u
#define LB_ID_MAGIC_SHIFT   16u
#define LB_ID_MAGIC_MASK    0xFFFF0000u
#define LB_ID_MAGIC_VALUE   0x4C42u
#define LB_ID_VERSION_VALUE 0x01u

/* SHIFT */
#define LB_SHIFT           0x010u
#define LB_SHIFT_LEN_SHIFT 0u
#define LB_SHIFT_LEN_MASK  0x000001FFu
#define LB_SHIFT_DIV_SHIFT 16u
#define LB_SHIFT_DIV_MASK  0x001F0000u

/* WINDOW, the pulse counts are stored minus one */
#define LB_WINDOW                   0x014u
#define LB_WINDOW_LENGTH_SHIFT      0u
#define LB_WINDOW_LENGTH_MASK       0x000000FFu
#define LB_WINDOW_CORE_PULSES_SHIFT 8u
#define LB_WINDOW_CORE_PULSES_MASK  0x00000300u
#define LB_WINDOW_HALF_PULSES_SHIFT 10u
#define LB_WINDOW_HALF_PULSES_MASK  0x00000C00u
#define LB_WINDOW_STAGGER_SHIFT     12u
#define LB_WINDOW_STAGGER_MASK      0x0000F000u
#define LB_WINDOW_SE_LEAD_SHIFT     16u
#define LB_WINDOW_SE_LEAD_MASK      0x000F0000u
#define LB_WINDOW_SE_TRAIL_SHIFT    20u
#define LB_WINDOW_SE_TRAIL_MASK     0x00F00000u
#define LB_WINDOW_SE_SETTLE_SHIFT   24u
#define LB_WINDOW_SE_SETTLE_MASK    0x0F000000u
#define LB_WINDOW_SO_RELEASE_SHIFT  28u
#define LB_WINDOW_SO_RELEASE_MASK   0xF0000000u

/* COUNT */
#define LB_COUNT                 0x018u
#define LB_COUNT_PATTERNS_SHIFT  0u
#define LB_COUNT_PATTERNS_MASK   0x0000FFFFu
#define LB_COUNT_INTERVALS_SHIFT 16u
#define LB_COUNT_INTERVALS_MASK  0x000F0000u

/* HOLD */
#define LB_HOLD               0x01Cu
#define LB_HOLD_DENSITY_SHIFT 0u
#define LB_HOLD_DENSITY_MASK  0x0000000Fu

/* HOLD_EN, bit c for chain c */
#define LB_HOLD_EN 0x020u

/* Weight schedule */
#define LB_SCHED01            0x024u
#define LB_SCHED01_RUN0_SHIFT 0u
#define LB_SCHED01_RUN0_MASK  0x0000FFFFu
#define LB_SCHED01_RUN1_SHIFT 16u
#define LB_SCHED01_RUN1_MASK  0xFFFF0000u
#define LB_SCHED23            0x028u
#define LB_SCHED23_RUN2_SHIFT 0u
#define LB_SCHED23_RUN2_MASK  0x0000FFFFu
#define LB_SCHED23_RUN3_SHIFT 16u
#define LB_SCHED23_RUN3_MASK  0xFFFF0000u

/* EXIT */
#define LB_EXIT                0x02Cu
#define LB_EXIT_RERESET_SHIFT  0u
#define LB_EXIT_RERESET_MASK   0x000000FFu
#define LB_EXIT_ISO_HOLD_SHIFT 8u
#define LB_EXIT_ISO_HOLD_MASK  0x0000FF00u

/* Power window and timer */
#define LB_GNT_TIMEOUT                0x030u
#define LB_GNT_TIMEOUT_CYCLES_SHIFT   0u
#define LB_GNT_TIMEOUT_CYCLES_MASK    0x00FFFFFFu
#define LB_RETRY_DELAY                0x034u
#define LB_RETRY_DELAY_CYCLES_SHIFT   0u
#define LB_RETRY_DELAY_CYCLES_MASK    0x00FFFFFFu
#define LB_TIMER_PRESCALE             0x038u
#define LB_TIMER_PRESCALE_VALUE_SHIFT 0u
#define LB_TIMER_PRESCALE_VALUE_MASK  0x0000FFFFu
#define LB_TIMER_PERIOD               0x03Cu

/* Per-interval tables, k = 0..7 */
#define LB_SEED_LO(k)            (0x100u + 8u * (uint32_t)(k))
#define LB_SEED_HI(k)            (0x104u + 8u * (uint32_t)(k))
#define LB_HOLD_SEED(k)          (0x140u + 4u * (uint32_t)(k))
#define LB_HOLD_SEED_VALUE_SHIFT 0u
#define LB_HOLD_SEED_VALUE_MASK  0x0000FFFFu
#define LB_XMASK(k)              (0x160u + 4u * (uint32_t)(k))
#define LB_GOLDEN_LO(k)          (0x200u + 8u * (uint32_t)(k))
#define LB_GOLDEN_HI(k)          (0x204u + 8u * (uint32_t)(k))

/* Weight planes, bit b of the code of every chain in set s (s = 0..3, b = 0..2) */
#define LB_WPLANE(s, b) (0x180u + 16u * (uint32_t)(s) + 4u * (uint32_t)(b))

/* Weight codes */
#define LB_WEIGHT_1_8 0u
#define LB_WEIGHT_1_4 1u
#define LB_WEIGHT_1_2 2u
#define LB_WEIGHT_3_4 3u
#define LB_WEIGHT_7_8 4u

/* Manufacturing build only; unmapped in the field build */
#define LB_MODE                  0x040u
#define LB_MODE_COMPRESSED_SHIFT 0u
#define LB_MODE_COMPRESSED_MASK  0x00000001u
#define LB_COMP_MASK             0x044u
#define LB_SIG_LO(k)             (0x300u + 8u * (uint32_t)(k))
#define LB_SIG_HI(k)             (0x304u + 8u * (uint32_t)(k))

#endif /* LB_REGS_H */
