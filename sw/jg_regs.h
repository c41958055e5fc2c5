#ifndef JG_REGS_H
#define JG_REGS_H

#include <stdint.h>

/* register offsets in bytes */
#define JG_ID                 0x000u
#define JG_CTRL               0x004u
#define JG_STATUS             0x008u
#define JG_CMD                0x00Cu
#define JG_RANGE_BASE         0x010u
#define JG_RANGE_COUNT        0x014u
#define JG_STT_BASE           0x018u
#define JG_DATA_FIRST         0x01Cu
#define JG_DATA_LAST          0x020u
#define JG_WM_LOW             0x024u
#define JG_WM_CRIT            0x028u
#define JG_GEN_PERIOD         0x02Cu
#define JG_SBA_LOW            0x030u
#define JG_IRQ_STATUS         0x040u
#define JG_IRQ_ENABLE         0x044u
#define JG_ERR_STATUS         0x048u
#define JG_ERR_ADDR_LO        0x04Cu
#define JG_ERR_ADDR_HI        0x050u
#define JG_FREE_COUNT         0x060u
#define JG_CLAIMED            0x064u
#define JG_AVAILABLE          0x068u
#define JG_DIRTY_ENTRIES      0x06Cu
#define JG_CLK_STATUS         0x070u
#define JG_FREE_HEAD          0x074u
#define JG_BUMP               0x078u
#define JG_STAT_HOST_READS    0x080u
#define JG_STAT_HOST_WRITES   0x084u
#define JG_STAT_GBUF_HITS     0x088u
#define JG_STAT_TAG_HITS      0x08Cu
#define JG_STAT_TAG_MISSES    0x090u
#define JG_STAT_STT_MISSES    0x094u
#define JG_STAT_DRAM_RD_BEATS 0x098u
#define JG_STAT_DRAM_WR_BEATS 0x09Cu
#define JG_STAT_WRITEBACKS    0x0A0u
#define JG_STAT_EVICTIONS     0x0A4u
#define JG_STAT_DRAM1_RD_BEATS 0x0A8u
#define JG_STAT_DRAM1_WR_BEATS 0x0ACu
#define JG_STAT_CLEAR         0x0FCu

/* reset values */
#define JG_ID_RESET           0x4A470001u
#define JG_CTRL_RESET         0x00000000u
#define JG_STATUS_RESET       0x00000000u
#define JG_CMD_RESET          0x00000000u
#define JG_RANGE_BASE_RESET   0x00000000u
#define JG_RANGE_COUNT_RESET  0x00000000u
#define JG_STT_BASE_RESET     0x00000000u
#define JG_DATA_FIRST_RESET   0x00000000u
#define JG_DATA_LAST_RESET    0x00000000u
#define JG_WM_LOW_RESET       0x00000000u
#define JG_WM_CRIT_RESET      0x00000000u
#define JG_GEN_PERIOD_RESET   0x00000400u
#define JG_SBA_LOW_RESET      0x00000040u
#define JG_IRQ_STATUS_RESET   0x00000000u
#define JG_IRQ_ENABLE_RESET   0x00000000u
#define JG_ERR_STATUS_RESET   0x00000000u
#define JG_ERR_ADDR_LO_RESET  0x00000000u
#define JG_ERR_ADDR_HI_RESET  0x00000000u
#define JG_FREE_COUNT_RESET   0x00000000u
#define JG_CLAIMED_RESET      0x00000000u
#define JG_AVAILABLE_RESET    0x00000000u
#define JG_DIRTY_ENTRIES_RESET 0x00000000u
#define JG_CLK_STATUS_RESET   0x00000000u
#define JG_FREE_HEAD_RESET    0x00000000u
#define JG_BUMP_RESET         0x00000000u
#define JG_STAT_RESET         0x00000000u

/* CTRL */
#define JG_CTRL_ENABLE_SHIFT   0u
#define JG_CTRL_ENABLE_MASK    0x00000001u
#define JG_CTRL_CG_FORCE_SHIFT 1u
#define JG_CTRL_CG_FORCE_MASK  0x00000002u

/* STATUS */
#define JG_STATUS_MNT_BUSY_SHIFT 0u
#define JG_STATUS_MNT_BUSY_MASK  0x00000001u
#define JG_STATUS_IDLE_SHIFT     1u
#define JG_STATUS_IDLE_MASK      0x00000002u
#define JG_STATUS_MNT_ERR_SHIFT  2u
#define JG_STATUS_MNT_ERR_MASK   0x00000004u

/* CMD */
#define JG_CMD_OP_SHIFT 0u
#define JG_CMD_OP_MASK  0x00000007u
#define JG_CMD_NONE       0u
#define JG_CMD_FLUSH      1u
#define JG_CMD_INVALIDATE 2u
#define JG_CMD_ZERO       3u
#define JG_CMD_FORMAT     4u

/* range, regions and watermarks */
#define JG_RANGE_BASE_SHIFT  0u
#define JG_RANGE_BASE_MASK   0x07FFFFFFu
#define JG_RANGE_COUNT_SHIFT 0u
#define JG_RANGE_COUNT_MASK  0x0FFFFFFFu
#define JG_STT_BASE_SHIFT    0u
#define JG_STT_BASE_MASK     0x0000001Fu
#define JG_DATA_FIRST_SHIFT  0u
#define JG_DATA_FIRST_MASK   0x0FFFFFFFu
#define JG_DATA_LAST_SHIFT   0u
#define JG_DATA_LAST_MASK    0x0FFFFFFFu
#define JG_WM_LOW_SHIFT      0u
#define JG_WM_LOW_MASK       0x0FFFFFFFu
#define JG_WM_CRIT_SHIFT     0u
#define JG_WM_CRIT_MASK      0x0FFFFFFFu
#define JG_GEN_PERIOD_SHIFT  0u
#define JG_GEN_PERIOD_MASK   0x0000FFFFu
#define JG_SBA_LOW_SHIFT     0u
#define JG_SBA_LOW_MASK      0x00001FFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define JG_IRQ_LOW_SHIFT      0u
#define JG_IRQ_LOW_MASK       0x00000001u
#define JG_IRQ_CRIT_SHIFT     1u
#define JG_IRQ_CRIT_MASK      0x00000002u
#define JG_IRQ_ERR_SHIFT      2u
#define JG_IRQ_ERR_MASK       0x00000004u
#define JG_IRQ_MNT_DONE_SHIFT 3u
#define JG_IRQ_MNT_DONE_MASK  0x00000008u
#define JG_IRQ_ALL_MASK       0x0000000Fu

/* ERR_STATUS and ERR_ADDR */
#define JG_ERR_STATUS_CODE_SHIFT 0u
#define JG_ERR_STATUS_CODE_MASK  0x0000000Fu
#define JG_ERR_STATUS_MORE_SHIFT 31u
#define JG_ERR_STATUS_MORE_MASK  0x80000000u
#define JG_ERR_ADDR_HI_SHIFT     0u
#define JG_ERR_ADDR_HI_MASK      0x0000001Fu

/* error codes */
#define JG_ERR_NONE        0u
#define JG_ERR_GATHER      1u
#define JG_ERR_MALFORMED   2u
#define JG_ERR_POISON_READ 3u
#define JG_ERR_DRAM_WRITE  4u
#define JG_ERR_STT_READ    5u
#define JG_ERR_LIST_READ   6u
#define JG_ERR_ZERO_READ   7u
#define JG_ERR_FLUSH_RETRY 8u
#define JG_ERR_STT_LOST    9u

/* sector counts */
#define JG_FREE_COUNT_MASK    0x1FFFFFFFu
#define JG_CLAIMED_MASK       0x1FFFFFFFu
#define JG_AVAILABLE_MASK     0x1FFFFFFFu
#define JG_DIRTY_ENTRIES_MASK 0x0000003Fu

/* CLK_STATUS */
#define JG_CLK_STATUS_DCMP_SHIFT 0u
#define JG_CLK_STATUS_DCMP_MASK  0x0000000Fu
#define JG_CLK_STATUS_CMP_SHIFT  4u
#define JG_CLK_STATUS_CMP_MASK   0x00000030u
#define JG_CLK_STATUS_GEN_SHIFT  6u
#define JG_CLK_STATUS_GEN_MASK   0x00000040u

/* FREE_HEAD and BUMP */
#define JG_FREE_HEAD_VALID_SHIFT  31u
#define JG_FREE_HEAD_VALID_MASK   0x80000000u
#define JG_FREE_HEAD_SECTOR_SHIFT 0u
#define JG_FREE_HEAD_SECTOR_MASK  0x0FFFFFFFu
#define JG_BUMP_SHIFT             0u
#define JG_BUMP_MASK              0x0FFFFFFFu

/* STAT_CLEAR */
#define JG_STAT_CLEAR_ALL_SHIFT 0u
#define JG_STAT_CLEAR_ALL_MASK  0x00000001u

/* field access */
#define JG_FIELD_GET(reg, field) (((reg) & field##_MASK) >> field##_SHIFT)
#define JG_FIELD_PREP(field, value) ((((uint32_t)(value)) << field##_SHIFT) & field##_MASK)

#endif
