/* Crawfish-SLC slice registers, APB byte offsets and fields. */
#ifndef CF_SLICE_REGS_H
#define CF_SLICE_REGS_H

/* FULL-SIZE CONFIGURATION */
#define CF_SLICES                     8u
#define CF_SLICE_LSB                  8u
#define CF_SLICE_BITS                 3u
#define CF_SLICE_OF(addr)             (((addr) >> CF_SLICE_LSB) & (CF_SLICES - 1u))
#define CF_SETS                       2048u
#define CF_LINE_BYTES                 64u

/* IDENTIFICATION */
#define CF_REG_ID                     0x000u
#define CF_ID_VALUE                   0x4346534Cu

#define CF_REG_VERSION                0x004u
#define CF_VERSION_MINOR_SHIFT        0u
#define CF_VERSION_MINOR_MASK         0x000000FFu
#define CF_VERSION_MAJOR_SHIFT        8u
#define CF_VERSION_MAJOR_MASK         0x0000FF00u
#define CF_VERSION_VALUE              0x00000103u

/* CONTROL AND STATUS */
#define CF_REG_CTRL                   0x008u
#define CF_CTRL_SCRUB_ENABLE_SHIFT    0u
#define CF_CTRL_SCRUB_ENABLE_MASK     0x00000001u

#define CF_REG_STATUS                 0x00Cu
#define CF_STATUS_INIT_DONE_SHIFT     0u
#define CF_STATUS_INIT_DONE_MASK      0x00000001u
#define CF_STATUS_MAINT_BUSY_SHIFT    1u
#define CF_STATUS_MAINT_BUSY_MASK     0x00000002u
#define CF_STATUS_POWER_BUSY_SHIFT    2u
#define CF_STATUS_POWER_BUSY_MASK     0x00000004u

/* WRITE-BACK BUFFER AND SCRUB */
#define CF_REG_WB_HIGH                0x010u
#define CF_WB_HIGH_SHIFT              0u
#define CF_WB_HIGH_MASK               0x0000001Fu
#define CF_WB_HIGH_RESET              12u

#define CF_REG_WB_LOW                 0x014u
#define CF_WB_LOW_SHIFT               0u
#define CF_WB_LOW_MASK                0x0000001Fu
#define CF_WB_LOW_RESET               4u

#define CF_REG_WB_AGE                 0x018u
#define CF_WB_AGE_SHIFT               0u
#define CF_WB_AGE_MASK                0x0000FFFFu
#define CF_WB_AGE_RESET               4096u

#define CF_REG_SCRUB_INTERVAL         0x01Cu
#define CF_SCRUB_INTERVAL_SHIFT       0u
#define CF_SCRUB_INTERVAL_MASK        0x00FFFFFFu

/* PARTITIONS */
#define CF_PARTITIONS                 4u
#define CF_REG_QUOTA(p)               (0x020u + 4u * (unsigned)(p))
#define CF_QUOTA_SHIFT                0u
#define CF_QUOTA_MASK                 0x0003FFFFu
#define CF_QUOTA_RESET(sets)          (64u * (unsigned)(sets))

#define CF_REG_OCCUPANCY(p)           (0x030u + 4u * (unsigned)(p))
#define CF_OCCUPANCY_SHIFT            0u
#define CF_OCCUPANCY_MASK             0x0003FFFFu

/* MAINTENANCE */
#define CF_REG_MAINT_CMD              0x040u
#define CF_MAINT_CMD_OP_SHIFT         0u
#define CF_MAINT_CMD_OP_MASK          0x00000003u
#define CF_MAINT_CMD_SCOPE_SHIFT      4u
#define CF_MAINT_CMD_SCOPE_MASK       0x00000030u
#define CF_MAINT_CMD_PARTITION_SHIFT  8u
#define CF_MAINT_CMD_PARTITION_MASK   0x00000300u
#define CF_MAINT_CMD_GO_SHIFT         31u
#define CF_MAINT_CMD_GO_MASK          0x80000000u

#define CF_MAINT_OP_CLEAN             0u
#define CF_MAINT_OP_INVALIDATE        1u
#define CF_MAINT_OP_CLEAN_INVALIDATE  2u

#define CF_MAINT_SCOPE_ADDRESS        0u
#define CF_MAINT_SCOPE_RANGE          1u
#define CF_MAINT_SCOPE_PARTITION      2u
#define CF_MAINT_SCOPE_SLICE          3u

#define CF_REG_MAINT_START_LO         0x044u
#define CF_REG_MAINT_START_HI         0x048u
#define CF_REG_MAINT_END_LO           0x04Cu
#define CF_REG_MAINT_END_HI           0x050u
#define CF_MAINT_ADDR_LO_SHIFT        6u
#define CF_MAINT_ADDR_LO_MASK         0xFFFFFFC0u
#define CF_MAINT_ADDR_HI_SHIFT        0u
#define CF_MAINT_ADDR_HI_MASK         0xFFFFFFFFu

#define CF_REG_MAINT_STATUS           0x054u
#define CF_MAINT_STATUS_BUSY_SHIFT    0u
#define CF_MAINT_STATUS_BUSY_MASK     0x00000001u
#define CF_MAINT_STATUS_DONE_SHIFT    1u
#define CF_MAINT_STATUS_DONE_MASK     0x00000002u

/* REGION POWER */
#define CF_REG_POWER_CTRL             0x060u
#define CF_POWER_CTRL_DOWN_SHIFT      1u
#define CF_POWER_CTRL_DOWN_MASK       0x0000000Eu

#define CF_REG_POWER_STATUS           0x064u
#define CF_POWER_STATUS_OFF_SHIFT     0u
#define CF_POWER_STATUS_OFF_MASK      0x0000000Fu
#define CF_POWER_STATUS_BUSY_SHIFT    4u
#define CF_POWER_STATUS_BUSY_MASK     0x00000010u

/* region 1 to 3, in place in DOWN and OFF */
#define CF_REGION_BIT(r)              (1u << (unsigned)(r))

/* INTERRUPTS */
#define CF_REG_IRQ_STATUS             0x070u
#define CF_REG_IRQ_ENABLE             0x074u
#define CF_IRQ_ECC_UNCORR_SHIFT       0u
#define CF_IRQ_ECC_UNCORR_MASK        0x00000001u
#define CF_IRQ_WB_ERROR_SHIFT         1u
#define CF_IRQ_WB_ERROR_MASK          0x00000002u
#define CF_IRQ_FILL_ERROR_SHIFT       2u
#define CF_IRQ_FILL_ERROR_MASK        0x00000004u
#define CF_IRQ_MAINT_DONE_SHIFT       3u
#define CF_IRQ_MAINT_DONE_MASK        0x00000008u
#define CF_IRQ_POWER_DONE_SHIFT       4u
#define CF_IRQ_POWER_DONE_MASK        0x00000010u
#define CF_IRQ_ALL_MASK               0x0000001Fu

/* ERROR LOG */
#define CF_REG_ERR_ADDR_LO            0x080u
#define CF_REG_ERR_ADDR_HI            0x084u
#define CF_ERR_ADDR_LO_SHIFT          6u
#define CF_ERR_ADDR_LO_MASK           0xFFFFFFC0u
#define CF_ERR_ADDR_HI_SHIFT          0u
#define CF_ERR_ADDR_HI_MASK           0xFFFFFFFFu

#define CF_REG_ERR_INFO               0x088u
#define CF_ERR_INFO_VALID_SHIFT       0u
#define CF_ERR_INFO_VALID_MASK        0x00000001u
#define CF_ERR_INFO_KIND_SHIFT        4u
#define CF_ERR_INFO_KIND_MASK         0x00000030u

#define CF_ERR_KIND_ECC_UNCORR        0u
#define CF_ERR_KIND_WB_ERROR          1u
#define CF_ERR_KIND_FILL_ERROR        2u

/* PREFETCHER */
#define CF_REG_PF_CTRL                0x090u
#define CF_PF_CTRL_ENABLE_SHIFT       0u
#define CF_PF_CTRL_ENABLE_MASK        0x00000001u
#define CF_PF_CTRL_MAX_DEGREE_SHIFT   4u
#define CF_PF_CTRL_MAX_DEGREE_MASK    0x00000030u
#define CF_PF_CTRL_PART_MASK_SHIFT    8u
#define CF_PF_CTRL_PART_MASK_MASK     0x00000F00u
#define CF_PF_CTRL_LOW_SHIFT          16u
#define CF_PF_CTRL_LOW_MASK           0x007F0000u
#define CF_PF_CTRL_HIGH_SHIFT         24u
#define CF_PF_CTRL_HIGH_MASK          0x7F000000u
#define CF_PF_CTRL_RESET              0x20080F20u
#define CF_PF_MAX_DEGREE_RESET        2u
#define CF_PF_PART_MASK_RESET         0xFu
#define CF_PF_LOW_RESET               8u
#define CF_PF_HIGH_RESET              32u

#define CF_REG_PF_STATUS              0x094u
#define CF_PF_STATUS_DEGREE_SHIFT     0u
#define CF_PF_STATUS_DEGREE_MASK      0x00000003u

/* COMPRESSIBILITY-AWARE BYPASS */
#define CF_REG_BYPASS_CTRL            0x098u
#define CF_BYPASS_CTRL_MODE_SHIFT     0u
#define CF_BYPASS_CTRL_MODE_MASK      0x00000003u
#define CF_BYPASS_CTRL_MIN_SIZE_SHIFT 4u
#define CF_BYPASS_CTRL_MIN_SIZE_MASK  0x00000070u
#define CF_BYPASS_CTRL_RESET          0x00000040u
#define CF_BYPASS_MODE_OFF            0u
#define CF_BYPASS_MODE_DUELING        1u
#define CF_BYPASS_MODE_AWARE          2u
#define CF_BYPASS_MIN_SIZE_RESET      4u

#define CF_REG_BYPASS_STATUS          0x09Cu
#define CF_BYPASS_STATUS_SELECTOR_SHIFT 0u
#define CF_BYPASS_STATUS_SELECTOR_MASK  0x00000FFFu
#define CF_BYPASS_STATUS_AWARE_SHIFT  16u
#define CF_BYPASS_STATUS_AWARE_MASK   0x00010000u
#define CF_BYPASS_STATUS_RESET        0x00000100u
#define CF_LEADER_SETS                32u
#define CF_SELECTOR_BITS              9u
#define CF_SELECTOR_MIDPOINT          256u

/* EVENT COUNTERS */
#define CF_REG_CNT_CLEAR              0x0FCu
#define CF_CNT_CLEAR_SHIFT            0u
#define CF_CNT_CLEAR_MASK             0x00000001u

#define CF_REG_CNT(i)                 (0x100u + 4u * (unsigned)(i))
#define CF_REG_CNT_READ_HIT           0x100u
#define CF_REG_CNT_READ_MISS          0x104u
#define CF_REG_CNT_WRITE_HIT          0x108u
#define CF_REG_CNT_WRITE_MISS         0x10Cu
#define CF_REG_CNT_FILL               0x110u
#define CF_REG_CNT_EVICTION           0x114u
#define CF_REG_CNT_WRITE_BACK         0x118u
#define CF_REG_CNT_FORWARD            0x11Cu
#define CF_REG_CNT_MSHR_MERGE         0x120u
#define CF_REG_CNT_ECC_CORR           0x124u
#define CF_REG_CNT_ECC_UNCORR         0x128u
#define CF_REG_CNT_DOWN_READ_ERROR    0x12Cu
#define CF_REG_CNT_DOWN_WRITE_ERROR   0x130u
#define CF_REG_CNT_ILLEGAL            0x134u
#define CF_REG_CNT_PF_ISSUED          0x138u
#define CF_REG_CNT_PF_DROPPED         0x13Cu
#define CF_REG_CNT_PF_USEFUL          0x140u
#define CF_REG_CNT_PF_LATE            0x144u
#define CF_REG_CNT_PF_USELESS         0x148u
#define CF_REG_CNT_PF_FAILED          0x14Cu
#define CF_REG_CNT_BYPASS             0x150u
#define CF_REG_CNT_LOW_PRIORITY       0x154u
#define CF_REG_CNT_ATOMIC             0x158u
#define CF_REG_CNT_ATOMIC_ERROR       0x15Cu
#define CF_COUNTERS                   24u

#endif
