/* Luskentyre-MCFE register map */

#ifndef LMF_REGS_H
#define LMF_REGS_H

/* Identification */
#define LMF_ID_OFFSET                    0x000u
#define LMF_ID_VALUE                     0x4C4D4645u

#define LMF_VERSION_OFFSET               0x004u
#define LMF_VERSION_VALUE                0x00020002u
#define LMF_VERSION_MINOR_SHIFT          0u
#define LMF_VERSION_MINOR_MASK           0x0000FFFFu
#define LMF_VERSION_MAJOR_SHIFT          16u
#define LMF_VERSION_MAJOR_MASK           0xFFFF0000u

#define LMF_BUILD_OFFSET                 0x008u
#define LMF_BUILD_COH_SHIFT              0u
#define LMF_BUILD_COH_MASK               0x00000001u
#define LMF_BUILD_FWD_SHIFT              1u
#define LMF_BUILD_FWD_MASK               0x00000002u
#define LMF_BUILD_QOS_SHIFT              2u
#define LMF_BUILD_QOS_MASK               0x00000004u

/* Control and status */
#define LMF_CTRL_OFFSET                  0x010u
#define LMF_CTRL_QUIESCE_SHIFT           0u
#define LMF_CTRL_QUIESCE_MASK            0x00000001u

#define LMF_STATUS_OFFSET                0x014u
#define LMF_STATUS_IDLE_SHIFT            0u
#define LMF_STATUS_IDLE_MASK             0x00000001u
#define LMF_STATUS_MODE_SHIFT            8u
#define LMF_STATUS_MODE_MASK             0x00000300u

#define LMF_OCC0_OFFSET                  0x018u
#define LMF_OCC1_OFFSET                  0x01Cu
#define LMF_OCC_COH_SHIFT                0u
#define LMF_OCC_COH_MASK                 0x0000007Fu
#define LMF_OCC_RT_SHIFT                 8u
#define LMF_OCC_RT_MASK                  0x00007F00u
#define LMF_OCC_BE_SHIFT                 16u
#define LMF_OCC_BE_MASK                  0x007F0000u
#define LMF_OCC_WR_SHIFT                 24u
#define LMF_OCC_WR_MASK                  0x7F000000u

/* Errors and interrupt; IRQ_ENABLE has the ERR_STATUS layout */
#define LMF_ERR_STATUS_OFFSET            0x020u
#define LMF_IRQ_ENABLE_OFFSET            0x024u
#define LMF_ERR_BURST_SHIFT              0u
#define LMF_ERR_BURST_MASK               0x00000001u
#define LMF_ERR_DECODE_SHIFT             1u
#define LMF_ERR_DECODE_MASK              0x00000002u
#define LMF_ERR_WLAST_SHIFT              2u
#define LMF_ERR_WLAST_MASK               0x00000004u
#define LMF_ERR_RETURN_SHIFT             3u
#define LMF_ERR_RETURN_MASK              0x00000008u
#define LMF_ERR_COH_CREDIT_SHIFT         4u
#define LMF_ERR_COH_CREDIT_MASK          0x00000010u
#define LMF_ERR_COH_DECODE_SHIFT         5u
#define LMF_ERR_COH_DECODE_MASK          0x00000020u
#define LMF_ERR_REFUSED_SHIFT            6u
#define LMF_ERR_REFUSED_MASK             0x00000040u
#define LMF_ERR_UNMAPPED_SHIFT           7u
#define LMF_ERR_UNMAPPED_MASK            0x00000080u
#define LMF_ERR_MANAGE_SHIFT             8u
#define LMF_ERR_MANAGE_MASK              0x00000100u
#define LMF_ERR_ALL_MASK                 0x000001FFu

#define LMF_ERR_INFO_OFFSET              0x028u
#define LMF_ERR_INFO_SOURCE_SHIFT        0u
#define LMF_ERR_INFO_SOURCE_MASK         0x00000007u
#define LMF_ERR_INFO_KIND_SHIFT          8u
#define LMF_ERR_INFO_KIND_MASK           0x00000F00u
#define LMF_ERR_INFO_OVERFLOW_SHIFT      16u
#define LMF_ERR_INFO_OVERFLOW_MASK       0x00010000u

#define LMF_ERR_SOURCE_AXI0              0u
#define LMF_ERR_SOURCE_AXI1              1u
#define LMF_ERR_SOURCE_AXI2              2u
#define LMF_ERR_SOURCE_COH               3u
#define LMF_ERR_SOURCE_BACK_END          4u
#define LMF_ERR_SOURCE_APB               5u
#define LMF_ERR_SOURCE_SUBCH0            6u
#define LMF_ERR_SOURCE_SUBCH1            7u

#define LMF_ERR_ADDR_LO_OFFSET           0x02Cu
#define LMF_ERR_ADDR_LO_ADDR_SHIFT       0u
#define LMF_ERR_ADDR_LO_ADDR_MASK        0xFFFFFFFFu
#define LMF_ERR_ADDR_HI_OFFSET           0x030u
#define LMF_ERR_ADDR_HI_ADDR_SHIFT       0u
#define LMF_ERR_ADDR_HI_ADDR_MASK        0x000000FFu

/* Address map (protected) */
#define LMF_MAP_SEL_OFFSET               0x100u
#define LMF_MAP_SEL_SUBCH_SHIFT          0u
#define LMF_MAP_SEL_SUBCH_MASK           0x0000003Fu
#define LMF_MAP_SEL_RANK_SHIFT           8u
#define LMF_MAP_SEL_RANK_MASK            0x00003F00u
#define LMF_MAP_SEL_BANK0_SHIFT          16u
#define LMF_MAP_SEL_BANK0_MASK           0x003F0000u
#define LMF_MAP_SEL_BANK1_SHIFT          24u
#define LMF_MAP_SEL_BANK1_MASK           0x3F000000u

#define LMF_MAP_BG_SEL_OFFSET            0x104u
#define LMF_MAP_BG_SEL_BG0_SHIFT         0u
#define LMF_MAP_BG_SEL_BG0_MASK          0x0000003Fu
#define LMF_MAP_BG_SEL_BG1_SHIFT         8u
#define LMF_MAP_BG_SEL_BG1_MASK          0x00003F00u
#define LMF_MAP_BG_SEL_BG2_SHIFT         16u
#define LMF_MAP_BG_SEL_BG2_MASK          0x003F0000u
#define LMF_MAP_BG_SEL_ROW_BITS_SHIFT    24u
#define LMF_MAP_BG_SEL_ROW_BITS_MASK     0x1F000000u

#define LMF_MAP_COL0_OFFSET              0x108u
#define LMF_MAP_COL0_COL0_SHIFT          0u
#define LMF_MAP_COL0_COL0_MASK           0x0000003Fu
#define LMF_MAP_COL0_COL1_SHIFT          8u
#define LMF_MAP_COL0_COL1_MASK           0x00003F00u
#define LMF_MAP_COL0_COL2_SHIFT          16u
#define LMF_MAP_COL0_COL2_MASK           0x003F0000u
#define LMF_MAP_COL0_COL3_SHIFT          24u
#define LMF_MAP_COL0_COL3_MASK           0x3F000000u

#define LMF_MAP_COL1_OFFSET              0x10Cu
#define LMF_MAP_COL1_COL4_SHIFT          0u
#define LMF_MAP_COL1_COL4_MASK           0x0000003Fu
#define LMF_MAP_COL1_COL5_SHIFT          8u
#define LMF_MAP_COL1_COL5_MASK           0x00003F00u

#define LMF_MAP_BG_HASH0_OFFSET          0x110u
#define LMF_MAP_BG_HASH1_OFFSET          0x114u
#define LMF_MAP_BG_HASH2_OFFSET          0x118u
#define LMF_MAP_BANK_HASH0_OFFSET        0x11Cu
#define LMF_MAP_BANK_HASH1_OFFSET        0x120u
#define LMF_MAP_HASH_ROWS_SHIFT          0u
#define LMF_MAP_HASH_ROWS_MASK           0x0003FFFFu

/* Admission (protected) */
#define LMF_ADM_RESERVE_OFFSET           0x140u
#define LMF_ADM_RESERVE_COH_SHIFT        0u
#define LMF_ADM_RESERVE_COH_MASK         0x0000007Fu
#define LMF_ADM_RESERVE_RT_SHIFT         8u
#define LMF_ADM_RESERVE_RT_MASK          0x00007F00u
#define LMF_ADM_RESERVE_BE_SHIFT         16u
#define LMF_ADM_RESERVE_BE_MASK          0x007F0000u
#define LMF_ADM_RESERVE_WR_SHIFT         24u
#define LMF_ADM_RESERVE_WR_MASK          0x7F000000u

#define LMF_ADM_ALPHA_OFFSET             0x144u
#define LMF_ADM_ALPHA_COH_SHIFT          0u
#define LMF_ADM_ALPHA_COH_MASK           0x00000007u
#define LMF_ADM_ALPHA_RT_SHIFT           8u
#define LMF_ADM_ALPHA_RT_MASK            0x00000700u
#define LMF_ADM_ALPHA_BE_SHIFT           16u
#define LMF_ADM_ALPHA_BE_MASK            0x00070000u
#define LMF_ADM_ALPHA_WR_SHIFT           24u
#define LMF_ADM_ALPHA_WR_MASK            0x07000000u

#define LMF_ADM_ROB_RESERVE_OFFSET       0x148u
#define LMF_ADM_ROB_RESERVE_PORT0_SHIFT  0u
#define LMF_ADM_ROB_RESERVE_PORT0_MASK   0x0000007Fu
#define LMF_ADM_ROB_RESERVE_PORT1_SHIFT  8u
#define LMF_ADM_ROB_RESERVE_PORT1_MASK   0x00007F00u
#define LMF_ADM_ROB_RESERVE_PORT2_SHIFT  16u
#define LMF_ADM_ROB_RESERVE_PORT2_MASK   0x007F0000u

#define LMF_ADM_BANK_QUEUE_OFFSET        0x14Cu
#define LMF_ADM_BANK_QUEUE_MAX_SHIFT     0u
#define LMF_ADM_BANK_QUEUE_MAX_MASK      0x0000003Fu

#define LMF_ADM_WEIGHT_OFFSET            0x150u
#define LMF_ADM_WEIGHT_PORT0_SHIFT       0u
#define LMF_ADM_WEIGHT_PORT0_MASK        0x0000000Fu
#define LMF_ADM_WEIGHT_PORT1_SHIFT       8u
#define LMF_ADM_WEIGHT_PORT1_MASK        0x00000F00u
#define LMF_ADM_WEIGHT_PORT2_SHIFT       16u
#define LMF_ADM_WEIGHT_PORT2_MASK        0x000F0000u

#define LMF_ADM_ROB_CAP_OFFSET           0x154u
#define LMF_ADM_ROB_CAP_PORT0_SHIFT      0u
#define LMF_ADM_ROB_CAP_PORT0_MASK       0x0000007Fu
#define LMF_ADM_ROB_CAP_PORT1_SHIFT      8u
#define LMF_ADM_ROB_CAP_PORT1_MASK       0x00007F00u
#define LMF_ADM_ROB_CAP_PORT2_SHIFT      16u
#define LMF_ADM_ROB_CAP_PORT2_MASK       0x007F0000u

/* Scheduler (protected) */
#define LMF_SCH_WATERMARK_OFFSET         0x160u
#define LMF_SCH_WATERMARK_WRITE_HIGH_SHIFT 0u
#define LMF_SCH_WATERMARK_WRITE_HIGH_MASK  0x0000007Fu
#define LMF_SCH_WATERMARK_WRITE_LOW_SHIFT  8u
#define LMF_SCH_WATERMARK_WRITE_LOW_MASK   0x00007F00u
#define LMF_SCH_WATERMARK_MIN_BATCH_SHIFT  16u
#define LMF_SCH_WATERMARK_MIN_BATCH_MASK   0x007F0000u

#define LMF_SCH_TIMEOUT_OFFSET           0x164u
#define LMF_SCH_TIMEOUT_MODE_TIMEOUT_SHIFT 0u
#define LMF_SCH_TIMEOUT_MODE_TIMEOUT_MASK  0x000003FFu
#define LMF_SCH_TIMEOUT_WAIT_LIMIT_SHIFT   16u
#define LMF_SCH_TIMEOUT_WAIT_LIMIT_MASK    0x0FFF0000u

#define LMF_SCH_BANK_OFFSET              0x168u
#define LMF_SCH_BANK_BANK_GAP_SHIFT      0u
#define LMF_SCH_BANK_BANK_GAP_MASK       0x0000000Fu
#define LMF_SCH_BANK_STARVE_THRESHOLD_SHIFT 8u
#define LMF_SCH_BANK_STARVE_THRESHOLD_MASK  0x0000FF00u
#define LMF_SCH_BANK_REFRESH_AWARE_SHIFT 16u
#define LMF_SCH_BANK_REFRESH_AWARE_MASK  0x00010000u
#define LMF_SCH_BANK_HOLD_LIMIT_SHIFT    24u
#define LMF_SCH_BANK_HOLD_LIMIT_MASK     0xFF000000u

/* Ports and QoS (protected) */
#define LMF_QOS_RT_LEVEL_OFFSET          0x180u
#define LMF_QOS_RT_LEVEL_PORT0_SHIFT     0u
#define LMF_QOS_RT_LEVEL_PORT0_MASK      0x0000000Fu
#define LMF_QOS_RT_LEVEL_PORT1_SHIFT     8u
#define LMF_QOS_RT_LEVEL_PORT1_MASK      0x00000F00u
#define LMF_QOS_RT_LEVEL_PORT2_SHIFT     16u
#define LMF_QOS_RT_LEVEL_PORT2_MASK      0x000F0000u

#define LMF_QOS_RATE_OFFSET              0x184u
#define LMF_QOS_RATE_PORT0_SHIFT         0u
#define LMF_QOS_RATE_PORT0_MASK          0x000000FFu
#define LMF_QOS_RATE_PORT1_SHIFT         8u
#define LMF_QOS_RATE_PORT1_MASK          0x0000FF00u
#define LMF_QOS_RATE_PORT2_SHIFT         16u
#define LMF_QOS_RATE_PORT2_MASK          0x00FF0000u

#define LMF_QOS_BURST_OFFSET             0x188u
#define LMF_QOS_BURST_PORT0_SHIFT        0u
#define LMF_QOS_BURST_PORT0_MASK         0x000000FFu
#define LMF_QOS_BURST_PORT1_SHIFT        8u
#define LMF_QOS_BURST_PORT1_MASK         0x0000FF00u
#define LMF_QOS_BURST_PORT2_SHIFT        16u
#define LMF_QOS_BURST_PORT2_MASK         0x00FF0000u

#define LMF_QOS_TICK_OFFSET              0x18Cu
#define LMF_QOS_TICK_PRESCALE_SHIFT      0u
#define LMF_QOS_TICK_PRESCALE_MASK       0x000000FFu

#define LMF_QOS_LATENCY_OFFSET           0x190u
#define LMF_QOS_LATENCY_COH_SHIFT        0u
#define LMF_QOS_LATENCY_COH_MASK         0x000000FFu
#define LMF_QOS_LATENCY_RT_SHIFT         8u
#define LMF_QOS_LATENCY_RT_MASK          0x0000FF00u
#define LMF_QOS_LATENCY_BE_SHIFT         16u
#define LMF_QOS_LATENCY_BE_MASK          0x00FF0000u
#define LMF_QOS_LATENCY_WR_SHIFT         24u
#define LMF_QOS_LATENCY_WR_MASK          0xFF000000u

/* Reserved, read as zero */
#define LMF_QOS_RSVD_FIRST_OFFSET        0x194u
#define LMF_QOS_RSVD_LAST_OFFSET         0x1BCu

/* Activation tracking (RH_CTRL, RH_RAA and RH_DEC protected) */
#define LMF_RH_CTRL_OFFSET               0x1C0u
#define LMF_RH_CTRL_RESET                0x00000000u
#define LMF_RH_CTRL_ENABLE_SHIFT         0u
#define LMF_RH_CTRL_ENABLE_MASK          0x00000001u
#define LMF_RH_CTRL_NAME_ENABLE_SHIFT    1u
#define LMF_RH_CTRL_NAME_ENABLE_MASK     0x00000002u

#define LMF_RH_RAA_OFFSET                0x1C4u
#define LMF_RH_RAA_RESET                 0x00C00040u
#define LMF_RH_RAA_RAAIMT_SHIFT          0u
#define LMF_RH_RAA_RAAIMT_MASK           0x000003FFu
#define LMF_RH_RAA_RAAMMT_SHIFT          16u
#define LMF_RH_RAA_RAAMMT_MASK           0x03FF0000u

#define LMF_RH_DEC_OFFSET                0x1C8u
#define LMF_RH_DEC_RESET                 0x00040020u
#define LMF_RH_DEC_REF_DEC_SHIFT         0u
#define LMF_RH_DEC_REF_DEC_MASK          0x000003FFu
#define LMF_RH_DEC_ROW_MIN_SHIFT         16u
#define LMF_RH_DEC_ROW_MIN_MASK          0x03FF0000u

#define LMF_RH_REQUESTS_OFFSET           0x1CCu
#define LMF_RH_HOLD_OFFSET               0x1D0u
#define LMF_RH_COUNT_SUBCH0_SHIFT        0u
#define LMF_RH_COUNT_SUBCH0_MASK         0x0000FFFFu
#define LMF_RH_COUNT_SUBCH1_SHIFT        16u
#define LMF_RH_COUNT_SUBCH1_MASK         0xFFFF0000u

#endif /* LMF_REGS_H */
