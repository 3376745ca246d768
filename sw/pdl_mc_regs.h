#ifndef PDL_MC_REGS_H
#define PDL_MC_REGS_H

/* Register offsets in bytes from the APB base */
#define PDL_MC_REG_ID               0x000u
#define PDL_MC_REG_CONFIG           0x004u
#define PDL_MC_REG_CTRL             0x008u
#define PDL_MC_REG_STATUS           0x00Cu
#define PDL_MC_REG_BIT_DEPTH        0x010u
#define PDL_MC_REG_PIC_WIDTH        0x014u
#define PDL_MC_REG_PIC_HEIGHT       0x018u
#define PDL_MC_REG_IRQ_STATUS       0x020u
#define PDL_MC_REG_IRQ_ENABLE       0x024u
#define PDL_MC_REG_FAIL_ID          0x028u
#define PDL_MC_REG_CNT_COMMANDS     0x030u
#define PDL_MC_REG_CNT_BLOCKS       0x034u
#define PDL_MC_REG_CNT_READ_ERRORS  0x038u
#define PDL_MC_REG_CNT_OUT_HELD     0x03Cu
#define PDL_MC_REG_CNT_FETCH_WAIT   0x040u
#define PDL_MC_REG_CNT_CLEAR        0x044u

/* Field access */
#define PDL_MC_MASK(width, shift)   ((((width) >= 32u) ? 0xFFFFFFFFu : ((1u << (width)) - 1u)) << (shift))
#define PDL_MC_GET(value, field)    (((value) & field##_MASK) >> field##_SHIFT)
#define PDL_MC_SET(field, value)    ((((unsigned)(value)) << field##_SHIFT) & field##_MASK)

/* ID */
#define PDL_MC_ID_VALUE             0x4D430100u
#define PDL_MC_ID_TAG_SHIFT         16u
#define PDL_MC_ID_TAG_MASK          PDL_MC_MASK(16u, 16u)
#define PDL_MC_ID_MAJOR_SHIFT       8u
#define PDL_MC_ID_MAJOR_MASK        PDL_MC_MASK(8u, 8u)
#define PDL_MC_ID_MINOR_SHIFT       0u
#define PDL_MC_ID_MINOR_MASK        PDL_MC_MASK(8u, 0u)

/* CONFIG, fixed by the build */
#define PDL_MC_CONFIG_PORTS_SHIFT   0u
#define PDL_MC_CONFIG_PORTS_MASK    PDL_MC_MASK(4u, 0u)
#define PDL_MC_CONFIG_DEPTH_SHIFT   8u
#define PDL_MC_CONFIG_DEPTH_MASK    PDL_MC_MASK(4u, 8u)
#define PDL_MC_SMALL_CONFIG         0x00000004u
#define PDL_MC_LARGE_CONFIG         0x00000208u
#define PDL_MC_DUAL_CONFIG          0x00000002u

/* CTRL */
#define PDL_MC_CTRL_ENABLE_SHIFT    0u
#define PDL_MC_CTRL_ENABLE_MASK     PDL_MC_MASK(1u, 0u)
#define PDL_MC_CTRL_RESET           0x00000000u

/* STATUS */
#define PDL_MC_STATUS_IDLE_SHIFT    0u
#define PDL_MC_STATUS_IDLE_MASK     PDL_MC_MASK(1u, 0u)
#define PDL_MC_STATUS_RESET         0x00000001u

/* BIT_DEPTH, 8 or 10; written only while STATUS.IDLE is set */
#define PDL_MC_BIT_DEPTH_SHIFT      0u
#define PDL_MC_BIT_DEPTH_MASK       PDL_MC_MASK(4u, 0u)
#define PDL_MC_BIT_DEPTH_RESET      8u

/* PIC_WIDTH and PIC_HEIGHT, luma samples, multiples of 8; written only while STATUS.IDLE is set */
#define PDL_MC_PIC_SIZE_SHIFT       0u
#define PDL_MC_PIC_SIZE_MASK        PDL_MC_MASK(13u, 0u)
#define PDL_MC_PIC_SIZE_ALIGN       8u
#define PDL_MC_PIC_SIZE_MIN         8u

/* Build maxima, also the PIC_WIDTH and PIC_HEIGHT reset values */
#define PDL_MC_SMALL_MAX_WIDTH      1920u
#define PDL_MC_SMALL_MAX_HEIGHT     1088u
#define PDL_MC_SMALL_MAX_BIT_DEPTH  8u
#define PDL_MC_LARGE_MAX_WIDTH      3840u
#define PDL_MC_LARGE_MAX_HEIGHT     2176u
#define PDL_MC_LARGE_MAX_BIT_DEPTH  10u
#define PDL_MC_DUAL_MAX_WIDTH       1920u
#define PDL_MC_DUAL_MAX_HEIGHT      1088u
#define PDL_MC_DUAL_MAX_BIT_DEPTH   8u

/* Interrupt bits in IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define PDL_MC_IRQ_CMD_ERR          0u
#define PDL_MC_IRQ_READ_ERR         1u
#define PDL_MC_NUM_IRQ              2u
#define PDL_MC_IRQ_ALL_MASK         PDL_MC_MASK(2u, 0u)

/* FAIL_ID; writing 1 to VALID clears it */
#define PDL_MC_FAIL_ID_ID_SHIFT     0u
#define PDL_MC_FAIL_ID_ID_MASK      PDL_MC_MASK(8u, 0u)
#define PDL_MC_FAIL_ID_VALID_SHIFT  8u
#define PDL_MC_FAIL_ID_VALID_MASK   PDL_MC_MASK(1u, 8u)
#define PDL_MC_FAIL_ID_STATUS_SHIFT 9u
#define PDL_MC_FAIL_ID_STATUS_MASK  PDL_MC_MASK(2u, 9u)

/* Command status, in FAIL_ID and on the last beat of a command */
#define PDL_MC_CMD_DONE             0u
#define PDL_MC_CMD_READ_ERR         1u
#define PDL_MC_CMD_ILLEGAL          2u

/* CNT_CLEAR */
#define PDL_MC_CNT_CLEAR_SHIFT      0u
#define PDL_MC_CNT_CLEAR_MASK       PDL_MC_MASK(1u, 0u)

#endif
