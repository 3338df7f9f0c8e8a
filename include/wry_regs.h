/* =============================================================================
 * wry_regs.h : Wryneck-PF register map for software
 * ============================================================================= */

#ifndef WRY_REGS_H
#define WRY_REGS_H

/* -----------------------------------------------------------------------------
 * Offsets
 * ----------------------------------------------------------------------------- */
#define WRY_ID                    0x000u
#define WRY_CTRL                  0x004u
#define WRY_METHOD                0x008u
#define WRY_FILTER                0x00Cu
#define WRY_EPOCH_LEN             0x010u
#define WRY_DECAY                 0x014u
#define WRY_ISSUE                 0x018u
#define WRY_THROTTLE              0x01Cu
#define WRY_STATUS                0x020u
#define WRY_IRQ_STATUS            0x024u
#define WRY_IRQ_ENABLE            0x028u
#define WRY_CMD                   0x02Cu
#define WRY_BUILD                 0x030u
#define WRY_VERSION               0x034u
#define WRY_PART_BASE_LO(p)       (0x040u + 0x10u * (p))
#define WRY_PART_BASE_HI(p)       (0x044u + 0x10u * (p))
#define WRY_PART_CFG(p)           (0x048u + 0x10u * (p))
#define WRY_PMU(n)                (0x100u + 0x4u * (n))
#define WRY_PMU_CTRL              0x1FCu

#define WRY_NUM_PART              4u
#define WRY_NUM_PMU               52u
#define WRY_PMU_XLAT_FIRST        64u
#define WRY_NUM_PMU_XLAT          16u

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define WRY_ID_VALUE              0x57525950u
#define WRY_VERSION_VALUE         0x00000101u
#define WRY_CTRL_RESET            0x00000038u
#define WRY_METHOD_RESET          0x00422244u
#define WRY_FILTER_RESET          0x00002000u
#define WRY_EPOCH_LEN_RESET       0x00004000u
#define WRY_DECAY_RESET           0x00000006u
#define WRY_ISSUE_RESET           0x00104010u
#define WRY_THROTTLE_RESET        0x00000312u
#define WRY_STATUS_RESET          0x00040004u
#define WRY_IRQ_STATUS_RESET      0x00000000u
#define WRY_IRQ_ENABLE_RESET      0x00000000u
#define WRY_PART_BASE_LO_RESET    0x00000000u
#define WRY_PART_BASE_HI_RESET    0x00000000u
#define WRY_PART_CFG_RESET        0x00001200u

/* -----------------------------------------------------------------------------
 * CTRL
 * ----------------------------------------------------------------------------- */
#define WRY_CTRL_ENABLE_SHIFT         0u
#define WRY_CTRL_ENABLE_MASK          0x00000001u
#define WRY_CTRL_SECURE_TRAIN_SHIFT   1u
#define WRY_CTRL_SECURE_TRAIN_MASK    0x00000002u
#define WRY_CTRL_ORDER_CTX_SHIFT      2u
#define WRY_CTRL_ORDER_CTX_MASK       0x00000004u
#define WRY_CTRL_MDPF_EN_SHIFT        3u
#define WRY_CTRL_MDPF_EN_MASK         0x00000008u
#define WRY_CTRL_PROBE_EN_SHIFT       4u
#define WRY_CTRL_PROBE_EN_MASK        0x00000010u
#define WRY_CTRL_THROTTLE_EN_SHIFT    5u
#define WRY_CTRL_THROTTLE_EN_MASK     0x00000020u
#define WRY_CTRL_XLAT_EN_SHIFT        6u
#define WRY_CTRL_XLAT_EN_MASK         0x00000040u

/* -----------------------------------------------------------------------------
 * METHOD
 * ----------------------------------------------------------------------------- */
#define WRY_METHOD_HIST_SHIFT         0u
#define WRY_METHOD_HIST_MASK          0x0000000Fu
#define WRY_METHOD_SPARSITY_SHIFT     4u
#define WRY_METHOD_SPARSITY_MASK      0x000000F0u
#define WRY_METHOD_BATCH_SHIFT        8u
#define WRY_METHOD_BATCH_MASK         0x00000700u
#define WRY_METHOD_DEGREE_SHIFT       12u
#define WRY_METHOD_DEGREE_MASK        0x00007000u
#define WRY_METHOD_THIN_FRAC_SHIFT    16u
#define WRY_METHOD_THIN_FRAC_MASK     0x00070000u
#define WRY_METHOD_PRUNE_LIMIT_SHIFT  20u
#define WRY_METHOD_PRUNE_LIMIT_MASK   0x00F00000u

#define WRY_METHOD_HIST_MIN           1u
#define WRY_METHOD_HIST_MAX           8u
#define WRY_METHOD_SPARSITY_MIN       1u
#define WRY_METHOD_SPARSITY_MAX       15u
#define WRY_METHOD_BATCH_MIN          1u
#define WRY_METHOD_BATCH_MAX          4u
#define WRY_METHOD_DEGREE_MIN         1u
#define WRY_METHOD_DEGREE_MAX         4u
#define WRY_METHOD_PRUNE_LIMIT_MIN    1u
#define WRY_METHOD_PRUNE_LIMIT_MAX    11u

/* -----------------------------------------------------------------------------
 * FILTER, EPOCH_LEN, DECAY
 * ----------------------------------------------------------------------------- */
#define WRY_FILTER_ROTATE_SHIFT       0u
#define WRY_FILTER_ROTATE_MASK        0x0000FFFFu
#define WRY_EPOCH_LEN_SHIFT           0u
#define WRY_EPOCH_LEN_MASK            0x00FFFFFFu
#define WRY_DECAY_SHIFT_SHIFT         0u
#define WRY_DECAY_SHIFT_MASK          0x0000001Fu

/* -----------------------------------------------------------------------------
 * ISSUE
 * ----------------------------------------------------------------------------- */
#define WRY_ISSUE_CREDITS_SHIFT       0u
#define WRY_ISSUE_CREDITS_MASK        0x0000001Fu
#define WRY_ISSUE_STALE_LIMIT_SHIFT   8u
#define WRY_ISSUE_STALE_LIMIT_MASK    0x0000FF00u
#define WRY_ISSUE_MDPF_WAIT_SHIFT     16u
#define WRY_ISSUE_MDPF_WAIT_MASK      0x00FF0000u

#define WRY_ISSUE_CREDITS_MIN         1u
#define WRY_ISSUE_CREDITS_MAX         31u
#define WRY_ISSUE_MDPF_WAIT_MIN       1u

/* -----------------------------------------------------------------------------
 * THROTTLE, in eighths
 * ----------------------------------------------------------------------------- */
#define WRY_THROTTLE_ACC_LOW_SHIFT    0u
#define WRY_THROTTLE_ACC_LOW_MASK     0x0000000Fu
#define WRY_THROTTLE_MATCH_LOW_SHIFT  4u
#define WRY_THROTTLE_MATCH_LOW_MASK   0x000000F0u
#define WRY_THROTTLE_MATCH_HIGH_SHIFT 8u
#define WRY_THROTTLE_MATCH_HIGH_MASK  0x00000F00u

/* -----------------------------------------------------------------------------
 * STATUS
 * ----------------------------------------------------------------------------- */
#define WRY_STATUS_SAMPLED_SHIFT      0u
#define WRY_STATUS_SAMPLED_MASK       0x00000001u
#define WRY_STATUS_DEGREE_SHIFT       1u
#define WRY_STATUS_DEGREE_MASK        0x0000000Eu
#define WRY_STATUS_ENABLED_SHIFT      4u
#define WRY_STATUS_ENABLED_MASK       0x000000F0u
#define WRY_STATUS_BUSY_SHIFT         8u
#define WRY_STATUS_BUSY_MASK          0x00000F00u
#define WRY_STATUS_ERROR_SHIFT        12u
#define WRY_STATUS_ERROR_MASK         0x0000F000u
#define WRY_STATUS_CMD_BUSY_SHIFT     16u
#define WRY_STATUS_CMD_BUSY_MASK      0x00010000u
#define WRY_STATUS_XLAT_DEGREE_SHIFT  17u
#define WRY_STATUS_XLAT_DEGREE_MASK   0x000E0000u

/* -----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------- */
#define WRY_IRQ_WALK_DONE_SHIFT       0u
#define WRY_IRQ_WALK_DONE_MASK        0x0000000Fu
#define WRY_IRQ_BUS_ERR_SHIFT         4u
#define WRY_IRQ_BUS_ERR_MASK          0x000000F0u
#define WRY_IRQ_WALK_DONE(p)          (0x1u << (WRY_IRQ_WALK_DONE_SHIFT + (p)))
#define WRY_IRQ_BUS_ERR(p)            (0x1u << (WRY_IRQ_BUS_ERR_SHIFT + (p)))

/* -----------------------------------------------------------------------------
 * CMD
 * ----------------------------------------------------------------------------- */
#define WRY_CMD_PART_SHIFT            0u
#define WRY_CMD_PART_MASK             0x00000003u
#define WRY_CMD_KIND_SHIFT            2u
#define WRY_CMD_KIND_MASK             0x0000000Cu
#define WRY_CMD_KIND_FLUSH            1u
#define WRY_CMD_KIND_INVALIDATE       2u

/* -----------------------------------------------------------------------------
 * BUILD
 * ----------------------------------------------------------------------------- */
#define WRY_BUILD_MDPF_MASK           0x00000001u
#define WRY_BUILD_THIN_MASK           0x00000002u
#define WRY_BUILD_DECAY_MASK          0x00000004u
#define WRY_BUILD_PROBE_MASK          0x00000008u
#define WRY_BUILD_VOTE_MASK           0x00000010u

/* -----------------------------------------------------------------------------
 * VERSION
 * ----------------------------------------------------------------------------- */
#define WRY_VERSION_MINOR_SHIFT       0u
#define WRY_VERSION_MINOR_MASK        0x000000FFu
#define WRY_VERSION_MAJOR_SHIFT       8u
#define WRY_VERSION_MAJOR_MASK        0x0000FF00u

/* -----------------------------------------------------------------------------
 * Partitions
 * ----------------------------------------------------------------------------- */
#define WRY_PART_BASE_LO_SHIFT        6u
#define WRY_PART_BASE_LO_MASK         0xFFFFFFC0u
#define WRY_PART_BASE_HI_SHIFT        0u
#define WRY_PART_BASE_HI_MASK         0x00000FFFu
#define WRY_PART_CFG_ENABLE_SHIFT     0u
#define WRY_PART_CFG_ENABLE_MASK      0x00000001u
#define WRY_PART_CFG_SIZE_SHIFT       8u
#define WRY_PART_CFG_SIZE_MASK        0x00001F00u
#define WRY_PART_CFG_SIZE_MAX         18u

/* -----------------------------------------------------------------------------
 * PMU_CTRL
 * ----------------------------------------------------------------------------- */
#define WRY_PMU_CTRL_CLEAR_MASK       0x00000001u

/* -----------------------------------------------------------------------------
 * PMU counter indices
 * ----------------------------------------------------------------------------- */
#define WRY_PMU_EV_ACCEPTED           0u
#define WRY_PMU_EV_DROP_FULL          1u
#define WRY_PMU_EV_FILT_DISABLED      2u
#define WRY_PMU_EV_FILT_SECURE        3u
#define WRY_PMU_SHED_PREDICT          4u
#define WRY_PMU_EV_FILT_RESERVED      5u
#define WRY_PMU_EV_FEEDBACK           6u
#define WRY_PMU_EV_TRAINED            7u
#define WRY_PMU_KEYS                  8u
#define WRY_PMU_KEYS_NEW              9u
#define WRY_PMU_PREDICTS              10u
#define WRY_PMU_TRAININGS             11u
#define WRY_PMU_PC_ALLOC              12u
#define WRY_PMU_PREDICT_HIT           13u
#define WRY_PMU_PREDICT_MISS          14u
#define WRY_PMU_TRAIN_HIT             15u
#define WRY_PMU_TRAIN_MISS            16u
#define WRY_PMU_MDPF_HIT              17u
#define WRY_PMU_MDPF_MISS             18u
#define WRY_PMU_MDPF_DROP_MSHR        19u
#define WRY_PMU_FILLS                 20u
#define WRY_PMU_WRITEBACKS            21u
#define WRY_PMU_DATA_ACCESS           22u
#define WRY_PMU_FENCED_DISCARD        23u
#define WRY_PMU_UPD_CHANGED           24u
#define WRY_PMU_UPD_UNCHANGED         25u
#define WRY_PMU_UPD_DISCARDED         26u
#define WRY_PMU_UPD_INS_DROPPED       27u
#define WRY_PMU_UPD_THINNED           28u
#define WRY_PMU_UPD_PRUNED            29u
#define WRY_PMU_MERGE_DONE            30u
#define WRY_PMU_MERGE_STALE           31u
#define WRY_PMU_BATCHES               32u
#define WRY_PMU_PF_CANDIDATES         33u
#define WRY_PMU_PF_RECENT             34u
#define WRY_PMU_PF_DROP_FULL          35u
#define WRY_PMU_PF_DROP_PROBE         36u
#define WRY_PMU_PF_DROP_STALE         37u
#define WRY_PMU_PF_ISSUED             38u
#define WRY_PMU_MDPF_SENT             39u
#define WRY_PMU_MDPF_DROP_WAIT        40u
#define WRY_PMU_DRAM_READ_BYTES       41u
#define WRY_PMU_DRAM_WRITE_BYTES      42u
#define WRY_PMU_BUS_ERRORS            43u
#define WRY_PMU_PF_USEFUL             44u
#define WRY_PMU_PF_LATE               45u
#define WRY_PMU_PF_UNUSED             46u
#define WRY_PMU_MODE_CHANGES          47u
#define WRY_PMU_SHED_TRAIN            48u
#define WRY_PMU_WB_DISCARD            49u
#define WRY_PMU_SHED_TRAIN_NEW        50u
#define WRY_PMU_SHED_BATCH            51u
#define WRY_PMU_XLAT_EV_ACCEPTED      64u
#define WRY_PMU_XLAT_EV_FILT_RESERVED 65u
#define WRY_PMU_XLAT_EV_FILT_OFF      66u
#define WRY_PMU_XLAT_EV_DROP_FULL     67u
#define WRY_PMU_XLAT_EV_FEEDBACK      68u
#define WRY_PMU_XLAT_EV_FILT_DISABLED 69u
#define WRY_PMU_XLAT_EV_FILT_SECURE   70u
#define WRY_PMU_XLAT_EV_TRAINED       71u
#define WRY_PMU_XLAT_PF_CANDIDATES    72u
#define WRY_PMU_XLAT_PF_RECENT        73u
#define WRY_PMU_XLAT_PF_DROP_FULL     74u
#define WRY_PMU_XLAT_PF_DROP_STALE    75u
#define WRY_PMU_XLAT_PF_ISSUED        76u
#define WRY_PMU_XLAT_PF_USEFUL        77u
#define WRY_PMU_XLAT_PF_LATE          78u
#define WRY_PMU_XLAT_SHARE_SHED       79u

#endif /* WRY_REGS_H */
