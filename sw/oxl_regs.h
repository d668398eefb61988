/* Oxlip-DMC register map: byte offsets in the APB window, field shifts, masks and reset values */
#ifndef OXL_REGS_H
#define OXL_REGS_H

#define OXL_FIELD(reg, field, value) \
  ((((unsigned int)(value)) << OXL_##reg##_##field##_SHIFT) & OXL_##reg##_##field##_MASK)
#define OXL_FIELD_GET(reg, field, word) \
  ((((unsigned int)(word)) & OXL_##reg##_##field##_MASK) >> OXL_##reg##_##field##_SHIFT)

/* Identification */
#define OXL_ID                             0x000u
#define OXL_ID_RESET                       0x4F584C31u

/* Control */
#define OXL_CTRL                           0x004u
#define OXL_CTRL_RESET                     0x000001BDu
#define OXL_CTRL_REF_ENABLE_SHIFT          0
#define OXL_CTRL_REF_ENABLE_MASK           0x00000001u
#define OXL_CTRL_REF_SAME_BANK_SHIFT       1
#define OXL_CTRL_REF_SAME_BANK_MASK        0x00000002u
#define OXL_CTRL_RFM_ENABLE_SHIFT          2
#define OXL_CTRL_RFM_ENABLE_MASK           0x00000004u
#define OXL_CTRL_DRFM_ENABLE_SHIFT         3
#define OXL_CTRL_DRFM_ENABLE_MASK          0x00000008u
#define OXL_CTRL_SAMPLER_ENABLE_SHIFT      4
#define OXL_CTRL_SAMPLER_ENABLE_MASK       0x00000010u
#define OXL_CTRL_BL_ENABLE_SHIFT           5
#define OXL_CTRL_BL_ENABLE_MASK            0x00000020u
#define OXL_CTRL_PATROL_ENABLE_SHIFT       6
#define OXL_CTRL_PATROL_ENABLE_MASK        0x00000040u
#define OXL_CTRL_DEMAND_ENABLE_SHIFT       7
#define OXL_CTRL_DEMAND_ENABLE_MASK        0x00000080u
#define OXL_CTRL_AUTO_MARK_ENABLE_SHIFT    8
#define OXL_CTRL_AUTO_MARK_ENABLE_MASK     0x00000100u
#define OXL_CTRL_SCHED_ENABLE_SHIFT        9
#define OXL_CTRL_SCHED_ENABLE_MASK         0x00000200u

/* Status */
#define OXL_STATUS                         0x008u
#define OXL_STATUS_HOST_IDLE_SHIFT         0
#define OXL_STATUS_HOST_IDLE_MASK          0x00000001u
#define OXL_STATUS_DRAIN_MODE_SHIFT        1
#define OXL_STATUS_DRAIN_MODE_MASK         0x00000002u
#define OXL_STATUS_COMMIT_BUSY_SHIFT       2
#define OXL_STATUS_COMMIT_BUSY_MASK        0x00000004u
#define OXL_STATUS_SEED_A_ZERO_SHIFT       3
#define OXL_STATUS_SEED_A_ZERO_MASK        0x00000008u
#define OXL_STATUS_SEED_B_ZERO_SHIFT       4
#define OXL_STATUS_SEED_B_ZERO_MASK        0x00000010u
#define OXL_STATUS_REC_OVERFLOW_SHIFT      5
#define OXL_STATUS_REC_OVERFLOW_MASK       0x00000020u
#define OXL_STATUS_BLACKLIST_SHIFT         8
#define OXL_STATUS_BLACKLIST_MASK          0x0000FF00u
#define OXL_STATUS_OWED_R0_SHIFT           16
#define OXL_STATUS_OWED_R0_MASK            0x000F0000u
#define OXL_STATUS_OWED_R1_SHIFT           20
#define OXL_STATUS_OWED_R1_MASK            0x00F00000u
#define OXL_STATUS_RECOVERY_SHIFT          24
#define OXL_STATUS_RECOVERY_MASK           0x01000000u
#define OXL_STATUS_FRT_SATURATED_SHIFT     25
#define OXL_STATUS_FRT_SATURATED_MASK      0x02000000u
#define OXL_STATUS_GUARD_R0_SHIFT          26
#define OXL_STATUS_GUARD_R0_MASK           0x04000000u
#define OXL_STATUS_GUARD_R1_SHIFT          27
#define OXL_STATUS_GUARD_R1_MASK           0x08000000u

/* Timing commit. While COMMIT reads 1, writes to the shadow set, REF_CFG and HIT_LIMIT, and CTRL
 * writes that change REF_ENABLE, REF_SAME_BANK or RFM_ENABLE, get PSLVERR and have no effect.
 * A COMMIT of a shadow set outside the programming limits gets PSLVERR and starts no commit, and
 * so does a REF_CFG, HIT_LIMIT or CTRL write that would take the active set outside them. The
 * limits apply only with refresh enabled (interface specification, Programming limits). */
#define OXL_COMMIT                         0x00Cu
#define OXL_COMMIT_RESET                   0x00000000u
#define OXL_COMMIT_COMMIT_SHIFT            0
#define OXL_COMMIT_COMMIT_MASK             0x00000001u

/* Writes to CTRL, COMMIT, REF_CFG and HIT_LIMIT hold PREADY low this many cycles */
#define OXL_LIMIT_CHECK_WAITS              16u

/* Interrupts; the bit numbers are the same in both registers */
#define OXL_INT_STATUS                     0x010u
#define OXL_INT_STATUS_RESET               0x00000000u
#define OXL_INT_ENABLE                     0x014u
#define OXL_INT_ENABLE_RESET               0x00001FFFu
#define OXL_INT_MASK                       0x00001FFFu
#define OXL_IRQ_AXI_SLVERR                 (1u << 0)
#define OXL_IRQ_AXI_DECERR                 (1u << 1)
#define OXL_IRQ_UNCORR_READ                (1u << 2)
#define OXL_IRQ_MERGE_FAIL                 (1u << 3)
#define OXL_IRQ_SCRUB_FAIL                 (1u << 4)
#define OXL_IRQ_PHY_ERR                    (1u << 5)
#define OXL_IRQ_SECOND_DEV                 (1u << 6)
#define OXL_IRQ_REC_OVERFLOW               (1u << 7)
#define OXL_IRQ_DEV_MARKED                 (1u << 8)
#define OXL_IRQ_SEED_ZERO                  (1u << 9)
#define OXL_IRQ_CORRECTED                  (1u << 10)
#define OXL_IRQ_FRT_SAT                    (1u << 11)
#define OXL_IRQ_EVENT_DROP                 (1u << 12)

/* Host */
#define OXL_HOST_CFG                       0x020u
#define OXL_HOST_CFG_RESET                 0x10101000u
#define OXL_HOST_CFG_REQ_ID_LSB_SHIFT      0
#define OXL_HOST_CFG_REQ_ID_LSB_MASK       0x00000007u
#define OXL_HOST_CFG_ROB_CAP_SHIFT         8
#define OXL_HOST_CFG_ROB_CAP_MASK          0x00007F00u
#define OXL_HOST_CFG_RD_LATENCY_SHIFT      16
#define OXL_HOST_CFG_RD_LATENCY_MASK       0x003F0000u
#define OXL_HOST_CFG_FWD_WAIT_SHIFT        24
#define OXL_HOST_CFG_FWD_WAIT_MASK         0xFF000000u

/* Scheduler */
#define OXL_SCHED_WM                       0x024u
#define OXL_SCHED_WM_RESET                 0x02000818u
#define OXL_SCHED_WM_WQ_HIGH_SHIFT         0
#define OXL_SCHED_WM_WQ_HIGH_MASK          0x0000003Fu
#define OXL_SCHED_WM_WQ_LOW_SHIFT          8
#define OXL_SCHED_WM_WQ_LOW_MASK           0x00003F00u
#define OXL_SCHED_WM_WR_AGE_LIMIT_SHIFT    16
#define OXL_SCHED_WM_WR_AGE_LIMIT_MASK     0x0FFF0000u

#define OXL_BLACKLIST                      0x028u
#define OXL_BLACKLIST_RESET                0x10000010u
#define OXL_BLACKLIST_BL_THRESHOLD_SHIFT   0
#define OXL_BLACKLIST_BL_THRESHOLD_MASK    0x000000FFu
#define OXL_BLACKLIST_BL_INTERVAL_SHIFT    16
#define OXL_BLACKLIST_BL_INTERVAL_MASK     0xFFFF0000u

/* Age in cycles below which a blacklisted requester's request is demoted */
#define OXL_BL_AGE                         0x0CCu
#define OXL_BL_AGE_RESET                   0x00000100u
#define OXL_BL_AGE_BL_AGE_LIMIT_SHIFT      0
#define OXL_BL_AGE_BL_AGE_LIMIT_MASK       0x00000FFFu

#define OXL_DRAIN_CFG                      0x02Cu
#define OXL_DRAIN_CFG_RESET                0x00080820u
#define OXL_DRAIN_CFG_WR_MAX_SHIFT         0
#define OXL_DRAIN_CFG_WR_MAX_MASK          0x000000FFu
#define OXL_DRAIN_CFG_WR_MIN_SHIFT         8
#define OXL_DRAIN_CFG_WR_MIN_MASK          0x0000FF00u
#define OXL_DRAIN_CFG_RD_MIN_SHIFT         16
#define OXL_DRAIN_CFG_RD_MIN_MASK          0x00FF0000u

#define OXL_READ_AGE                       0x048u
#define OXL_READ_AGE_RESET                 0x00000100u
#define OXL_READ_AGE_RD_AGE_LIMIT_SHIFT    0
#define OXL_READ_AGE_RD_AGE_LIMIT_MASK     0x00000FFFu

#define OXL_HIT_LIMIT                      0x04Cu
#define OXL_HIT_LIMIT_RESET                0x00000410u
#define OXL_HIT_LIMIT_ROW_HIT_SHIFT        0
#define OXL_HIT_LIMIT_ROW_HIT_MASK         0x000000FFu
#define OXL_HIT_LIMIT_MAINT_HIT_SHIFT      8
#define OXL_HIT_LIMIT_MAINT_HIT_MASK       0x0000FF00u

/* Refresh and hammer management */
#define OXL_REF_CFG                        0x030u
#define OXL_REF_CFG_RESET                  0x00000004u
#define OXL_REF_CFG_POSTPONE_SHIFT         0
#define OXL_REF_CFG_POSTPONE_MASK          0x0000000Fu

#define OXL_RAA_CFG                        0x034u
#define OXL_RAA_CFG_RESET                  0x00C00040u
#define OXL_RAA_CFG_RAAIMT_SHIFT           0
#define OXL_RAA_CFG_RAAIMT_MASK            0x000000FFu
#define OXL_RAA_CFG_RAAMMT_SHIFT           16
#define OXL_RAA_CFG_RAAMMT_MASK            0x03FF0000u

#define OXL_DRFM_CFG                       0x038u
#define OXL_DRFM_CFG_RESET                 0x00000006u
#define OXL_DRFM_CFG_WINDOW_LOG2_SHIFT     0
#define OXL_DRFM_CFG_WINDOW_LOG2_MASK      0x0000000Fu

/* Table count that posts a DRFM; a write of 0 is ignored */
#define OXL_POST_LEVEL                     0x0C8u
#define OXL_POST_LEVEL_RESET               0x000001F8u
#define OXL_POST_LEVEL_P_SHIFT             0
#define OXL_POST_LEVEL_P_MASK              0x000FFFFFu

#define OXL_SAMPLER_PROB                   0x03Cu
#define OXL_SAMPLER_PROB_RESET             0x00000040u
#define OXL_SAMPLER_PROB_PROB_SHIFT        0
#define OXL_SAMPLER_PROB_PROB_MASK         0x0000FFFFu

#define OXL_SEED_A                         0x040u
#define OXL_SEED_A_RESET                   0x6A09E667u
#define OXL_SEED_B                         0x044u
#define OXL_SEED_B_RESET                   0xBB67AE85u

/* Scrub and marking */
#define OXL_PATROL_INTERVAL                0x050u
#define OXL_PATROL_INTERVAL_RESET          0x00001000u
#define OXL_PATROL_INTERVAL_CYCLES_SHIFT   0
#define OXL_PATROL_INTERVAL_CYCLES_MASK    0x00FFFFFFu

#define OXL_BUCKET_CFG                     0x054u
#define OXL_BUCKET_CFG_RESET               0x00000010u
#define OXL_BUCKET_CFG_BUCKET_THRESHOLD_SHIFT 0
#define OXL_BUCKET_CFG_BUCKET_THRESHOLD_MASK  0x000000FFu

#define OXL_BUCKET_LEAK                    0x058u
#define OXL_BUCKET_LEAK_RESET              0x00010000u
#define OXL_BUCKET_LEAK_CYCLES_SHIFT       0
#define OXL_BUCKET_LEAK_CYCLES_MASK        0x00FFFFFFu

#define OXL_MARK                           0x05Cu
#define OXL_MARK_RESET                     0x00000000u
#define OXL_MARK_SET_SHIFT                 0
#define OXL_MARK_SET_MASK                  0x00000001u
#define OXL_MARK_CLEAR_SHIFT               1
#define OXL_MARK_CLEAR_MASK                0x00000002u
#define OXL_MARK_RANK_SHIFT                4
#define OXL_MARK_RANK_MASK                 0x00000010u
#define OXL_MARK_DEVICE_SHIFT              8
#define OXL_MARK_DEVICE_MASK               0x00000F00u
#define OXL_MARK_R0_VALID_SHIFT            0
#define OXL_MARK_R0_VALID_MASK             0x00000001u
#define OXL_MARK_R0_DEVICE_SHIFT           4
#define OXL_MARK_R0_DEVICE_MASK            0x000000F0u
#define OXL_MARK_R1_VALID_SHIFT            8
#define OXL_MARK_R1_VALID_MASK             0x00000100u
#define OXL_MARK_R1_DEVICE_SHIFT           12
#define OXL_MARK_R1_DEVICE_MASK            0x0000F000u

/* Error records */
#define OXL_REC_STATUS                     0x060u
#define OXL_REC_STATUS_RESET               0x00000000u
#define OXL_REC_STATUS_VALID_SHIFT         0
#define OXL_REC_STATUS_VALID_MASK          0x00000001u
#define OXL_REC_STATUS_OVERFLOW_SHIFT      1
#define OXL_REC_STATUS_OVERFLOW_MASK       0x00000002u
#define OXL_REC_STATUS_DROP_COUNT_SHIFT    16
#define OXL_REC_STATUS_DROP_COUNT_MASK     0xFFFF0000u

#define OXL_REC_INFO                       0x064u
#define OXL_REC_INFO_KIND_SHIFT            0
#define OXL_REC_INFO_KIND_MASK             0x0000000Fu
#define OXL_REC_INFO_RANK_SHIFT            4
#define OXL_REC_INFO_RANK_MASK             0x00000010u
#define OXL_REC_INFO_DEVICE_MASK_SHIFT     16
#define OXL_REC_INFO_DEVICE_MASK_MASK      0x03FF0000u

#define OXL_REC_ADDR_LO                    0x068u
#define OXL_REC_ADDR_HI                    0x06Cu
#define OXL_REC_ADDR_HI_ADDR_SHIFT         0
#define OXL_REC_ADDR_HI_ADDR_MASK          0x000000FFu
#define OXL_REC_POP                        0x070u

#define OXL_REC_DEPTH                      16u
#define OXL_REC_AXI_SLVERR                 1u
#define OXL_REC_AXI_DECERR                 2u
#define OXL_REC_CORRECTED                  3u
#define OXL_REC_UNCORR_READ                4u
#define OXL_REC_UNCORR_MERGE               5u
#define OXL_REC_UNCORR_SCRUB               6u
#define OXL_REC_PHY_STRAY                  7u
#define OXL_REC_PHY_LOST                   8u
#define OXL_REC_SECOND_DEV                 9u
#define OXL_REC_DEV_MARKED                 10u

/* Counters, 16 bits, saturating */
#define OXL_CNT_MASK                       0x0000FFFFu
#define OXL_CNT_CORRECTED                  0x080u
#define OXL_CNT_UNCORR                     0x084u
#define OXL_CNT_AXI_ERR                    0x088u
#define OXL_CNT_PHY_ERR                    0x08Cu
#define OXL_CNT_DEMAND_DROP                0x090u
#define OXL_CNT_SCRUB_WRITE                0x094u
#define OXL_CNT_REFAB                      0x098u
#define OXL_CNT_REFSB                      0x09Cu
#define OXL_CNT_RFM                        0x0A0u
#define OXL_CNT_DRFM                       0x0A4u
#define OXL_CNT_DRAIN                      0x0A8u
#define OXL_CNT_BLACKLIST                  0x0ACu
#define OXL_CNT_EVENT_DROP                 0x0B8u
#define OXL_CNT_POST_RESET                 0x0BCu
#define OXL_CNT_FRT_SAT                    0x0C0u
/* 0x0C4 is reserved and reads 0 */
#define OXL_CNT_BUBBLE                     0x0D0u
#define OXL_CNT_CLEAR                      0x0B0u

#define OXL_PATROL_LINE                    0x0B4u
#define OXL_PATROL_LINE_LINE_SHIFT         0
#define OXL_PATROL_LINE_LINE_MASK          0x1FFFFFFFu

/* Timing sets in nCK: shadow (RW) and active (RO, same layout) */
#define OXL_T_SHADOW_BASE                  0x100u
#define OXL_T_ACTIVE_BASE                  0x140u
#define OXL_T_ACTIVE(shadow_offset)        ((shadow_offset) + 0x040u)

#define OXL_T_CAS                          0x100u
#define OXL_T_CAS_RESET                    0x00002628u
#define OXL_T_CAS_CL_SHIFT                 0
#define OXL_T_CAS_CL_MASK                  0x000000FFu
#define OXL_T_CAS_CWL_SHIFT                8
#define OXL_T_CAS_CWL_MASK                 0x0000FF00u

#define OXL_T_RCD_RP                       0x104u
#define OXL_T_RCD_RP_RESET                 0x00002727u
#define OXL_T_RCD_RP_RCD_SHIFT             0
#define OXL_T_RCD_RP_RCD_MASK              0x000000FFu
#define OXL_T_RCD_RP_RP_SHIFT              8
#define OXL_T_RCD_RP_RP_MASK               0x0000FF00u

#define OXL_T_RAS_RC                       0x108u
#define OXL_T_RAS_RC_RESET                 0x0000744Du
#define OXL_T_RAS_RC_RAS_SHIFT             0
#define OXL_T_RAS_RC_RAS_MASK              0x000000FFu
#define OXL_T_RAS_RC_RC_SHIFT              8
#define OXL_T_RAS_RC_RC_MASK               0x0000FF00u

#define OXL_T_RRD                          0x10Cu
#define OXL_T_RRD_RESET                    0x00000C08u
#define OXL_T_RRD_RRD_S_SHIFT              0
#define OXL_T_RRD_RRD_S_MASK               0x000000FFu
#define OXL_T_RRD_RRD_L_SHIFT              8
#define OXL_T_RRD_RRD_L_MASK               0x0000FF00u

#define OXL_T_CCD                          0x110u
#define OXL_T_CCD_RESET                    0x00000C08u
#define OXL_T_CCD_CCD_S_SHIFT              0
#define OXL_T_CCD_CCD_S_MASK               0x000000FFu
#define OXL_T_CCD_CCD_L_SHIFT              8
#define OXL_T_CCD_CCD_L_MASK               0x0000FF00u

#define OXL_T_FAW                          0x114u
#define OXL_T_FAW_RESET                    0x00000020u
#define OXL_T_FAW_FAW_SHIFT                0
#define OXL_T_FAW_FAW_MASK                 0x000000FFu

#define OXL_T_WTR                          0x118u
#define OXL_T_WTR_RESET                    0x00001806u
#define OXL_T_WTR_WTR_S_SHIFT              0
#define OXL_T_WTR_WTR_S_MASK               0x000000FFu
#define OXL_T_WTR_WTR_L_SHIFT              8
#define OXL_T_WTR_WTR_L_MASK               0x0000FF00u

#define OXL_T_RTP_WR                       0x11Cu
#define OXL_T_RTP_WR_RESET                 0x00004812u
#define OXL_T_RTP_WR_RTP_SHIFT             0
#define OXL_T_RTP_WR_RTP_MASK              0x000000FFu
#define OXL_T_RTP_WR_WR_SHIFT              8
#define OXL_T_RTP_WR_WR_MASK               0x0000FF00u

#define OXL_T_TURN                         0x120u
#define OXL_T_TURN_RESET                   0x00000208u
#define OXL_T_TURN_RTW_SHIFT               0
#define OXL_T_TURN_RTW_MASK                0x000000FFu
#define OXL_T_TURN_RANK_SHIFT              8
#define OXL_T_TURN_RANK_MASK               0x0000FF00u

#define OXL_T_RFC                          0x124u
#define OXL_T_RFC_RESET                    0x013802C4u
#define OXL_T_RFC_RFC_SHIFT                0
#define OXL_T_RFC_RFC_MASK                 0x00000FFFu
#define OXL_T_RFC_RFCSB_SHIFT              16
#define OXL_T_RFC_RFCSB_MASK               0x0FFF0000u

#define OXL_T_RFM                          0x128u
#define OXL_T_RFM_RESET                    0x02400138u
#define OXL_T_RFM_RFM_SHIFT                0
#define OXL_T_RFM_RFM_MASK                 0x00000FFFu
#define OXL_T_RFM_DRFM_SHIFT               16
#define OXL_T_RFM_DRFM_MASK                0x0FFF0000u

#define OXL_T_REFI                         0x12Cu
#define OXL_T_REFI_RESET                   0x00002490u
#define OXL_T_REFI_REFI_SHIFT              0
#define OXL_T_REFI_REFI_MASK               0x0000FFFFu

#endif /* OXL_REGS_H */
