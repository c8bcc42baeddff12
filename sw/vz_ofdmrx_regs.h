/* ============================================================================
 * vz_ofdmrx_regs.h : control-port register map of the receiver
 * ============================================================================
 */

#ifndef VZ_OFDMRX_REGS_H
#define VZ_OFDMRX_REGS_H

/* Offsets are byte offsets from the block's base address. A _MASK value is
 * the field in place, a _SHIFT value its lowest bit. Per-antenna words exist
 * for antennas below the build's antenna count (ID.ANT); other offsets in
 * those arrays answer with an error. */

/* ----------------------------------------------------------------------------
 * Identification and control
 * ------------------------------------------------------------------------- */
#define VZ_ID_OFFSET                    0x000u
#define VZ_ID_REV_SHIFT                 0u
#define VZ_ID_REV_MASK                  0x000000FFu
#define VZ_ID_ANT_SHIFT                 8u
#define VZ_ID_ANT_MASK                  0x00000F00u
#define VZ_ID_LOG2_NMAX_SHIFT           12u
#define VZ_ID_LOG2_NMAX_MASK            0x0000F000u
#define VZ_ID_MAGIC_SHIFT               16u
#define VZ_ID_MAGIC_MASK                0xFFFF0000u
#define VZ_ID_REV                       0x10u
#define VZ_ID_MAGIC                     0x565Au

#define VZ_CTRL_OFFSET                  0x004u
#define VZ_CTRL_RX_ENABLE_SHIFT         0u
#define VZ_CTRL_RX_ENABLE_MASK          0x00000001u
#define VZ_CTRL_SOFT_RESET_SHIFT        1u
#define VZ_CTRL_SOFT_RESET_MASK         0x00000002u
#define VZ_CTRL_RESET                   0x00000000u

/* ----------------------------------------------------------------------------
 * Receiver status
 * ------------------------------------------------------------------------- */
#define VZ_STATUS_OFFSET                0x008u
#define VZ_STATUS_SEARCH_SHIFT          0u
#define VZ_STATUS_SEARCH_MASK           0x00000001u
#define VZ_STATUS_LOCK_SHIFT            1u
#define VZ_STATUS_LOCK_MASK             0x00000002u
#define VZ_STATUS_DEMOD_SHIFT           2u
#define VZ_STATUS_DEMOD_MASK            0x00000004u
#define VZ_STATUS_SRST_DONE_SHIFT       3u
#define VZ_STATUS_SRST_DONE_MASK        0x00000008u
#define VZ_STATUS_TAG_SHIFT             4u
#define VZ_STATUS_TAG_MASK              0x000000F0u
#define VZ_STATUS_FRAME_SHIFT           16u
#define VZ_STATUS_FRAME_MASK            0xFFFF0000u

#define VZ_CFG_STATUS_OFFSET            0x00Cu
#define VZ_CFG_STATUS_PEND_VALID_SHIFT  0u
#define VZ_CFG_STATUS_PEND_VALID_MASK   0x00000001u
#define VZ_CFG_STATUS_PEND_NOW_SHIFT    1u
#define VZ_CFG_STATUS_PEND_NOW_MASK     0x00000002u
#define VZ_CFG_STATUS_LATE_SHIFT        2u
#define VZ_CFG_STATUS_LATE_MASK         0x00000004u
#define VZ_CFG_STATUS_ILLEGAL_SHIFT     3u
#define VZ_CFG_STATUS_ILLEGAL_MASK      0x00000008u
#define VZ_CFG_STATUS_ERR_N_SHIFT       4u
#define VZ_CFG_STATUS_ERR_N_MASK        0x00000010u
#define VZ_CFG_STATUS_ERR_CODE_SHIFT    5u
#define VZ_CFG_STATUS_ERR_CODE_MASK     0x00000020u
#define VZ_CFG_STATUS_ERR_L_SHIFT       6u
#define VZ_CFG_STATUS_ERR_L_MASK        0x00000040u
#define VZ_CFG_STATUS_ERR_K_SHIFT       7u
#define VZ_CFG_STATUS_ERR_K_MASK        0x00000080u
#define VZ_CFG_STATUS_ACT_TAG_SHIFT     8u
#define VZ_CFG_STATUS_ACT_TAG_MASK      0x00000F00u
#define VZ_CFG_STATUS_PEND_FRAME_SHIFT  16u
#define VZ_CFG_STATUS_PEND_FRAME_MASK   0xFFFF0000u
#define VZ_CFG_STATUS_RESET             0x00000000u

/* ----------------------------------------------------------------------------
 * Configuration words (shadow, active and pending share one layout)
 * ------------------------------------------------------------------------- */
#define VZ_SHD_CFG0_OFFSET              0x010u
#define VZ_SHD_CFG1_OFFSET              0x014u
#define VZ_ACT_CFG0_OFFSET              0x020u
#define VZ_ACT_CFG1_OFFSET              0x024u
#define VZ_PEND_CFG0_OFFSET             0x028u
#define VZ_PEND_CFG1_OFFSET             0x02Cu

#define VZ_CFG0_N_SHIFT                 0u
#define VZ_CFG0_N_MASK                  0x00000007u
#define VZ_CFG0_B_SHIFT                 8u
#define VZ_CFG0_B_MASK                  0x00000300u
#define VZ_CFG0_D_SHIFT                 16u
#define VZ_CFG0_D_MASK                  0x00030000u
#define VZ_CFG0_MOD_SHIFT               24u
#define VZ_CFG0_MOD_MASK                0x07000000u
#define VZ_CFG0_RESET                   0x01010102u

#define VZ_CFG1_L_SHIFT                 0u
#define VZ_CFG1_L_MASK                  0x000000FFu
#define VZ_CFG1_K_SHIFT                 16u
#define VZ_CFG1_K_MASK                  0x00FF0000u
#define VZ_CFG1_RESET                   0x00100020u

#define VZ_COMMIT_OFFSET                0x018u
#define VZ_COMMIT_FRAME_SHIFT           0u
#define VZ_COMMIT_FRAME_MASK            0x0000FFFFu
#define VZ_COMMIT_IMMEDIATE_SHIFT       16u
#define VZ_COMMIT_IMMEDIATE_MASK        0x00010000u

/* configuration codes */
#define VZ_NCODE_256                    0u
#define VZ_NCODE_512                    1u
#define VZ_NCODE_1K                     2u
#define VZ_NCODE_2K                     3u
#define VZ_NCODE_4K                     4u
#define VZ_BCODE_8                      0u
#define VZ_BCODE_16                     1u
#define VZ_BCODE_32                     2u
#define VZ_DCODE_6                      0u
#define VZ_DCODE_12                     1u
#define VZ_DCODE_24                     2u
#define VZ_MCODE_QPSK                   0u
#define VZ_MCODE_16Q                    1u
#define VZ_MCODE_64Q                    2u
#define VZ_MCODE_256Q                   3u
#define VZ_MCODE_1KQ                    4u

/* ----------------------------------------------------------------------------
 * Measurements
 * ------------------------------------------------------------------------- */
#define VZ_NCO_INC_OFFSET               0x030u
#define VZ_IN_PWR_OFFSET                0x040u
#define VZ_IN_PWR_STRIDE                0x4u
#define VZ_IN_PWR_COUNT                 4u
#define VZ_IN_PWR_RESET                 0x00000000u
#define VZ_IN_PWR(ant)                  (VZ_IN_PWR_OFFSET + VZ_IN_PWR_STRIDE * (ant))

/* ----------------------------------------------------------------------------
 * Receiver parameters (one field at bit 0 of each word)
 * ------------------------------------------------------------------------- */
#define VZ_ANT_EN_OFFSET                0x080u
#define VZ_ANT_EN_VALUE_SHIFT           0u
#define VZ_ANT_EN_VALUE_MASK            0x0000000Fu
#define VZ_ANT_EN_RESET                 0x0000000Fu

#define VZ_DC_SHIFT_OFFSET              0x084u
#define VZ_DC_SHIFT_VALUE_SHIFT         0u
#define VZ_DC_SHIFT_VALUE_MASK          0x0000000Fu
#define VZ_DC_SHIFT_RESET               0x0000000Eu

#define VZ_PWR_LEN_OFFSET               0x088u
#define VZ_PWR_LEN_VALUE_SHIFT          0u
#define VZ_PWR_LEN_VALUE_MASK           0x0000000Fu
#define VZ_PWR_LEN_RESET                0x0000000Au

#define VZ_LOP_LEVEL_OFFSET             0x08Cu
#define VZ_LOP_LEVEL_VALUE_SHIFT        0u
#define VZ_LOP_LEVEL_VALUE_MASK         0x0000FFFFu
#define VZ_LOP_LEVEL_RESET              0x00000010u

#define VZ_CFO_SHIFT_OFFSET             0x090u
#define VZ_CFO_SHIFT_VALUE_SHIFT        0u
#define VZ_CFO_SHIFT_VALUE_MASK         0x0000000Fu
#define VZ_CFO_SHIFT_RESET              0x00000004u

#define VZ_ACQ_THRESH_OFFSET            0x094u
#define VZ_ACQ_THRESH_VALUE_SHIFT       0u
#define VZ_ACQ_THRESH_VALUE_MASK        0x0000FFFFu
#define VZ_ACQ_THRESH_RESET             0x00004000u

#define VZ_ACQ_PLATEAU_OFFSET           0x098u
#define VZ_ACQ_PLATEAU_VALUE_SHIFT      0u
#define VZ_ACQ_PLATEAU_VALUE_MASK       0x00000FFFu
#define VZ_ACQ_PLATEAU_RESET            0x00000010u

#define VZ_SBC_THRESH_OFFSET            0x09Cu
#define VZ_SBC_THRESH_VALUE_SHIFT       0u
#define VZ_SBC_THRESH_VALUE_MASK        0x0000FFFFu
#define VZ_SBC_THRESH_RESET             0x0000F0A4u

#define VZ_SBC_AVG_OFFSET               0x0A0u
#define VZ_SBC_AVG_VALUE_SHIFT          0u
#define VZ_SBC_AVG_VALUE_MASK           0x0000001Fu
#define VZ_SBC_AVG_RESET                0x00000004u
#define VZ_SBC_AVG_MIN                  1u
#define VZ_SBC_AVG_MAX                  16u

#define VZ_WIN_BACKOFF_OFFSET           0x0A4u
#define VZ_WIN_BACKOFF_VALUE_SHIFT      0u
#define VZ_WIN_BACKOFF_VALUE_MASK       0x000003FFu
#define VZ_WIN_BACKOFF_RESET            0x00000008u

#define VZ_WIN_HYST_OFFSET              0x0A8u
#define VZ_WIN_HYST_VALUE_SHIFT         0u
#define VZ_WIN_HYST_VALUE_MASK          0x000000FFu
#define VZ_WIN_HYST_RESET               0x00000002u

#define VZ_CE_TF_SHIFT_OFFSET           0x0ACu
#define VZ_CE_TF_SHIFT_VALUE_SHIFT      0u
#define VZ_CE_TF_SHIFT_VALUE_MASK       0x00000007u
#define VZ_CE_TF_SHIFT_RESET            0x00000001u

#define VZ_CE_NOISE_FLOOR_OFFSET        0x0B0u
#define VZ_CE_NOISE_FLOOR_VALUE_SHIFT   0u
#define VZ_CE_NOISE_FLOOR_VALUE_MASK    0x0000FFFFu
#define VZ_CE_NOISE_FLOOR_RESET         0x00000010u

#define VZ_LLR_SCALE_OFFSET             0x0B4u
#define VZ_LLR_SCALE_VALUE_SHIFT        0u
#define VZ_LLR_SCALE_VALUE_MASK         0x000000FFu
#define VZ_LLR_SCALE_RESET              0x00000010u

#define VZ_OUT_MODE_OFFSET              0x0B8u
#define VZ_OUT_MODE_VALUE_SHIFT         0u
#define VZ_OUT_MODE_VALUE_MASK          0x00000001u
#define VZ_OUT_MODE_RESET               0x00000000u

#define VZ_LOL_COUNT_OFFSET             0x0BCu
#define VZ_LOL_COUNT_VALUE_SHIFT        0u
#define VZ_LOL_COUNT_VALUE_MASK         0x0000000Fu
#define VZ_LOL_COUNT_RESET              0x00000003u

#define VZ_SBC_MODE_OFFSET              0x0C8u
#define VZ_SBC_MODE_REL_SHIFT           0u
#define VZ_SBC_MODE_REL_MASK            0x00000001u
#define VZ_SBC_MODE_RESET               0x00000001u

/* ----------------------------------------------------------------------------
 * Interrupt (bit n of both words is event n)
 * ------------------------------------------------------------------------- */
#define VZ_IRQ_STATUS_OFFSET            0x0C0u
#define VZ_IRQ_STATUS_RESET             0x00000000u
#define VZ_IRQ_ENABLE_OFFSET            0x0C4u
#define VZ_IRQ_ENABLE_RESET             0x00000000u

#define VZ_EV_SYM_IN                    0u
#define VZ_EV_SYM_OUT                   1u
#define VZ_EV_FFT_SAT                   2u
#define VZ_EV_NOISI                     3u
#define VZ_EV_PRE_MISS                  4u
#define VZ_EV_LOCK_ACQ                  5u
#define VZ_EV_LOCK_LOST                 6u
#define VZ_EV_FRAME_SKIP                7u
#define VZ_EV_CFG_APPLY                 8u
#define VZ_EV_CFG_LATE                  9u
#define VZ_EV_CFG_ILLEGAL               10u
#define VZ_EV_OB_DROP                   11u
#define VZ_EV_RP_DROP                   12u
#define VZ_EV_LOP                       13u
#define VZ_EV_OVF                       14u
#define VZ_EV_CLIP                      15u
#define VZ_EV_W                         16u

/* ----------------------------------------------------------------------------
 * Statistics
 * ------------------------------------------------------------------------- */
#define VZ_STAT_CTRL_OFFSET             0x0D0u
#define VZ_STAT_CTRL_CLEAR_SHIFT        0u
#define VZ_STAT_CTRL_CLEAR_MASK         0x00000001u

#define VZ_STAT_EVENT_OFFSET            0x100u
#define VZ_STAT_EVENT_STRIDE            0x4u
#define VZ_STAT_EVENT_COUNT             16u
#define VZ_STAT_CLIP_OFFSET             0x140u
#define VZ_STAT_CLIP_STRIDE             0x4u
#define VZ_STAT_CLIP_COUNT              4u
#define VZ_STAT_OVF_OFFSET              0x160u
#define VZ_STAT_OVF_STRIDE              0x4u
#define VZ_STAT_OVF_COUNT               4u
#define VZ_STAT_RESET                   0x00000000u

#define VZ_STAT_EVENT(ev)               (VZ_STAT_EVENT_OFFSET + VZ_STAT_EVENT_STRIDE * (ev))
#define VZ_STAT_CLIP(ant)               (VZ_STAT_CLIP_OFFSET + VZ_STAT_CLIP_STRIDE * (ant))
#define VZ_STAT_OVF(ant)                (VZ_STAT_OVF_OFFSET + VZ_STAT_OVF_STRIDE * (ant))

#endif /* VZ_OFDMRX_REGS_H */
