/* Lindsborg memory BIST register map, offsets relative to the block base */
#ifndef LB_MBIST_REGS_H
#define LB_MBIST_REGS_H

#include <stdint.h>

#define LB_MBIST_FIELD_GET(reg, field) (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)
#define LB_MBIST_FIELD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Sizes */
#define LB_MBIST_MAX_MEMS        8u
#define LB_MBIST_MAX_ELEMENTS    16u
#define LB_MBIST_MAX_OPS         6u
#define LB_MBIST_MAX_SPARE_ROWS  4u
#define LB_MBIST_MAX_SPARE_IOS   4u
#define LB_MBIST_NUM_BACKGROUNDS 4u
#define LB_MBIST_LOG_DEPTH       8u

/* CTRL, START and ABORT read as zero */
#define LB_MBIST_CTRL              0x000u
#define LB_MBIST_CTRL_START_SHIFT  0u
#define LB_MBIST_CTRL_START_MASK   0x00000001u
#define LB_MBIST_CTRL_ABORT_SHIFT  1u
#define LB_MBIST_CTRL_ABORT_MASK   0x00000002u
#define LB_MBIST_CTRL_IRQ_EN_SHIFT 8u
#define LB_MBIST_CTRL_IRQ_EN_MASK  0x00000100u

/* STATUS, DONE and PIN_REFUSED are write-one-to-clear */
#define LB_MBIST_STATUS                   0x004u
#define LB_MBIST_STATUS_BUSY_SHIFT        0u
#define LB_MBIST_STATUS_BUSY_MASK         0x00000001u
#define LB_MBIST_STATUS_DONE_SHIFT        1u
#define LB_MBIST_STATUS_DONE_MASK         0x00000002u
#define LB_MBIST_STATUS_PASS_SHIFT        2u
#define LB_MBIST_STATUS_PASS_MASK         0x00000004u
#define LB_MBIST_STATUS_FAIL_SHIFT        3u
#define LB_MBIST_STATUS_FAIL_MASK         0x00000008u
#define LB_MBIST_STATUS_ABORTED_SHIFT     4u
#define LB_MBIST_STATUS_ABORTED_MASK      0x00000010u
#define LB_MBIST_STATUS_PIN_REFUSED_SHIFT 5u
#define LB_MBIST_STATUS_PIN_REFUSED_MASK  0x00000020u
#define LB_MBIST_STATUS_ERR_SHIFT         8u
#define LB_MBIST_STATUS_ERR_MASK          0x00000F00u
#define LB_MBIST_STATUS_W1C_MASK          (LB_MBIST_STATUS_DONE_MASK | LB_MBIST_STATUS_PIN_REFUSED_MASK)

/* STATUS.ERR values, the lowest failing check is reported */
#define LB_MBIST_ERR_NONE       0u
#define LB_MBIST_ERR_ELEMENTS   1u
#define LB_MBIST_ERR_NO_OP      2u
#define LB_MBIST_ERR_OP_COUNT   3u
#define LB_MBIST_ERR_ORDER      4u
#define LB_MBIST_ERR_PAUSE      5u
#define LB_MBIST_ERR_BACKGROUND 6u
#define LB_MBIST_ERR_MEMORY     7u

/* RESULT, two bits per memory m */
#define LB_MBIST_RESULT              0x008u
#define LB_MBIST_RESULT_SHIFT(m)     (2u * (uint32_t)(m))
#define LB_MBIST_RESULT_MASK(m)      (0x3u << LB_MBIST_RESULT_SHIFT(m))
#define LB_MBIST_RESULT_GET(reg, m)  (((uint32_t)(reg) >> LB_MBIST_RESULT_SHIFT(m)) & 0x3u)
#define LB_MBIST_RESULT_NONE         0u
#define LB_MBIST_RESULT_PASS         1u
#define LB_MBIST_RESULT_REPAIRED     2u
#define LB_MBIST_RESULT_UNREPAIRABLE 3u

/* SPARE_FAIL, one bit per spare row k of memory m */
#define LB_MBIST_SPARE_FAIL           0x00Cu
#define LB_MBIST_SPARE_FAIL_BIT(m, k) (1u << (4u * (uint32_t)(m) + (uint32_t)(k)))

/* FAIL_MAP, one bit per memory m and pass */
#define LB_MBIST_FAIL_MAP           0x010u
#define LB_MBIST_FAIL_MAP_SPARE(m)  (1u << (uint32_t)(m))
#define LB_MBIST_FAIL_MAP_RAW(m)    (1u << (8u + (uint32_t)(m)))
#define LB_MBIST_FAIL_MAP_VERIFY(m) (1u << (16u + (uint32_t)(m)))

/* CONFIG, read-only */
#define LB_MBIST_CONFIG                   0x014u
#define LB_MBIST_CONFIG_NUM_MEMS_SHIFT    0u
#define LB_MBIST_CONFIG_NUM_MEMS_MASK     0x0000000Fu
#define LB_MBIST_CONFIG_POST_ENABLE_SHIFT 4u
#define LB_MBIST_CONFIG_POST_ENABLE_MASK  0x00000010u
#define LB_MBIST_CONFIG_WIDTH_SHIFT       8u
#define LB_MBIST_CONFIG_WIDTH_MASK        0x00007F00u

/* PROG */
#define LB_MBIST_PROG                   0x020u
#define LB_MBIST_PROG_ELEMENTS_SHIFT    0u
#define LB_MBIST_PROG_ELEMENTS_MASK     0x0000001Fu
#define LB_MBIST_PROG_BACKGROUNDS_SHIFT 8u
#define LB_MBIST_PROG_BACKGROUNDS_MASK  0x00000F00u
#define LB_MBIST_PROG_ROW_FAST_SHIFT    12u
#define LB_MBIST_PROG_ROW_FAST_MASK     0x00001000u
#define LB_MBIST_PROG_MEMORIES_SHIFT    16u
#define LB_MBIST_PROG_MEMORIES_MASK     0x00FF0000u

/* Background indices, bit i of PROG.BACKGROUNDS selects background i */
#define LB_MBIST_BG_SOLID      0u
#define LB_MBIST_BG_CHECKER    1u
#define LB_MBIST_BG_ROW_STRIPE 2u
#define LB_MBIST_BG_COL_STRIPE 3u

/* ELEMENT[e], e = 0..15, a March element or a pause */
#define LB_MBIST_ELEMENT(e)           (0x040u + 4u * (uint32_t)(e))
#define LB_MBIST_ELEMENT_ORDER_SHIFT  0u
#define LB_MBIST_ELEMENT_ORDER_MASK   0x00000003u
#define LB_MBIST_ELEMENT_COUNT_SHIFT  2u
#define LB_MBIST_ELEMENT_COUNT_MASK   0x0000001Cu
#define LB_MBIST_ELEMENT_OPS_SHIFT    5u
#define LB_MBIST_ELEMENT_OPS_MASK     0x0001FFE0u
#define LB_MBIST_ELEMENT_CYCLES_SHIFT 0u
#define LB_MBIST_ELEMENT_CYCLES_MASK  0x00FFFFFFu
#define LB_MBIST_ELEMENT_PAUSE_SHIFT  31u
#define LB_MBIST_ELEMENT_PAUSE_MASK   0x80000000u

#define LB_MBIST_ORDER_UP     0u
#define LB_MBIST_ORDER_DOWN   1u
#define LB_MBIST_ORDER_EITHER 2u

/* Operation codes, bit 0 write and bit 1 inverted background */
#define LB_MBIST_OP_R0 0u
#define LB_MBIST_OP_W0 1u
#define LB_MBIST_OP_R1 2u
#define LB_MBIST_OP_W1 3u

/* Element words, for example up (r0, w1) is
   LB_MBIST_MARCH(LB_MBIST_ORDER_UP, 2u, LB_MBIST_OP(0, LB_MBIST_OP_R0) | LB_MBIST_OP(1, LB_MBIST_OP_W1))
   and reads back as 0x00000188 */
#define LB_MBIST_OP(k, op) ((uint32_t)(op) << (LB_MBIST_ELEMENT_OPS_SHIFT + 2u * (uint32_t)(k)))
#define LB_MBIST_MARCH(order, count, ops)                \
  (LB_MBIST_FIELD_SET(LB_MBIST_ELEMENT_ORDER, (order)) | \
   LB_MBIST_FIELD_SET(LB_MBIST_ELEMENT_COUNT, (count)) | \
   ((uint32_t)(ops) & LB_MBIST_ELEMENT_OPS_MASK))
#define LB_MBIST_PAUSE(cycles) \
  (LB_MBIST_ELEMENT_PAUSE_MASK | LB_MBIST_FIELD_SET(LB_MBIST_ELEMENT_CYCLES, (cycles)))

/* Fail log, entry LOG_SEL shown by LOG_TAG, LOG_ADDR and LOG_FAIL */
#define LB_MBIST_LOG_COUNT                0x080u
#define LB_MBIST_LOG_COUNT_ENTRIES_SHIFT  0u
#define LB_MBIST_LOG_COUNT_ENTRIES_MASK   0x0000000Fu
#define LB_MBIST_LOG_COUNT_OVERFLOW_SHIFT 16u
#define LB_MBIST_LOG_COUNT_OVERFLOW_MASK  0xFFFF0000u
#define LB_MBIST_LOG_SEL                  0x084u
#define LB_MBIST_LOG_SEL_ENTRY_SHIFT      0u
#define LB_MBIST_LOG_SEL_ENTRY_MASK       0x00000007u
#define LB_MBIST_LOG_TAG                  0x088u
#define LB_MBIST_LOG_TAG_MEM_SHIFT        0u
#define LB_MBIST_LOG_TAG_MEM_MASK         0x00000007u
#define LB_MBIST_LOG_TAG_PASS_SHIFT       4u
#define LB_MBIST_LOG_TAG_PASS_MASK        0x00000030u
#define LB_MBIST_LOG_TAG_BG_SHIFT         8u
#define LB_MBIST_LOG_TAG_BG_MASK          0x00000300u
#define LB_MBIST_LOG_TAG_ELEMENT_SHIFT    12u
#define LB_MBIST_LOG_TAG_ELEMENT_MASK     0x0000F000u
#define LB_MBIST_LOG_TAG_OP_SHIFT         16u
#define LB_MBIST_LOG_TAG_OP_MASK          0x00070000u
#define LB_MBIST_LOG_ADDR                 0x08Cu
#define LB_MBIST_LOG_ADDR_VALUE_SHIFT     0u
#define LB_MBIST_LOG_ADDR_VALUE_MASK      0x0000FFFFu
#define LB_MBIST_LOG_FAIL(i)              (0x090u + 4u * (uint32_t)(i))
#define LB_MBIST_LOG_FAIL_WORDS           3u

/* LOG_TAG.PASS values */
#define LB_MBIST_PASS_SPARE  0u
#define LB_MBIST_PASS_RAW    1u
#define LB_MBIST_PASS_VERIFY 2u

/* Repair records. Reads show the record held by the collar of memory REC_SEL,
   writes go to the staging record, and REC_COMMIT sends it. */
#define LB_MBIST_REC_SEL                  0x0A0u
#define LB_MBIST_REC_SEL_MEM_SHIFT        0u
#define LB_MBIST_REC_SEL_MEM_MASK         0x00000007u
#define LB_MBIST_REC_VALID                0x0A4u
#define LB_MBIST_REC_VALID_ROW_SHIFT      0u
#define LB_MBIST_REC_VALID_ROW_MASK       0x0000000Fu
#define LB_MBIST_REC_VALID_IO_SHIFT       8u
#define LB_MBIST_REC_VALID_IO_MASK        0x00000F00u
#define LB_MBIST_REC_ROW01                0x0A8u
#define LB_MBIST_REC_ROW23                0x0ACu
#define LB_MBIST_REC_ROW_LO_SHIFT         0u
#define LB_MBIST_REC_ROW_LO_MASK          0x0000FFFFu
#define LB_MBIST_REC_ROW_HI_SHIFT         16u
#define LB_MBIST_REC_ROW_HI_MASK          0xFFFF0000u
#define LB_MBIST_REC_IO                   0x0B0u
#define LB_MBIST_REC_IO_SHIFT(k)          (8u * (uint32_t)(k))
#define LB_MBIST_REC_IO_MASK(k)           (0x7Fu << LB_MBIST_REC_IO_SHIFT(k))
#define LB_MBIST_REC_COMMIT               0x0B4u
#define LB_MBIST_REC_COMMIT_GO_SHIFT      0u
#define LB_MBIST_REC_COMMIT_GO_MASK       0x00000001u

#endif /* LB_MBIST_REGS_H */
