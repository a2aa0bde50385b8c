#ifndef HL_REGS_H
#define HL_REGS_H

/* byte offsets from the block's APB base */
#define HL_REG_ID                 0x000u
#define HL_REG_VERSION            0x004u
#define HL_REG_CTRL               0x008u
#define HL_REG_STATUS             0x00Cu
#define HL_REG_SIG_SRC            0x010u
#define HL_REG_PARAMS             0x014u
#define HL_REG_PART_MASK(p)       (0x020u + 4u * (unsigned)(p))
#define HL_REG_IRQ_STATUS         0x040u
#define HL_REG_IRQ_ENABLE         0x044u
#define HL_REG_ERR_STATUS         0x050u
#define HL_REG_ERR_INFO           0x054u
#define HL_REG_ERR_SET            0x058u
#define HL_REG_ERR_ADDR_LO        0x05Cu
#define HL_REG_ERR_ADDR_HI        0x060u
#define HL_REG_ERR_CORRECTED      0x064u
#define HL_REG_ERR_UNCORRECTABLE  0x068u
#define HL_REG_INJ_CTRL           0x070u
#define HL_REG_INJ_MASK_LO        0x074u
#define HL_REG_INJ_MASK_HI        0x078u
#define HL_REG_MNT_CTRL           0x080u
#define HL_REG_MNT_STATUS         0x084u
#define HL_REG_MNT_SETS           0x088u
#define HL_REG_MNT_WAYS           0x08Cu
#define HL_REG_MNT_BASE_LO        0x090u
#define HL_REG_MNT_BASE_HI        0x094u
#define HL_REG_MNT_LIMIT_LO       0x098u
#define HL_REG_MNT_LIMIT_HI       0x09Cu
#define HL_REG_PWR_CTRL           0x0A0u
#define HL_REG_PWR_STATUS         0x0A4u
#define HL_REG_PF_CTRL            0x0B0u
#define HL_REG_PF_LIMIT           0x0B4u
#define HL_REG_CNT(b, k)          (0x100u + 0x20u * (unsigned)(b) + 4u * (unsigned)(k))
#define HL_REG_PF_CNT(b, k)       (0x180u + 0x20u * (unsigned)(b) + 4u * (unsigned)(k))

#define HL_NUM_PORTS              4u
#define HL_NUM_BANKS              4u
#define HL_NUM_COUNTERS           7u
#define HL_NUM_PF_COUNTERS        6u

/* reset values */
#define HL_ID_VALUE               0x484C4C43u
#define HL_VERSION_VALUE          0x00010000u
#define HL_CTRL_RESET             0x0000000Cu
#define HL_PART_MASK_RESET        0x0000FFFFu
#define HL_PF_CTRL_RESET          0x000243F0u
#define HL_PF_LIMIT_RESET         0x00080008u

/* VERSION */
#define HL_VERSION_MAJOR_SHIFT    16u
#define HL_VERSION_MAJOR_MASK     0xFFFF0000u
#define HL_VERSION_MINOR_SHIFT    0u
#define HL_VERSION_MINOR_MASK     0x0000FFFFu

/* CTRL */
#define HL_CTRL_COMP_MODE_SHIFT   0u
#define HL_CTRL_COMP_MODE_MASK    0x00000003u
#define HL_CTRL_COMP_MODE_DUELING 0u
#define HL_CTRL_COMP_MODE_OFF     1u
#define HL_CTRL_COMP_MODE_ON      2u
#define HL_CTRL_ZERO_EN           0x00000004u
#define HL_CTRL_PRED_EN           0x00000008u

/* STATUS */
#define HL_STATUS_INIT_DONE       0x00000001u

/* SIG_SRC, one bit per slave port */
#define HL_SIG_SRC_PORT(p)        (1u << (unsigned)(p))

/* PARAMS */
#define HL_PARAMS_SET_LOG_SHIFT   0u
#define HL_PARAMS_SET_LOG_MASK    0x000000FFu
#define HL_PARAMS_WAYS_M1_SHIFT   8u
#define HL_PARAMS_WAYS_M1_MASK    0x00001F00u
#define HL_PARAMS_MSHRS_M1_SHIFT  16u
#define HL_PARAMS_MSHRS_M1_MASK   0x003F0000u

/* PART_MASK */
#define HL_PART_MASK_WAYS_MASK    0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define HL_IRQ_ECC_CORRECTED      0x00000001u
#define HL_IRQ_ECC_UNCORRECTABLE  0x00000002u
#define HL_IRQ_MEM_READ_ERROR     0x00000004u
#define HL_IRQ_MEM_WRITE_ERROR    0x00000008u
#define HL_IRQ_MNT_DONE           0x00000010u
#define HL_IRQ_PWR_DONE           0x00000020u

/* ERR_STATUS */
#define HL_ERR_STATUS_VALID       0x00000001u
#define HL_ERR_STATUS_OVERFLOW    0x00000002u

/* ERR_INFO */
#define HL_ERR_INFO_TYPE_SHIFT     0u
#define HL_ERR_INFO_TYPE_MASK      0x0000000Fu
#define HL_ERR_INFO_BANK_SHIFT     4u
#define HL_ERR_INFO_BANK_MASK      0x00000030u
#define HL_ERR_INFO_WAY_SHIFT      8u
#define HL_ERR_INFO_WAY_MASK       0x00000F00u
#define HL_ERR_INFO_MACRO_SHIFT    12u
#define HL_ERR_INFO_MACRO_MASK     0x00003000u
#define HL_ERR_INFO_SYNDROME_SHIFT 16u
#define HL_ERR_INFO_SYNDROME_MASK  0x01FF0000u

/* ERR_INFO.TYPE */
#define HL_ERR_TYPE_TAG_CORRECTED       1u
#define HL_ERR_TYPE_TAG_UNCORRECTABLE   2u
#define HL_ERR_TYPE_DATA_CORRECTED      3u
#define HL_ERR_TYPE_DATA_UNCORRECTABLE  4u
#define HL_ERR_TYPE_MEM_READ            5u
#define HL_ERR_TYPE_MEM_WRITE           6u

/* ERR_SET */
#define HL_ERR_SET_MASK           0x000003FFu

/* ERR_ADDR_HI */
#define HL_ERR_ADDR_HI_ADDR_MASK  0x000000FFu
#define HL_ERR_ADDR_HI_KNOWN      0x80000000u

/* INJ_CTRL */
#define HL_INJ_CTRL_ARM           0x00000001u
#define HL_INJ_CTRL_TARGET_DATA   0x00000002u
#define HL_INJ_CTRL_BANK_SHIFT    4u
#define HL_INJ_CTRL_BANK_MASK     0x00000030u

/* MNT_CTRL */
#define HL_MNT_CTRL_OP_SHIFT      0u
#define HL_MNT_CTRL_OP_MASK       0x00000003u
#define HL_MNT_OP_CLEAN           1u
#define HL_MNT_OP_INVALIDATE      2u
#define HL_MNT_OP_CLEAN_INVALIDATE 3u
#define HL_MNT_CTRL_RANGE         0x00000004u
#define HL_MNT_CTRL_START         0x80000000u

/* MNT_STATUS */
#define HL_MNT_STATUS_ERROR       0x00000001u
#define HL_MNT_STATUS_REJECTED    0x00000002u

/* MNT_SETS */
#define HL_MNT_SETS_FIRST_SHIFT   0u
#define HL_MNT_SETS_FIRST_MASK    0x000003FFu
#define HL_MNT_SETS_LAST_SHIFT    16u
#define HL_MNT_SETS_LAST_MASK     0x03FF0000u

/* MNT_WAYS */
#define HL_MNT_WAYS_WAYS_SHIFT    0u
#define HL_MNT_WAYS_WAYS_MASK     0x0000FFFFu
#define HL_MNT_WAYS_BANKS_SHIFT   16u
#define HL_MNT_WAYS_BANKS_MASK    0x000F0000u

/* MNT_BASE_LO, MNT_LIMIT_LO hold address bits [31:8], the _HI registers [39:32] */
#define HL_MNT_ADDR_LO_MASK       0xFFFFFF00u
#define HL_MNT_ADDR_HI_MASK       0x000000FFu

/* PWR_CTRL */
#define HL_PWR_CTRL_WAYS_OFF_SHIFT 0u
#define HL_PWR_CTRL_WAYS_OFF_MASK  0x0000FFFFu
#define HL_PWR_CTRL_START          0x80000000u

/* PWR_STATUS */
#define HL_PWR_STATUS_ASLEEP_MASK  0x0000FFFFu

/* CNT[b][k] */
#define HL_CNT_READ_HIT           0u
#define HL_CNT_READ_MISS          1u
#define HL_CNT_WRITE_HIT          2u
#define HL_CNT_WRITE_MISS         3u
#define HL_CNT_FILL               4u
#define HL_CNT_WRITEBACK          5u
#define HL_CNT_HIT_MACROS         6u

/* PF_CTRL */
#define HL_PF_CTRL_EN                0x00000001u
#define HL_PF_CTRL_PORT_MASK_SHIFT   4u
#define HL_PF_CTRL_PORT_MASK_MASK    0x000000F0u
#define HL_PF_CTRL_PORT(p)           (1u << (4u + (unsigned)(p)))
#define HL_PF_CTRL_DEGREE_SHIFT      8u
#define HL_PF_CTRL_DEGREE_MASK       0x00000300u
#define HL_PF_CTRL_ISSUE_TH_SHIFT    12u
#define HL_PF_CTRL_ISSUE_TH_MASK     0x00007000u
#define HL_PF_CTRL_ROOM_TH_SHIFT     16u
#define HL_PF_CTRL_ROOM_TH_MASK      0x00070000u

/* PF_LIMIT */
#define HL_PF_LIMIT_MSHR_MAX_SHIFT     0u
#define HL_PF_LIMIT_MSHR_MAX_MASK      0x0000003Fu
#define HL_PF_LIMIT_MSHR_RESERVE_SHIFT 16u
#define HL_PF_LIMIT_MSHR_RESERVE_MASK  0x003F0000u

/* PF_CNT[b][k] */
#define HL_PF_CNT_ISSUED          0u
#define HL_PF_CNT_USED            1u
#define HL_PF_CNT_USED_LATE       2u
#define HL_PF_CNT_UNUSED          3u
#define HL_PF_CNT_DROPPED_FILL    4u
#define HL_PF_CNT_DROPPED_EARLY   5u

#endif
