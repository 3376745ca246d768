#ifndef PDL_REGS_H
#define PDL_REGS_H

/* Register offsets in bytes from the APB base */
#define PDL_REG_ID               0x000u
#define PDL_REG_CTRL             0x004u
#define PDL_REG_SEQ_CFG          0x008u
#define PDL_REG_PIC_SIZE         0x00Cu
#define PDL_REG_WAKE_LATENCY     0x010u
#define PDL_REG_FILL_RATE        0x014u
#define PDL_REG_WAKE_THRESHOLD   0x018u
#define PDL_REG_GEOMETRY         0x01Cu
#define PDL_REG_ALLOC            0x020u
#define PDL_REG_RELEASE          0x024u
#define PDL_REG_SLOT_STATE       0x028u
#define PDL_REG_RELEASED         0x02Cu
#define PDL_REG_IRQ_STATUS       0x030u
#define PDL_REG_IRQ_ENABLE       0x034u
#define PDL_REG_ERR_INFO         0x038u
#define PDL_REG_ERR_POS          0x03Cu
#define PDL_REG_CNT_WR_BEATS     0x040u
#define PDL_REG_CNT_RD_REQS      0x044u
#define PDL_REG_CNT_HITS         0x048u
#define PDL_REG_CNT_MISSES       0x04Cu
#define PDL_REG_CNT_TABLE_READS  0x050u
#define PDL_REG_CNT_DATA_READS   0x054u
#define PDL_REG_CNT_WORD_WRITES  0x058u
#define PDL_REG_CNT_LATE_WAKES   0x05Cu
#define PDL_REG_CNT_HELD_CYCLES  0x060u
#define PDL_REG_CNT_BANK_ON_LO   0x064u
#define PDL_REG_CNT_BANK_ON_HI   0x068u
#define PDL_REG_CNT_CTRL         0x06Cu

/* Per-slot block */
#define PDL_NUM_SLOTS            16u
#define PDL_REG_SLOT_BASE        0x100u
#define PDL_REG_SLOT_STRIDE      0x010u
#define PDL_SLOT_INFO            0x0u
#define PDL_SLOT_CHAIN_LO        0x4u
#define PDL_SLOT_CHAIN_HI        0x8u
#define PDL_SLOT_NEXT_PAGE       0xCu
#define PDL_REG_SLOT(slot, reg)  (PDL_REG_SLOT_BASE + PDL_REG_SLOT_STRIDE * (slot) + (reg))

/* Field access */
#define PDL_MASK(width, shift)   ((((width) >= 32u) ? 0xFFFFFFFFu : ((1u << (width)) - 1u)) << (shift))
#define PDL_GET(value, field)    (((value) & field##_MASK) >> field##_SHIFT)
#define PDL_SET(field, value)    ((((unsigned)(value)) << field##_SHIFT) & field##_MASK)

/* ID */
#define PDL_ID_VALUE             0x50444C01u

/* CTRL */
#define PDL_CTRL_CACHE_EN_SHIFT  0u
#define PDL_CTRL_CACHE_EN_MASK   PDL_MASK(1u, 0u)
#define PDL_CTRL_RESET           0x00000001u

/* SEQ_CFG */
#define PDL_SEQ_CFG_CTU_SHIFT    0u
#define PDL_SEQ_CFG_CTU_MASK     PDL_MASK(2u, 0u)
#define PDL_SEQ_CFG_BD10_SHIFT   4u
#define PDL_SEQ_CFG_BD10_MASK    PDL_MASK(1u, 4u)
#define PDL_CTU_16               0u
#define PDL_CTU_32               1u
#define PDL_CTU_64               2u
#define PDL_SEQ_CFG_RESET        0x00000002u

/* PIC_SIZE, luma samples */
#define PDL_PIC_SIZE_WIDTH_SHIFT   0u
#define PDL_PIC_SIZE_WIDTH_MASK    PDL_MASK(13u, 0u)
#define PDL_PIC_SIZE_HEIGHT_SHIFT  16u
#define PDL_PIC_SIZE_HEIGHT_MASK   PDL_MASK(13u, 16u)

/* Build maxima, also the PIC_SIZE reset value */
#define PDL_SMALL_MAX_WIDTH      1920u
#define PDL_SMALL_MAX_HEIGHT     1088u
#define PDL_SMALL_MAX_BIT_DEPTH  8u
#define PDL_LARGE_MAX_WIDTH      3840u
#define PDL_LARGE_MAX_HEIGHT     2176u
#define PDL_LARGE_MAX_BIT_DEPTH  10u

/* WAKE_LATENCY, clocks */
#define PDL_WAKE_LATENCY_SHIFT   0u
#define PDL_WAKE_LATENCY_MASK    PDL_MASK(16u, 0u)
#define PDL_WAKE_LATENCY_RESET   4096u

/* FILL_RATE, bits per clock */
#define PDL_FILL_RATE_SHIFT      0u
#define PDL_FILL_RATE_MASK       PDL_MASK(9u, 0u)
#define PDL_FILL_RATE_RESET      128u

/* WAKE_THRESHOLD, pages, with its value at the reset values of WAKE_LATENCY and FILL_RATE */
#define PDL_WAKE_THRESHOLD_SHIFT 0u
#define PDL_WAKE_THRESHOLD_MASK  PDL_MASK(16u, 0u)
#define PDL_SMALL_WAKE_THRESHOLD_RESET  22u
#define PDL_LARGE_WAKE_THRESHOLD_RESET  26u

/* GEOMETRY */
#define PDL_GEOMETRY_WIDTH_CTUS_SHIFT   0u
#define PDL_GEOMETRY_WIDTH_CTUS_MASK    PDL_MASK(8u, 0u)
#define PDL_GEOMETRY_CTU_ROWS_SHIFT     8u
#define PDL_GEOMETRY_CTU_ROWS_MASK      PDL_MASK(8u, 8u)
#define PDL_GEOMETRY_TABLE_PAGES_SHIFT  16u
#define PDL_GEOMETRY_TABLE_PAGES_MASK   PDL_MASK(8u, 16u)
#define PDL_GEOMETRY_CFG_ERR_SHIFT      24u
#define PDL_GEOMETRY_CFG_ERR_MASK       PDL_MASK(1u, 24u)
#define PDL_GEOMETRY_GEOM_ERR_SHIFT     25u
#define PDL_GEOMETRY_GEOM_ERR_MASK      PDL_MASK(1u, 25u)
#define PDL_SMALL_GEOMETRY_RESET        0x0020111Eu
#define PDL_LARGE_GEOMETRY_RESET        0x0080223Cu

/* ALLOC and RELEASE */
#define PDL_CMD_SLOT_SHIFT       0u
#define PDL_CMD_SLOT_MASK        PDL_MASK(4u, 0u)

/* Slot states, in SLOT_STATE (2 bits per slot) and INFO */
#define PDL_SLOT_STATE_FREE       0u
#define PDL_SLOT_STATE_ALLOCATED  1u
#define PDL_SLOT_STATE_RELEASING  2u
#define PDL_SLOT_STATE_WIDTH      2u
#define PDL_SLOT_STATE_SHIFT(slot) (2u * (slot))
#define PDL_SLOT_STATE_MASK(slot)  PDL_MASK(2u, 2u * (slot))

/* RELEASED, one bit per slot */
#define PDL_RELEASED_SHIFT(slot)   (slot)
#define PDL_RELEASED_MASK(slot)    PDL_MASK(1u, (slot))

/* Interrupt bits in IRQ_STATUS and IRQ_ENABLE */
#define PDL_IRQ_RELEASED         0u
#define PDL_IRQ_WR_SLOT_ERR      1u
#define PDL_IRQ_WR_ORDER_ERR     2u
#define PDL_IRQ_CFG_ERR          3u
#define PDL_IRQ_POOL_EMPTY       4u
#define PDL_IRQ_LATE_WAKE        5u
#define PDL_IRQ_RD_ERR           6u
#define PDL_NUM_IRQ              7u
#define PDL_IRQ_ALL_MASK         PDL_MASK(7u, 0u)
#define PDL_IRQ_ERROR_MASK       (PDL_IRQ_ALL_MASK & ~(1u << PDL_IRQ_RELEASED))

/* ERR_INFO; the code is the interrupt bit plus one, zero when nothing is recorded */
#define PDL_ERR_INFO_CODE_SHIFT    0u
#define PDL_ERR_INFO_CODE_MASK     PDL_MASK(4u, 0u)
#define PDL_ERR_INFO_SLOT_SHIFT    8u
#define PDL_ERR_INFO_SLOT_MASK     PDL_MASK(4u, 8u)
#define PDL_ERR_INFO_SOURCE_SHIFT  16u
#define PDL_ERR_INFO_SOURCE_MASK   PDL_MASK(3u, 16u)
#define PDL_ERR_INFO_PLANE_SHIFT   20u
#define PDL_ERR_INFO_PLANE_MASK    PDL_MASK(2u, 20u)
#define PDL_ERR_CODE_NONE          0u
#define PDL_ERR_CODE(irq)          ((irq) + 1u)

/* ERR_POS, 4x4 block column and row within the plane */
#define PDL_ERR_POS_X_SHIFT      0u
#define PDL_ERR_POS_X_MASK       PDL_MASK(10u, 0u)
#define PDL_ERR_POS_Y_SHIFT      16u
#define PDL_ERR_POS_Y_MASK       PDL_MASK(10u, 16u)

/* CNT_CTRL */
#define PDL_CNT_CTRL_CLEAR_SHIFT 0u
#define PDL_CNT_CTRL_CLEAR_MASK  PDL_MASK(1u, 0u)

/* Slot INFO */
#define PDL_INFO_STATE_SHIFT      0u
#define PDL_INFO_STATE_MASK       PDL_MASK(2u, 0u)
#define PDL_INFO_COMPLETE_SHIFT   2u
#define PDL_INFO_COMPLETE_MASK    PDL_MASK(1u, 2u)
#define PDL_INFO_WATERMARK_SHIFT  8u
#define PDL_INFO_WATERMARK_MASK   PDL_MASK(8u, 8u)
#define PDL_INFO_CHAIN_LEN_SHIFT  16u
#define PDL_INFO_CHAIN_LEN_MASK   PDL_MASK(4u, 16u)
#define PDL_INFO_CHAIN_CUR_SHIFT  24u
#define PDL_INFO_CHAIN_CUR_MASK   PDL_MASK(3u, 24u)

/* CHAIN_LO holds chain entries 0 to 3 and CHAIN_HI entries 4 to 7, one byte each */
#define PDL_CHAIN_ENTRY_SHIFT(entry)       (8u * ((entry) % 4u))
#define PDL_CHAIN_BANK_SHIFT(entry)        PDL_CHAIN_ENTRY_SHIFT(entry)
#define PDL_CHAIN_BANK_MASK(entry)         PDL_MASK(5u, PDL_CHAIN_ENTRY_SHIFT(entry))
#define PDL_CHAIN_VALID_SHIFT(entry)       (PDL_CHAIN_ENTRY_SHIFT(entry) + 7u)
#define PDL_CHAIN_VALID_MASK(entry)        PDL_MASK(1u, PDL_CHAIN_VALID_SHIFT(entry))

/* NEXT_PAGE */
#define PDL_NEXT_PAGE_SHIFT      0u
#define PDL_NEXT_PAGE_MASK       PDL_MASK(11u, 0u)

#endif
