/* Lindsborg lockstep comparator register map, offsets relative to the block base */
#ifndef LB_LOCKSTEP_REGS_H
#define LB_LOCKSTEP_REGS_H

#include <stdint.h>

#define LB_LOCKSTEP_FIELD_GET(reg, field) (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)
#define LB_LOCKSTEP_FIELD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Limits */
#define LB_LOCKSTEP_MAX_DELAY       4u
#define LB_LOCKSTEP_MAX_QUEUE_DEPTH 16u
#define LB_LOCKSTEP_MAX_GROUPS      32u
#define LB_LOCKSTEP_MAX_WIDTH       255u
#define LB_LOCKSTEP_COUNT_MAX       65535u

/* STATUS, bits 3:0 are write-one-to-clear and bits 11:8 read-only. A write of
   1 to MISMATCH also clears SYNDROME and COUNT. */
#define LB_LOCKSTEP_STATUS                      0x000u
#define LB_LOCKSTEP_STATUS_MISMATCH_SHIFT       0u
#define LB_LOCKSTEP_STATUS_MISMATCH_MASK        0x00000001u
#define LB_LOCKSTEP_STATUS_QUEUE_ERROR_SHIFT    1u
#define LB_LOCKSTEP_STATUS_QUEUE_ERROR_MASK     0x00000002u
#define LB_LOCKSTEP_STATUS_SELFTEST_FAIL_SHIFT  2u
#define LB_LOCKSTEP_STATUS_SELFTEST_FAIL_MASK   0x00000004u
#define LB_LOCKSTEP_STATUS_PROTOCOL_ERROR_SHIFT 3u
#define LB_LOCKSTEP_STATUS_PROTOCOL_ERROR_MASK  0x00000008u
#define LB_LOCKSTEP_STATUS_CONTAINED_SHIFT      8u
#define LB_LOCKSTEP_STATUS_CONTAINED_MASK       0x00000100u
#define LB_LOCKSTEP_STATUS_RUNNING_SHIFT        9u
#define LB_LOCKSTEP_STATUS_RUNNING_MASK         0x00000200u
#define LB_LOCKSTEP_STATUS_SELFTEST_SHIFT       10u
#define LB_LOCKSTEP_STATUS_SELFTEST_MASK        0x00000400u
#define LB_LOCKSTEP_STATUS_ERR_SHIFT            11u
#define LB_LOCKSTEP_STATUS_ERR_MASK             0x00000800u
#define LB_LOCKSTEP_STATUS_W1C_MASK                                            \
  (LB_LOCKSTEP_STATUS_MISMATCH_MASK | LB_LOCKSTEP_STATUS_QUEUE_ERROR_MASK |    \
   LB_LOCKSTEP_STATUS_SELFTEST_FAIL_MASK | LB_LOCKSTEP_STATUS_PROTOCOL_ERROR_MASK)

/* SYNDROME, bit g is group g of the first mismatch, groups of GROUP_BITS bits */
#define LB_LOCKSTEP_SYNDROME           0x004u
#define LB_LOCKSTEP_SYNDROME_GROUP(g)  (1u << (uint32_t)(g))

/* COUNT, armed cycles with a flag set, stopping at LB_LOCKSTEP_COUNT_MAX */
#define LB_LOCKSTEP_COUNT             0x008u
#define LB_LOCKSTEP_COUNT_VALUE_SHIFT 0u
#define LB_LOCKSTEP_COUNT_VALUE_MASK  0x0000FFFFu

/* SELFTEST, FAIL_BIT is W for the last check, the one without a flip */
#define LB_LOCKSTEP_SELFTEST                0x00Cu
#define LB_LOCKSTEP_SELFTEST_DONE_SHIFT     0u
#define LB_LOCKSTEP_SELFTEST_DONE_MASK      0x00000001u
#define LB_LOCKSTEP_SELFTEST_PASS_SHIFT     1u
#define LB_LOCKSTEP_SELFTEST_PASS_MASK      0x00000002u
#define LB_LOCKSTEP_SELFTEST_FAIL_BIT_SHIFT 8u
#define LB_LOCKSTEP_SELFTEST_FAIL_BIT_MASK  0x0000FF00u

/* INJECT, write-only. Taken only while RUNNING and not CONTAINED and for a
   bit below W, otherwise refused with PSLVERR. */
#define LB_LOCKSTEP_INJECT           0x010u
#define LB_LOCKSTEP_INJECT_BIT_SHIFT 0u
#define LB_LOCKSTEP_INJECT_BIT_MASK  0x000000FFu

/* CONFIG, read-only */
#define LB_LOCKSTEP_CONFIG                       0x014u
#define LB_LOCKSTEP_CONFIG_DELAY_SHIFT           0u
#define LB_LOCKSTEP_CONFIG_DELAY_MASK            0x00000007u
#define LB_LOCKSTEP_CONFIG_QUEUE_DEPTH_SHIFT     8u
#define LB_LOCKSTEP_CONFIG_QUEUE_DEPTH_MASK      0x00001F00u
#define LB_LOCKSTEP_CONFIG_GROUP_BITS_SHIFT      16u
#define LB_LOCKSTEP_CONFIG_GROUP_BITS_MASK       0x003F0000u
#define LB_LOCKSTEP_CONFIG_MAX_OUTSTANDING_SHIFT 24u
#define LB_LOCKSTEP_CONFIG_MAX_OUTSTANDING_MASK  0xFF000000u

/* SIZE, read-only: W compare bits in G groups */
#define LB_LOCKSTEP_SIZE              0x018u
#define LB_LOCKSTEP_SIZE_WIDTH_SHIFT  0u
#define LB_LOCKSTEP_SIZE_WIDTH_MASK   0x000000FFu
#define LB_LOCKSTEP_SIZE_GROUPS_SHIFT 8u
#define LB_LOCKSTEP_SIZE_GROUPS_MASK  0x00003F00u

/* Group of compare bit b, for example bit 70 (side-band level 0 of the
   reference integration) is in group 4 with 16-bit groups */
#define LB_LOCKSTEP_GROUP_OF(b, group_bits) ((uint32_t)(b) / (uint32_t)(group_bits))

#endif /* LB_LOCKSTEP_REGS_H */
