#ifndef DZ_CC_REGS_H
#define DZ_CC_REGS_H

/* OFFSETS */
#define DZ_CC_CTRL            0x000u
#define DZ_CC_STATUS          0x004u
#define DZ_CC_FLUSH           0x008u
#define DZ_CC_ERR_STATUS      0x010u
#define DZ_CC_ERR_ADDR_LO     0x014u
#define DZ_CC_ERR_ADDR_HI     0x018u
#define DZ_CC_ERR_SYNDROME    0x01Cu
#define DZ_CC_ERR_TYPE        0x020u
#define DZ_CC_CE_COUNT        0x024u
#define DZ_CC_SCRUB_INTERVAL  0x028u
#define DZ_CC_PF_CTRL         0x02Cu
/* L1 only: the L2 map has no LR_WINDOW */
#define DZ_CC_LR_WINDOW       0x030u
#define DZ_CC_CONFIG0         0x040u
#define DZ_CC_CONFIG1         0x044u

/* ERROR CLASSES: bit positions in ERR_STATUS and CTRL.IRQ_EN, values of ERR_TYPE.CLASS */
#define DZ_CC_ERR_CE_DATA     0u
#define DZ_CC_ERR_UE_DATA     1u
#define DZ_CC_ERR_CE_TAG      2u
#define DZ_CC_ERR_UE_TAG      3u
#define DZ_CC_ERR_BUS_READ    4u
#define DZ_CC_ERR_BUS_WRITE   5u
#define DZ_CC_ERR_POISON      6u
#define DZ_CC_ERR_OVERFLOW    7u

/* CTRL */
#define DZ_CC_CTRL_PF_EN_SHIFT         1u
#define DZ_CC_CTRL_PF_EN_MASK          0x00000002u
#define DZ_CC_CTRL_SCRUB_EN_SHIFT      2u
#define DZ_CC_CTRL_SCRUB_EN_MASK       0x00000004u
#define DZ_CC_CTRL_ECC_CORR_EN_SHIFT   3u
#define DZ_CC_CTRL_ECC_CORR_EN_MASK    0x00000008u
#define DZ_CC_CTRL_EVICT_EN_SHIFT      4u
#define DZ_CC_CTRL_EVICT_EN_MASK       0x00000010u
#define DZ_CC_CTRL_IRQ_EN_SHIFT        8u
#define DZ_CC_CTRL_IRQ_EN_MASK         0x0000FF00u
#define DZ_CC_CTRL_RESET               0x00007A18u

/* STATUS */
#define DZ_CC_STATUS_INIT_DONE_SHIFT   0u
#define DZ_CC_STATUS_INIT_DONE_MASK    0x00000001u
#define DZ_CC_STATUS_FLUSH_BUSY_SHIFT  1u
#define DZ_CC_STATUS_FLUSH_BUSY_MASK   0x00000002u

/* FLUSH */
#define DZ_CC_FLUSH_START_SHIFT        0u
#define DZ_CC_FLUSH_START_MASK         0x00000001u
#define DZ_CC_FLUSH_INVALIDATE_SHIFT   1u
#define DZ_CC_FLUSH_INVALIDATE_MASK    0x00000002u

/* ERR_STATUS, write one to clear */
#define DZ_CC_ERR_STATUS_MASK          0x000000FFu

/* ERR_ADDR_HI */
#define DZ_CC_ERR_ADDR_HI_SHIFT        0u
#define DZ_CC_ERR_ADDR_HI_MASK         0x00FFFFFFu

/* ERR_SYNDROME */
#define DZ_CC_ERR_SYNDROME_SHIFT       0u
#define DZ_CC_ERR_SYNDROME_MASK        0x0000FFFFu

/* ERR_TYPE */
#define DZ_CC_ERR_TYPE_CLASS_SHIFT     0u
#define DZ_CC_ERR_TYPE_CLASS_MASK      0x00000007u
#define DZ_CC_ERR_TYPE_SOURCE_SHIFT    4u
#define DZ_CC_ERR_TYPE_SOURCE_MASK     0x00000070u
#define DZ_CC_ERR_TYPE_VALID_SHIFT     31u
#define DZ_CC_ERR_TYPE_VALID_MASK      0x80000000u

/* ERR_TYPE.SOURCE values */
#define DZ_CC_SRC_LOAD                 0u
#define DZ_CC_SRC_STORE                1u
#define DZ_CC_SRC_SNOOP                2u
#define DZ_CC_SRC_SCRUB                3u
#define DZ_CC_SRC_FILL                 4u
#define DZ_CC_SRC_WRITEBACK            5u
#define DZ_CC_SRC_MAINT                6u
#define DZ_CC_SRC_INNER                7u

/* CE_COUNT, any write clears */
#define DZ_CC_CE_COUNT_SHIFT           0u
#define DZ_CC_CE_COUNT_MASK            0x0000FFFFu

/* SCRUB_INTERVAL */
#define DZ_CC_SCRUB_INTERVAL_SHIFT     0u
#define DZ_CC_SCRUB_INTERVAL_MASK      0x00FFFFFFu
#define DZ_CC_SCRUB_INTERVAL_RESET     0x00001000u

/* PF_CTRL */
#define DZ_CC_PF_CTRL_STREAMS_SHIFT    0u
#define DZ_CC_PF_CTRL_STREAMS_MASK     0x0000001Fu
#define DZ_CC_PF_CTRL_DEGREE_SHIFT     8u
#define DZ_CC_PF_CTRL_DEGREE_MASK      0x00000F00u
#define DZ_CC_PF_CTRL_DISTANCE_SHIFT   16u
#define DZ_CC_PF_CTRL_DISTANCE_MASK    0x00FF0000u

/* LR_WINDOW */
#define DZ_CC_LR_WINDOW_SHIFT          0u
#define DZ_CC_LR_WINDOW_MASK           0x000000FFu
#define DZ_CC_LR_WINDOW_RESET          0x00000010u

/* CONFIG0 */
#define DZ_CC_CONFIG0_WAYS_SHIFT       0u
#define DZ_CC_CONFIG0_WAYS_MASK        0x0000001Fu
#define DZ_CC_CONFIG0_SETS_LOG2_SHIFT  8u
#define DZ_CC_CONFIG0_SETS_LOG2_MASK   0x00000F00u
#define DZ_CC_CONFIG0_LINE_LOG2_SHIFT  12u
#define DZ_CC_CONFIG0_LINE_LOG2_MASK   0x0000F000u
#define DZ_CC_CONFIG0_MSHRS_SHIFT      16u
#define DZ_CC_CONFIG0_MSHRS_MASK       0x003F0000u
#define DZ_CC_CONFIG0_VARIANT_SHIFT    24u
#define DZ_CC_CONFIG0_VARIANT_MASK     0x01000000u

/* CONFIG1 */
#define DZ_CC_CONFIG1_ACE_LOG2_SHIFT   0u
#define DZ_CC_CONFIG1_ACE_LOG2_MASK    0x0000000Fu
#define DZ_CC_CONFIG1_CORE_LOG2_SHIFT  4u
#define DZ_CC_CONFIG1_CORE_LOG2_MASK   0x000000F0u
#define DZ_CC_CONFIG1_PA_BITS_SHIFT    8u
#define DZ_CC_CONFIG1_PA_BITS_MASK     0x00003F00u

#endif /* DZ_CC_REGS_H */
