/* Rosella-DCOH register map */

#ifndef RDC_REGS_H
#define RDC_REGS_H

/* Register offsets */
#define RDC_ID_OFFSET                0x000u
#define RDC_VERSION_OFFSET           0x004u
#define RDC_CTRL_OFFSET              0x008u
#define RDC_STATUS_OFFSET            0x00Cu
#define RDC_HDM_BASE_LO_OFFSET       0x010u
#define RDC_HDM_BASE_HI_OFFSET       0x014u
#define RDC_PORT_PART_OFFSET         0x018u
#define RDC_WALK_QUOTA_OFFSET        0x01Cu
#define RDC_WAY_MASK_OFFSET(n)       (0x020u + 4u * (n))
#define RDC_FLIP_CMD_OFFSET          0x040u
#define RDC_RANGE_BASE_LO_OFFSET     0x044u
#define RDC_RANGE_BASE_HI_OFFSET     0x048u
#define RDC_RANGE_CMD_OFFSET         0x04Cu
#define RDC_COMMIT_OFFSET            0x050u
#define RDC_ERR_STATUS_OFFSET        0x060u
#define RDC_ERR_ADDR_LO_OFFSET       0x064u
#define RDC_ERR_ADDR_HI_OFFSET       0x068u
#define RDC_IRQ_EN_OFFSET            0x070u
#define RDC_IRQ_STATUS_OFFSET        0x074u
#define RDC_HIT_OFFSET(p)            (0x080u + 4u * (p))
#define RDC_MISS_OFFSET(p)           (0x090u + 4u * (p))
#define RDC_SQUASH_OFFSET            0x0A0u
#define RDC_RETRY_OFFSET             0x0A4u
#define RDC_BIAS_OFFSET(w)           (0x100u + 4u * (w))

/* Counts */
#define RDC_NUM_PORTS                4u
#define RDC_NUM_PARTS                8u
#define RDC_NUM_REGIONS              256u
#define RDC_BIAS_WORDS               16u
#define RDC_BIAS_PER_WORD            16u

/* Reset values */
#define RDC_ID_VALUE                 0x52444348u
#define RDC_VERSION_VALUE            0x00010000u
#define RDC_CTRL_RESET               0x00000001u
#define RDC_STATUS_RESET             0x00000000u
#define RDC_HDM_BASE_LO_RESET        0x00000000u
#define RDC_HDM_BASE_HI_RESET        0x00000000u
#define RDC_PORT_PART_RESET          0x00000000u
#define RDC_WALK_QUOTA_RESET         0x00000002u
#define RDC_WAY_MASK_RESET           0x0000FFFFu
#define RDC_FLIP_CMD_RESET           0x00000000u
#define RDC_RANGE_BASE_LO_RESET      0x00000000u
#define RDC_RANGE_BASE_HI_RESET      0x00000000u
#define RDC_RANGE_CMD_RESET          0x00000000u
#define RDC_ERR_STATUS_RESET         0x00000000u
#define RDC_ERR_ADDR_LO_RESET        0x00000000u
#define RDC_ERR_ADDR_HI_RESET        0x00000000u
#define RDC_IRQ_EN_RESET             0x00000000u
#define RDC_IRQ_STATUS_RESET         0x00000000u
#define RDC_COUNTER_RESET            0x00000000u
#define RDC_BIAS_RESET               0x00000000u

/* VERSION */
#define RDC_VERSION_MINOR_SHIFT      0u
#define RDC_VERSION_MINOR_MASK       0x0000FFFFu
#define RDC_VERSION_MAJOR_SHIFT      16u
#define RDC_VERSION_MAJOR_MASK       0xFFFF0000u

/* CTRL */
#define RDC_CTRL_CNT_EN_SHIFT        0u
#define RDC_CTRL_CNT_EN_MASK         0x00000001u
#define RDC_CTRL_CNT_CLR_SHIFT       1u
#define RDC_CTRL_CNT_CLR_MASK        0x00000002u

/* STATUS */
#define RDC_STATUS_INIT_DONE_SHIFT   0u
#define RDC_STATUS_INIT_DONE_MASK    0x00000001u
#define RDC_STATUS_BUSY_SHIFT        1u
#define RDC_STATUS_BUSY_MASK         0x00000002u
#define RDC_STATUS_OP_FAIL_SHIFT     2u
#define RDC_STATUS_OP_FAIL_MASK      0x00000004u

/* HDM_BASE_LO and HDM_BASE_HI hold address bits [31:29] and [51:32] */
#define RDC_HDM_BASE_LO_BASE_SHIFT   29u
#define RDC_HDM_BASE_LO_BASE_MASK    0xE0000000u
#define RDC_HDM_BASE_HI_BASE_SHIFT   0u
#define RDC_HDM_BASE_HI_BASE_MASK    0x000FFFFFu

/* PORT_PART */
#define RDC_PORT_PART_SHIFT(p)       (4u * (p))
#define RDC_PORT_PART_MASK(p)        (0x7u << RDC_PORT_PART_SHIFT(p))

/* WALK_QUOTA */
#define RDC_WALK_QUOTA_SHIFT         0u
#define RDC_WALK_QUOTA_MASK          0x00000007u
#define RDC_WALK_QUOTA_MIN           1u
#define RDC_WALK_QUOTA_MAX           4u

/* WAY_MASKn */
#define RDC_WAY_MASK_SHIFT           0u
#define RDC_WAY_MASK_MASK            0x0000FFFFu

/* FLIP_CMD */
#define RDC_FLIP_CMD_REGION_SHIFT    0u
#define RDC_FLIP_CMD_REGION_MASK     0x000000FFu
#define RDC_FLIP_CMD_TARGET_SHIFT    8u
#define RDC_FLIP_CMD_TARGET_MASK     0x00000100u
#define RDC_FLIP_CMD_START_SHIFT     31u
#define RDC_FLIP_CMD_START_MASK      0x80000000u
#define RDC_FLIP_TARGET_HOST         0u
#define RDC_FLIP_TARGET_DEVICE       1u

/* RANGE_BASE_LO and RANGE_BASE_HI hold address bits [31:6] and [51:32] */
#define RDC_RANGE_BASE_LO_BASE_SHIFT 6u
#define RDC_RANGE_BASE_LO_BASE_MASK  0xFFFFFFC0u
#define RDC_RANGE_BASE_HI_BASE_SHIFT 0u
#define RDC_RANGE_BASE_HI_BASE_MASK  0x000FFFFFu

/* RANGE_CMD */
#define RDC_RANGE_CMD_LOG2_SHIFT     0u
#define RDC_RANGE_CMD_LOG2_MASK      0x0000003Fu
#define RDC_RANGE_CMD_OP_SHIFT       8u
#define RDC_RANGE_CMD_OP_MASK        0x00000300u
#define RDC_RANGE_CMD_START_SHIFT    31u
#define RDC_RANGE_CMD_START_MASK     0x80000000u
#define RDC_RANGE_OP_NONE            0u
#define RDC_RANGE_OP_FLUSH           1u
#define RDC_RANGE_OP_INVALIDATE      2u
#define RDC_RANGE_LOG2_MIN           6u
#define RDC_RANGE_LOG2_MAX           52u

/*
 * COMMIT. A commit with FLIP_CMD.START or RANGE_CMD.START set starts that
 * operation and clears the bit; with both set it is refused. STATUS.BUSY
 * reads 1 from the next access until the operation ends, and
 * IRQ_STATUS.OP_DONE is set by then.
 */
#define RDC_COMMIT_COMMIT_SHIFT      0u
#define RDC_COMMIT_COMMIT_MASK       0x00000001u

/* ERR_STATUS (write 1 to clear) */
#define RDC_ERR_PROTOCOL_SHIFT       0u
#define RDC_ERR_PROTOCOL_MASK        0x00000001u
#define RDC_ERR_REFUSED_SHIFT        1u
#define RDC_ERR_REFUSED_MASK         0x00000002u
#define RDC_ERR_DM_READ_SHIFT        2u
#define RDC_ERR_DM_READ_MASK         0x00000004u
#define RDC_ERR_DM_WRITE_SHIFT       3u
#define RDC_ERR_DM_WRITE_MASK        0x00000008u
#define RDC_ERR_ALL_MASK             0x0000000Fu

/* ERR_ADDR_LO and ERR_ADDR_HI hold address bits [31:6] and [51:32] */
#define RDC_ERR_ADDR_LO_ADDR_SHIFT   6u
#define RDC_ERR_ADDR_LO_ADDR_MASK    0xFFFFFFC0u
#define RDC_ERR_ADDR_HI_ADDR_SHIFT   0u
#define RDC_ERR_ADDR_HI_ADDR_MASK    0x000FFFFFu

/* IRQ_EN and IRQ_STATUS */
#define RDC_IRQ_ERR_SHIFT            0u
#define RDC_IRQ_ERR_MASK             0x0000000Fu
#define RDC_IRQ_OP_DONE_SHIFT        4u
#define RDC_IRQ_OP_DONE_MASK         0x00000010u
#define RDC_IRQ_ALL_MASK             0x0000001Fu

/* BIASw: entry i of word w is region 16w + i */
#define RDC_BIAS_WORD(r)             ((r) / RDC_BIAS_PER_WORD)
#define RDC_BIAS_SHIFT(r)            (2u * ((r) % RDC_BIAS_PER_WORD))
#define RDC_BIAS_MASK(r)             (0x3u << RDC_BIAS_SHIFT(r))

/* Bias state codes: bit 0 is the target, bit 1 a running flip */
#define RDC_BIAS_HOST                0u
#define RDC_BIAS_DEVICE              1u
#define RDC_BIAS_TO_HOST             2u
#define RDC_BIAS_TO_DEVICE           3u

#endif /* RDC_REGS_H */
