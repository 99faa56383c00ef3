#ifndef MXL_REGS_H
#define MXL_REGS_H

#include <stdint.h>

#define MXL_FIELD(value, name) (((uint32_t)(value) >> name##_SHIFT) & name##_MASK)
#define MXL_PUT(value, name) (((uint32_t)(value) & name##_MASK) << name##_SHIFT)

/* IDENTIFICATION AND CONFIGURATION */
#define MXL_ID                     0x000u
#define MXL_ID_VALUE               0x4D584C43u /* "MXLC" */

#define MXL_VERSION                0x004u
#define MXL_VERSION_MINOR_SHIFT    0u
#define MXL_VERSION_MINOR_MASK     0xFFu
#define MXL_VERSION_MAJOR_SHIFT    8u
#define MXL_VERSION_MAJOR_MASK     0xFFu

#define MXL_CFG_PORTS                    0x008u
#define MXL_CFG_PORTS_NUM_PORTS_SHIFT    0u
#define MXL_CFG_PORTS_NUM_PORTS_MASK     0xFFu
#define MXL_CFG_PORTS_NUM_MEM_PORTS_SHIFT 8u
#define MXL_CFG_PORTS_NUM_MEM_PORTS_MASK 0xFFu
#define MXL_CFG_PORTS_NUM_SLICES_SHIFT   16u
#define MXL_CFG_PORTS_NUM_SLICES_MASK    0xFFu
#define MXL_CFG_PORTS_NUM_PARTS_SHIFT    24u
#define MXL_CFG_PORTS_NUM_PARTS_MASK     0xFFu

#define MXL_CFG_SLICE                    0x00Cu
#define MXL_CFG_SLICE_NUM_SETS_SHIFT     0u
#define MXL_CFG_SLICE_NUM_SETS_MASK      0xFFFFu
#define MXL_CFG_SLICE_NUM_WAYS_SHIFT     16u
#define MXL_CFG_SLICE_NUM_WAYS_MASK      0xFFu
#define MXL_CFG_SLICE_LINE_BYTES_SHIFT   24u
#define MXL_CFG_SLICE_LINE_BYTES_MASK    0xFFu

#define MXL_CFG_TABLES                   0x010u
#define MXL_CFG_TABLES_NUM_MSHRS_SHIFT   0u
#define MXL_CFG_TABLES_NUM_MSHRS_MASK    0xFFu
#define MXL_CFG_TABLES_NUM_WBB_SHIFT     8u
#define MXL_CFG_TABLES_NUM_WBB_MASK      0xFFu
#define MXL_CFG_TABLES_NUM_WPT_SHIFT     16u
#define MXL_CFG_TABLES_NUM_WPT_MASK      0xFFu
#define MXL_CFG_TABLES_NUM_POISON_SHIFT  24u
#define MXL_CFG_TABLES_NUM_POISON_MASK   0xFFu

#define MXL_CFG_INGRESS                   0x014u
#define MXL_CFG_INGRESS_NUM_IDS_SHIFT     0u
#define MXL_CFG_INGRESS_NUM_IDS_MASK      0xFFu
#define MXL_CFG_INGRESS_MAX_TXNS_SHIFT    8u
#define MXL_CFG_INGRESS_MAX_TXNS_MASK     0xFFu
#define MXL_CFG_INGRESS_ROB_LINES_SHIFT   16u
#define MXL_CFG_INGRESS_ROB_LINES_MASK    0xFFu
#define MXL_CFG_INGRESS_NUM_STREAMS_SHIFT 24u
#define MXL_CFG_INGRESS_NUM_STREAMS_MASK  0xFFu

#define MXL_CFG_MISC                      0x018u
#define MXL_CFG_MISC_NUM_EXCL_SHIFT       0u
#define MXL_CFG_MISC_NUM_EXCL_MASK        0xFFu
#define MXL_CFG_MISC_PWR_GROUP_WAYS_SHIFT 8u
#define MXL_CFG_MISC_PWR_GROUP_WAYS_MASK  0xFFu
#define MXL_CFG_MISC_ADDR_WIDTH_SHIFT     16u
#define MXL_CFG_MISC_ADDR_WIDTH_MASK      0xFFu

#define MXL_STATUS                        0x01Cu
#define MXL_STATUS_INIT_DONE_SHIFT        0u
#define MXL_STATUS_INIT_DONE_MASK         0x1u

/* GLOBAL CONTROL */
#define MXL_CTRL                          0x020u
#define MXL_CTRL_HASH_PLAIN_SHIFT         0u
#define MXL_CTRL_HASH_PLAIN_MASK          0x1u

#define MXL_XBAR_CTRL                     0x024u
#define MXL_XBAR_CTRL_AGE_LIMIT_SHIFT     0u
#define MXL_XBAR_CTRL_AGE_LIMIT_MASK      0xFu

#define MXL_PF_CTRL                       0x028u
#define MXL_PF_CTRL_ENABLE_SHIFT          0u
#define MXL_PF_CTRL_ENABLE_MASK           0x1u
#define MXL_PF_CTRL_DISTANCE_SHIFT        8u
#define MXL_PF_CTRL_DISTANCE_MASK         0xFFu

#define MXL_MSHR_THRESHOLD                0x02Cu
#define MXL_MSHR_THRESHOLD_VALUE_SHIFT    0u
#define MXL_MSHR_THRESHOLD_VALUE_MASK     0x3Fu /* both builds */

#define MXL_WR_WATERMARK                  0x030u
#define MXL_WR_WATERMARK_HIGH_SHIFT       0u
#define MXL_WR_WATERMARK_HIGH_MASK        0xFFu
#define MXL_WR_WATERMARK_LOW_SHIFT        8u
#define MXL_WR_WATERMARK_LOW_MASK         0xFFu

#define MXL_WR_AGE                        0x034u
#define MXL_WR_AGE_CYCLES_SHIFT           0u
#define MXL_WR_AGE_CYCLES_MASK            0xFFFu

#define MXL_SCRUB_CTRL                    0x038u
#define MXL_SCRUB_CTRL_ENABLE_SHIFT       0u
#define MXL_SCRUB_CTRL_ENABLE_MASK        0x1u

#define MXL_SCRUB_INTERVAL                0x03Cu
#define MXL_SCRUB_INTERVAL_CYCLES_SHIFT   0u
#define MXL_SCRUB_INTERVAL_CYCLES_MASK    0xFFFFFu

/* WAY DISABLE AND POWER */
#define MXL_WAY_DISABLE                   0x040u
#define MXL_WAY_DISABLE_WAYS_SHIFT        0u
#define MXL_WAY_DISABLE_WAYS_MASK         0xFFFFu

#define MXL_PWR_STATUS                    0x044u
#define MXL_PWR_STATUS_WAYS_OFF_SHIFT     0u
#define MXL_PWR_STATUS_WAYS_OFF_MASK      0xFFFFu
#define MXL_PWR_STATUS_PWR_DOWN_SHIFT     16u
#define MXL_PWR_STATUS_PWR_DOWN_MASK      0xFFu

#define MXL_TRIM_STATUS                   0x048u
#define MXL_TRIM_STATUS_BUSY_SHIFT        0u
#define MXL_TRIM_STATUS_BUSY_MASK         0x1u
#define MXL_TRIM_STATUS_PART_SHIFT        4u
#define MXL_TRIM_STATUS_PART_MASK         0xFu

#define MXL_PWR_WAKE                      0x074u
#define MXL_PWR_WAKE_CYCLES_SHIFT         0u
#define MXL_PWR_WAKE_CYCLES_MASK          0xFFFFu

/* MAINTENANCE */
#define MXL_MAINT_CTRL                    0x050u
#define MXL_MAINT_CTRL_OP_SHIFT           0u
#define MXL_MAINT_CTRL_OP_MASK            0x3u
#define MXL_MAINT_CTRL_SCOPE_SHIFT        4u
#define MXL_MAINT_CTRL_SCOPE_MASK         0x7u
#define MXL_MAINT_CTRL_START_SHIFT        31u
#define MXL_MAINT_CTRL_START_MASK         0x1u

#define MXL_MAINT_OP_CLEAN                1u
#define MXL_MAINT_OP_INVALIDATE           2u
#define MXL_MAINT_OP_CLEAN_INVALIDATE     3u

#define MXL_MAINT_SCOPE_RANGE             0u
#define MXL_MAINT_SCOPE_PARTITION         1u
#define MXL_MAINT_SCOPE_SET_WAY           2u
#define MXL_MAINT_SCOPE_ALL               3u

#define MXL_MAINT_STATUS                  0x054u
#define MXL_MAINT_STATUS_BUSY_SHIFT       0u
#define MXL_MAINT_STATUS_BUSY_MASK        0x1u
#define MXL_MAINT_STATUS_DONE_SHIFT       1u
#define MXL_MAINT_STATUS_DONE_MASK        0x1u
#define MXL_MAINT_STATUS_WB_ERR_SHIFT     2u
#define MXL_MAINT_STATUS_WB_ERR_MASK      0x1u

#define MXL_MAINT_FIRST_LO                0x058u
#define MXL_MAINT_FIRST_HI                0x05Cu
#define MXL_MAINT_LAST_LO                 0x060u
#define MXL_MAINT_LAST_HI                 0x064u
#define MXL_MAINT_ADDR_LO_SHIFT           6u
#define MXL_MAINT_ADDR_LO_MASK            0x3FFFFFFu
#define MXL_MAINT_ADDR_HI_SHIFT           0u
#define MXL_MAINT_ADDR_HI_MASK            0xFFu

#define MXL_MAINT_PART                    0x068u
#define MXL_MAINT_PART_PART_SHIFT         0u
#define MXL_MAINT_PART_PART_MASK          0xFu

#define MXL_MAINT_SET_WAY                 0x06Cu
#define MXL_MAINT_SET_WAY_SET_SHIFT       0u
#define MXL_MAINT_SET_WAY_SET_MASK        0x3FFu /* 0x3F in the layout build */
#define MXL_MAINT_SET_WAY_WAY_SHIFT       16u
#define MXL_MAINT_SET_WAY_WAY_MASK        0xFu
#define MXL_MAINT_SET_WAY_SLICE_SHIFT     24u
#define MXL_MAINT_SET_WAY_SLICE_MASK      0x7u /* 0x1 in the layout build */

/* INTERRUPTS */
#define MXL_IRQ_STATUS                    0x080u
#define MXL_IRQ_ENABLE                    0x084u
#define MXL_IRQ_ECC_CORRECTED             (1u << 0)
#define MXL_IRQ_ECC_CLEAN_UNCORR          (1u << 1)
#define MXL_IRQ_ECC_DIRTY_UNCORR          (1u << 2)
#define MXL_IRQ_POISON_READ               (1u << 3)
#define MXL_IRQ_POISON_FULL               (1u << 4)
#define MXL_IRQ_TAG_PARITY                (1u << 5)
#define MXL_IRQ_FILL_RESP                 (1u << 6)
#define MXL_IRQ_WRITE_THRU_RESP           (1u << 7)
#define MXL_IRQ_WRITE_BACK_RESP           (1u << 8)
#define MXL_IRQ_MAINT_DONE                (1u << 16)

/* COUNTER CONTROL */
#define MXL_CNT_CTRL                      0x088u
#define MXL_CNT_CTRL_CLEAR_SHIFT          0u
#define MXL_CNT_CTRL_CLEAR_MASK           0x1u

/* ERROR LOG */
#define MXL_ERR_STATUS                    0x090u
#define MXL_ERR_STATUS_VALID_SHIFT        0u
#define MXL_ERR_STATUS_VALID_MASK         0x1u
#define MXL_ERR_STATUS_KIND_SHIFT         8u
#define MXL_ERR_STATUS_KIND_MASK          0xFu
#define MXL_ERR_STATUS_CLEAR_COUNTS_SHIFT 31u
#define MXL_ERR_STATUS_CLEAR_COUNTS_MASK  0x1u

#define MXL_ERR_ADDR_LO                   0x094u
#define MXL_ERR_ADDR_LO_ADDR_SHIFT        5u
#define MXL_ERR_ADDR_LO_ADDR_MASK         0x7FFFFFFu
#define MXL_ERR_ADDR_HI                   0x098u
#define MXL_ERR_ADDR_HI_ADDR_SHIFT        0u
#define MXL_ERR_ADDR_HI_ADDR_MASK         0xFFu

#define MXL_ERR_LOC                       0x09Cu
#define MXL_ERR_LOC_SET_SHIFT             0u
#define MXL_ERR_LOC_SET_MASK              0x3FFu /* 0x3F in the layout build */
#define MXL_ERR_LOC_WAY_SHIFT             16u
#define MXL_ERR_LOC_WAY_MASK              0xFu
#define MXL_ERR_LOC_SLICE_SHIFT           24u
#define MXL_ERR_LOC_SLICE_MASK            0x7u /* 0x1 in the layout build */
#define MXL_ERR_LOC_HALF_SHIFT            28u
#define MXL_ERR_LOC_HALF_MASK             0x1u

#define MXL_ERR_INFO                      0x0A0u
#define MXL_ERR_INFO_SYNDROME_SHIFT       0u
#define MXL_ERR_INFO_SYNDROME_MASK        0x3FFu
#define MXL_ERR_INFO_RESP_SHIFT           16u
#define MXL_ERR_INFO_RESP_MASK            0x3u

#define MXL_ERR_KIND_ECC_CORRECTED        0u
#define MXL_ERR_KIND_ECC_CLEAN_UNCORR     1u
#define MXL_ERR_KIND_ECC_DIRTY_UNCORR     2u
#define MXL_ERR_KIND_POISON_READ          3u
#define MXL_ERR_KIND_POISON_FULL          4u
#define MXL_ERR_KIND_TAG_PARITY           5u
#define MXL_ERR_KIND_FILL_RESP            6u
#define MXL_ERR_KIND_WRITE_THRU_RESP      7u
#define MXL_ERR_KIND_WRITE_BACK_RESP      8u
#define MXL_ERR_KINDS                     9u

#define MXL_ERR_COUNT(kind)               (0x0C0u + 4u * (uint32_t)(kind))
#define MXL_ERR_COUNT_COUNT_SHIFT         0u
#define MXL_ERR_COUNT_COUNT_MASK          0xFFFFu

/* PARTITION TABLE */
#define MXL_PARTITIONS                    16u

#define MXL_PART_WAYS(part)               (0x100u + 8u * (uint32_t)(part))
#define MXL_PART_WAYS_MASK_SHIFT          0u
#define MXL_PART_WAYS_MASK_MASK           0xFFFFu

#define MXL_PART_CFG(part)                (0x104u + 8u * (uint32_t)(part))
#define MXL_PART_CFG_QUOTA_SHIFT          0u
#define MXL_PART_CFG_QUOTA_MASK           0x7FFFu /* 0x7FF in the layout build */
#define MXL_PART_CFG_INSERT_SHIFT         16u
#define MXL_PART_CFG_INSERT_MASK          0x3u

#define MXL_INSERT_DUEL                   0u
#define MXL_INSERT_NORMAL                 1u
#define MXL_INSERT_LOW                    2u

/* PER-PARTITION COUNTERS */
#define MXL_CNT_HIT                       0u
#define MXL_CNT_MISS                      1u
#define MXL_CNT_EVICT                     2u
#define MXL_CNT_PREFETCH                  3u
#define MXL_CNT_PF_HIT                    4u
#define MXL_CNT_KINDS                     5u
#define MXL_CNT_WIDTH                     48u

/* Read LO first: it captures all 48 bits, and HI then returns the captured bits 47:32. */
#define MXL_CNT_LO(part, kind)            (0x400u + 0x40u * (uint32_t)(part) + 8u * (uint32_t)(kind))
#define MXL_CNT_HI(part, kind)            (MXL_CNT_LO(part, kind) + 4u)
#define MXL_CNT_HI_MASK                   0xFFFFu

#endif
