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

/* Constants, generated by scripts/gen_const.py (make const), do not edit */
/* Polynomials without their leading term, bit i is the coefficient of x^i */
#define LB_PRPG_POLY 0x000000000000001Bull
#define LB_MISR_POLY 0x0800001041000285ull
#define LB_HOLD_POLY 0x002Du
#define LB_RING_POLY 0x240C0801u

/* PRPG phase shifter, each output the XOR of three state bits, 3c..3c+2 feed chain c */
static const uint8_t LB_PRPG_TAPS[96][3] = {
    {4u, 11u, 26u},
    {11u, 32u, 38u},
    {10u, 27u, 63u},
    {2u, 15u, 25u},
    {10u, 32u, 40u},
    {2u, 40u, 63u},
    {2u, 11u, 39u},
    {38u, 53u, 58u},
    {13u, 15u, 49u},
    {10u, 11u, 30u},
    {7u, 20u, 29u},
    {8u, 26u, 47u},
    {14u, 27u, 56u},
    {22u, 38u, 51u},
    {15u, 38u, 62u},
    {22u, 40u, 55u},
    {33u, 37u, 59u},
    {0u, 11u, 12u},
    {14u, 29u, 62u},
    {12u, 27u, 29u},
    {11u, 54u, 59u},
    {19u, 39u, 61u},
    {9u, 30u, 60u},
    {15u, 19u, 33u},
    {16u, 42u, 44u},
    {18u, 40u, 56u},
    {16u, 28u, 39u},
    {16u, 25u, 46u},
    {23u, 26u, 32u},
    {19u, 53u, 56u},
    {20u, 38u, 60u},
    {5u, 26u, 62u},
    {44u, 58u, 60u},
    {28u, 36u, 51u},
    {7u, 38u, 48u},
    {34u, 47u, 63u},
    {13u, 30u, 56u},
    {9u, 21u, 43u},
    {40u, 58u, 62u},
    {1u, 8u, 35u},
    {13u, 33u, 54u},
    {19u, 54u, 55u},
    {2u, 20u, 23u},
    {8u, 50u, 63u},
    {1u, 20u, 55u},
    {4u, 20u, 44u},
    {23u, 44u, 46u},
    {14u, 34u, 43u},
    {15u, 33u, 59u},
    {35u, 46u, 62u},
    {3u, 33u, 59u},
    {3u, 45u, 50u},
    {9u, 27u, 46u},
    {12u, 15u, 35u},
    {13u, 18u, 59u},
    {5u, 39u, 45u},
    {7u, 40u, 53u},
    {24u, 25u, 29u},
    {6u, 34u, 42u},
    {1u, 5u, 56u},
    {10u, 24u, 32u},
    {22u, 26u, 34u},
    {19u, 23u, 27u},
    {8u, 14u, 61u},
    {28u, 33u, 61u},
    {29u, 55u, 56u},
    {18u, 50u, 57u},
    {27u, 45u, 63u},
    {11u, 25u, 40u},
    {4u, 11u, 55u},
    {12u, 49u, 51u},
    {6u, 21u, 33u},
    {15u, 18u, 34u},
    {13u, 40u, 57u},
    {5u, 30u, 36u},
    {46u, 49u, 63u},
    {2u, 15u, 31u},
    {8u, 36u, 42u},
    {4u, 36u, 60u},
    {18u, 26u, 29u},
    {32u, 34u, 59u},
    {4u, 7u, 54u},
    {23u, 27u, 32u},
    {10u, 25u, 32u},
    {10u, 36u, 55u},
    {23u, 34u, 37u},
    {15u, 20u, 59u},
    {10u, 19u, 22u},
    {9u, 62u, 63u},
    {1u, 10u, 42u},
    {4u, 10u, 30u},
    {9u, 17u, 24u},
    {4u, 23u, 49u},
    {2u, 28u, 37u},
    {4u, 8u, 15u},
    {1u, 36u, 56u}
};

/* Hold phase shifter, outputs 4c..4c+3 feed chain c */
static const uint8_t LB_HOLD_TAPS[128][3] = {
    {3u, 12u, 15u},
    {0u, 4u, 7u},
    {2u, 7u, 9u},
    {1u, 7u, 15u},
    {3u, 5u, 6u},
    {2u, 6u, 8u},
    {1u, 2u, 14u},
    {1u, 3u, 4u},
    {2u, 3u, 10u},
    {1u, 3u, 5u},
    {0u, 2u, 9u},
    {1u, 3u, 12u},
    {0u, 3u, 13u},
    {1u, 4u, 9u},
    {9u, 11u, 14u},
    {9u, 11u, 12u},
    {0u, 6u, 9u},
    {2u, 4u, 10u},
    {8u, 11u, 12u},
    {2u, 12u, 13u},
    {4u, 9u, 14u},
    {4u, 9u, 15u},
    {4u, 5u, 15u},
    {1u, 14u, 15u},
    {4u, 5u, 6u},
    {3u, 4u, 11u},
    {7u, 8u, 12u},
    {6u, 8u, 13u},
    {0u, 2u, 3u},
    {3u, 12u, 13u},
    {2u, 8u, 15u},
    {6u, 7u, 15u},
    {3u, 5u, 10u},
    {0u, 7u, 14u},
    {1u, 5u, 13u},
    {0u, 4u, 10u},
    {4u, 13u, 15u},
    {0u, 12u, 14u},
    {8u, 10u, 11u},
    {0u, 4u, 13u},
    {5u, 7u, 9u},
    {10u, 11u, 15u},
    {2u, 6u, 15u},
    {2u, 6u, 9u},
    {4u, 5u, 8u},
    {12u, 13u, 14u},
    {2u, 7u, 15u},
    {1u, 5u, 6u},
    {0u, 11u, 14u},
    {0u, 1u, 6u},
    {3u, 8u, 9u},
    {0u, 6u, 13u},
    {10u, 12u, 13u},
    {1u, 6u, 8u},
    {6u, 10u, 13u},
    {11u, 14u, 15u},
    {6u, 11u, 15u},
    {1u, 8u, 12u},
    {6u, 12u, 14u},
    {2u, 5u, 11u},
    {6u, 10u, 12u},
    {4u, 10u, 14u},
    {4u, 5u, 12u},
    {0u, 8u, 11u},
    {6u, 8u, 15u},
    {7u, 9u, 15u},
    {0u, 4u, 11u},
    {3u, 12u, 14u},
    {0u, 3u, 6u},
    {0u, 11u, 15u},
    {4u, 11u, 14u},
    {8u, 10u, 14u},
    {3u, 9u, 11u},
    {7u, 12u, 15u},
    {5u, 8u, 15u},
    {3u, 9u, 15u},
    {2u, 4u, 6u},
    {0u, 4u, 6u},
    {0u, 6u, 12u},
    {1u, 2u, 12u},
    {0u, 5u, 8u},
    {4u, 6u, 12u},
    {3u, 5u, 15u},
    {1u, 6u, 12u},
    {0u, 7u, 13u},
    {9u, 14u, 15u},
    {3u, 9u, 10u},
    {4u, 6u, 9u},
    {8u, 13u, 14u},
    {0u, 3u, 12u},
    {4u, 6u, 7u},
    {3u, 6u, 15u},
    {6u, 7u, 12u},
    {8u, 9u, 12u},
    {11u, 12u, 13u},
    {3u, 11u, 13u},
    {0u, 1u, 12u},
    {4u, 11u, 15u},
    {0u, 3u, 8u},
    {0u, 5u, 15u},
    {0u, 2u, 10u},
    {1u, 3u, 9u},
    {3u, 9u, 14u},
    {1u, 10u, 11u},
    {0u, 3u, 9u},
    {3u, 5u, 13u},
    {0u, 11u, 13u},
    {1u, 5u, 7u},
    {4u, 13u, 14u},
    {5u, 6u, 7u},
    {7u, 11u, 14u},
    {7u, 9u, 14u},
    {7u, 12u, 14u},
    {2u, 9u, 11u},
    {0u, 10u, 12u},
    {8u, 14u, 15u},
    {3u, 6u, 10u},
    {10u, 13u, 15u},
    {0u, 4u, 5u},
    {2u, 4u, 8u},
    {3u, 4u, 14u},
    {0u, 1u, 11u},
    {2u, 6u, 12u},
    {1u, 6u, 7u},
    {3u, 9u, 13u},
    {12u, 14u, 15u},
    {2u, 7u, 12u},
    {4u, 7u, 9u}
};

/* Decompressor phase shifter, output c feeds chain c */
static const uint8_t LB_DECOMP_TAPS[32][3] = {
    {1u, 18u, 25u},
    {0u, 7u, 23u},
    {9u, 18u, 24u},
    {0u, 5u, 7u},
    {5u, 10u, 28u},
    {4u, 9u, 20u},
    {7u, 11u, 14u},
    {23u, 26u, 30u},
    {4u, 10u, 16u},
    {3u, 9u, 17u},
    {3u, 5u, 25u},
    {1u, 4u, 9u},
    {2u, 11u, 17u},
    {16u, 24u, 25u},
    {7u, 29u, 30u},
    {3u, 12u, 28u},
    {4u, 14u, 16u},
    {3u, 13u, 21u},
    {9u, 14u, 30u},
    {14u, 15u, 28u},
    {6u, 16u, 17u},
    {4u, 19u, 21u},
    {14u, 27u, 31u},
    {7u, 9u, 31u},
    {12u, 25u, 29u},
    {0u, 1u, 27u},
    {3u, 4u, 26u},
    {14u, 19u, 21u},
    {3u, 17u, 26u},
    {3u, 4u, 8u},
    {5u, 8u, 11u},
    {0u, 24u, 29u}
};
/* End of generated constants */

#endif /* LB_REGS_H */
