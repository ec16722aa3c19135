/* =============================================================================
 * bvr_regs.h : Brookside-VRC register map for software
 * ============================================================================= */

#ifndef BVR_REGS_H
#define BVR_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Global registers, byte addresses
 * ----------------------------------------------------------------------------- */
#define BVR_REG_ID              0x000u
#define BVR_REG_BUILD           0x004u
#define BVR_REG_CTRL            0x008u
#define BVR_REG_STATUS          0x00Cu
#define BVR_REG_IRQ_STATUS      0x010u
#define BVR_REG_IRQ_ENABLE      0x014u
#define BVR_REG_FAULT0          0x018u
#define BVR_REG_FAULT1          0x01Cu
#define BVR_REG_COMMIT          0x020u
#define BVR_REG_CNT_CLEAR       0x024u
#define BVR_REG_PWM_CFG         0x028u
#define BVR_REG_COMP_CLAMP      0x02Cu
#define BVR_REG_PROT_OC         0x030u
#define BVR_REG_PROT_VOLT       0x034u
#define BVR_REG_SHARE           0x038u
#define BVR_REG_DT_CFG          0x03Cu
#define BVR_REG_FE_ERR_CFG      0x044u
#define BVR_REG_FE_ERR_FROZEN   0x048u
#define BVR_REG_FAULT(r)        (BVR_REG_FAULT0 + 4u * (uint32_t)(r))

/* -----------------------------------------------------------------------------
 * Optimizer and power estimator
 * ----------------------------------------------------------------------------- */
#define BVR_REG_OPT_CTRL        0x080u
#define BVR_REG_OPT_SETTLE      0x084u
#define BVR_REG_PE_CFG          0x088u
#define BVR_REG_PE_VAR_INIT     0x08Cu
#define BVR_REG_PE_LIMITS       0x090u
#define BVR_REG_LEARN_SEL       0x094u
#define BVR_REG_LEARN           0x098u
#define BVR_REG_OPT_STATUS      0x09Cu
#define BVR_REG_OPT_DECISIONS   0x0A0u
#define BVR_REG_PE_DP           0x0A4u
#define BVR_REG_PE_Z            0x0A8u
#define BVR_REG_PE_VAR_LO       0x0ACu
#define BVR_REG_PE_VAR_HI       0x0B0u
#define BVR_REG_PE_STATUS       0x0B4u
#define BVR_REG_PHASE_STATE     0x0B8u
#define BVR_REG_OPT_POOL        0x0BCu
#define BVR_REG_PE_CONTRAST     0x0C0u
#define BVR_REG_PE_SUM          0x0C4u
#define BVR_REG_PE_LOADC        0x0C8u
#define BVR_REG_PE_PAIR         0x0CCu
#define BVR_REG_PE_OFFS0        0x0D0u
#define BVR_REG_PE_OFFS1        0x0D4u
#define BVR_REG_PE_PAIRC        0x0D8u
#define BVR_REG_PE_PAIRO        0x0DCu
#define BVR_REG_PE_VARD_LO      0x0E0u
#define BVR_REG_PE_VARD_HI      0x0E4u
#define BVR_REG_PE_D            0x0E8u
#define BVR_REG_PE_OFFS(r)      (BVR_REG_PE_OFFS0 + 4u * (uint32_t)(r))

/* -----------------------------------------------------------------------------
 * Rail registers at base plus rail times stride plus offset
 * ----------------------------------------------------------------------------- */
#define BVR_REG_RAIL_BASE       0x100u
#define BVR_REG_RAIL_STRIDE     0x040u
#define BVR_RREG_VSET           0x000u
#define BVR_RREG_SHED           0x004u
#define BVR_RREG_SHED_THR       0x008u
#define BVR_RREG_ERR_BAND       0x00Cu
#define BVR_RREG_COEF01         0x010u
#define BVR_RREG_COEF23         0x014u
#define BVR_RREG_COEF45         0x018u
#define BVR_RREG_COEF_SHIFT     0x01Cu
#define BVR_RREG_BAND_THR01     0x020u
#define BVR_RREG_BAND_THR2H     0x024u
#define BVR_RREG_DUTY           0x028u
#define BVR_RREG_IRAIL          0x02Cu
#define BVR_REG_RAIL(r, offset) \
  (BVR_REG_RAIL_BASE + BVR_REG_RAIL_STRIDE * (uint32_t)(r) + (offset))

/* -----------------------------------------------------------------------------
 * Front-end channel c, numbered as the reject counters
 * ----------------------------------------------------------------------------- */
#define BVR_REG_FE_RANGE_BASE   0x180u
#define BVR_REG_FE_CHAN_BASE    0x1C0u
#define BVR_REG_FE_RANGE(c)     (BVR_REG_FE_RANGE_BASE + 4u * (uint32_t)(c))
#define BVR_REG_FE_CHAN(c)      (BVR_REG_FE_CHAN_BASE + 4u * (uint32_t)(c))

/* -----------------------------------------------------------------------------
 * Dead times per phase p, table per rail r and band b, counters
 * ----------------------------------------------------------------------------- */
#define BVR_REG_DT_LIVE_BASE    0x200u
#define BVR_REG_DT_CMD_BASE     0x220u
#define BVR_REG_FLOOR_BASE      0x240u
#define BVR_REG_DT_TABLE_BASE   0x260u
#define BVR_REG_REJ_CNT_BASE    0x300u
#define BVR_REG_OC_CNT          0x330u
#define BVR_REG_SHOOT_CNT_BASE  0x334u
#define BVR_REG_DT_LIVE(p)      (BVR_REG_DT_LIVE_BASE + 4u * (uint32_t)(p))
#define BVR_REG_DT_CMD(p)       (BVR_REG_DT_CMD_BASE + 4u * (uint32_t)(p))
#define BVR_REG_FLOOR(p)        (BVR_REG_FLOOR_BASE + 4u * (uint32_t)(p))
#define BVR_REG_DT_TABLE(r, b)  (BVR_REG_DT_TABLE_BASE + 4u * (4u * (uint32_t)(r) + (uint32_t)(b)))
#define BVR_REG_REJ_CNT(c)      (BVR_REG_REJ_CNT_BASE + 4u * (uint32_t)(c))
#define BVR_REG_SHOOT_CNT(p)    (BVR_REG_SHOOT_CNT_BASE + 4u * (uint32_t)(p))

#define BVR_PHASES              6u
#define BVR_BANDS               4u
#define BVR_REJ_CHANNELS        10u
#define BVR_REJ_CH_ERR(r)       ((uint32_t)(r))
#define BVR_REJ_CH_IPH(p)       (2u + (uint32_t)(p))
#define BVR_REJ_CH_VIN          8u
#define BVR_REJ_CH_IIN          9u

/* -----------------------------------------------------------------------------
 * Fields, shift and in-place mask
 * ----------------------------------------------------------------------------- */
#define BVR_ID_VALUE                  0x42565243u

#define BVR_BUILD_PHASES_SHIFT        0u
#define BVR_BUILD_PHASES_MASK         0x0000000Fu
#define BVR_BUILD_RAILS_SHIFT         4u
#define BVR_BUILD_RAILS_MASK          0x000000F0u
#define BVR_BUILD_RAIL_A_SHIFT        8u
#define BVR_BUILD_RAIL_A_MASK         0x00000F00u
#define BVR_BUILD_RAIL_B_SHIFT        12u
#define BVR_BUILD_RAIL_B_MASK         0x0000F000u
#define BVR_BUILD_6P                  0x00000616u
#define BVR_BUILD_4P2                 0x00002426u

#define BVR_CTRL_RAIL_EN_SHIFT        0u
#define BVR_CTRL_RAIL_EN_MASK         0x00000003u

#define BVR_STATUS_STATE_SHIFT(r)     (2u * (uint32_t)(r))
#define BVR_STATUS_STATE_MASK(r)      (0x3u << BVR_STATUS_STATE_SHIFT(r))
#define BVR_STATUS_N_SHIFT(r)         (4u + 4u * (uint32_t)(r))
#define BVR_STATUS_N_MASK(r)          (0x7u << BVR_STATUS_N_SHIFT(r))
#define BVR_STATUS_UPDATE_PENDING     0x00010000u
#define BVR_STATUS_COMMIT_PENDING(r)  (0x00020000u << (uint32_t)(r))

#define BVR_RAIL_OFF                  0u
#define BVR_RAIL_SOFT_START           1u
#define BVR_RAIL_REGULATE             2u
#define BVR_RAIL_FAULT                3u

#define BVR_IRQ_FAULT0                0x00000001u
#define BVR_IRQ_FAULT1                0x00000002u
#define BVR_IRQ_SHOOT                 0x00000004u
#define BVR_IRQ_OC_CUT                0x00000008u
#define BVR_IRQ_REJECT                0x00000010u
#define BVR_IRQ_STALLED               0x00000020u
#define BVR_IRQ_ALL                   0x0000003Fu

#define BVR_FAULT_OC                  0x00000001u
#define BVR_FAULT_OV                  0x00000002u
#define BVR_FAULT_UV                  0x00000004u
#define BVR_FAULT_STAGE               0x00000008u
#define BVR_FAULT_ERR_STALE           0x00000010u
#define BVR_FAULT_ERR_FROZEN          0x00000020u
#define BVR_FAULT_SHOOT               0x00000040u
#define BVR_FAULT_ALL                 0x0000007Fu

#define BVR_COMMIT_RAIL(r)            (0x1u << (uint32_t)(r))
#define BVR_CNT_CLEAR_ALL             0x00000001u

#define BVR_PWM_MIN_PULSE_SHIFT       0u
#define BVR_PWM_MIN_PULSE_MASK        0x000000FFu
#define BVR_PWM_ERR_ADV_SHIFT         8u
#define BVR_PWM_ERR_ADV_MASK          0x0000FF00u
#define BVR_PWM_IPH_LEAD_SHIFT        16u
#define BVR_PWM_IPH_LEAD_MASK         0x00FF0000u

#define BVR_CLAMP_UMIN_SHIFT          0u
#define BVR_CLAMP_UMIN_MASK           0x00003FFFu
#define BVR_CLAMP_UMAX_SHIFT          16u
#define BVR_CLAMP_UMAX_MASK           0x3FFF0000u

#define BVR_OC_LIMIT_SHIFT            0u
#define BVR_OC_LIMIT_MASK             0x000003FFu
#define BVR_OC_PERSIST_SHIFT          16u
#define BVR_OC_PERSIST_MASK           0x000F0000u

#define BVR_VOLT_OV_THR_SHIFT         0u
#define BVR_VOLT_OV_THR_MASK          0x000000FFu
#define BVR_VOLT_UV_THR_SHIFT         8u
#define BVR_VOLT_UV_THR_MASK          0x0000FF00u
#define BVR_VOLT_UV_COUNT_SHIFT       16u
#define BVR_VOLT_UV_COUNT_MASK        0x00FF0000u

#define BVR_SHARE_SHIFT_SHIFT         0u
#define BVR_SHARE_SHIFT_MASK          0x0000000Fu
#define BVR_SHARE_PSHIFT_SHIFT        4u
#define BVR_SHARE_PSHIFT_MASK         0x000000F0u
#define BVR_SHARE_TRIM_LIMIT_SHIFT    16u
#define BVR_SHARE_TRIM_LIMIT_MASK     0x03FF0000u

#define BVR_DT_CFG_BACKOFF_SHIFT      0u
#define BVR_DT_CFG_BACKOFF_MASK       0x000000FFu

#define BVR_FE_ERR_MIN_SHIFT          0u
#define BVR_FE_ERR_MIN_MASK           0x000000FFu
#define BVR_FE_ERR_MAX_SHIFT          16u
#define BVR_FE_ERR_MAX_MASK           0x00FF0000u
#define BVR_FE_IPH_MIN_SHIFT          0u
#define BVR_FE_IPH_MIN_MASK           0x000003FFu
#define BVR_FE_IPH_MAX_SHIFT          16u
#define BVR_FE_IPH_MAX_MASK           0x03FF0000u
#define BVR_FE_VI_MIN_SHIFT           0u
#define BVR_FE_VI_MIN_MASK            0x00000FFFu
#define BVR_FE_VI_MAX_SHIFT           16u
#define BVR_FE_VI_MAX_MASK            0x0FFF0000u
#define BVR_FE_MEDIAN                 0x00000001u
#define BVR_FE_STUCK_SHIFT            8u
#define BVR_FE_STUCK_MASK             0x0000FF00u
#define BVR_FE_STALE_SHIFT            16u
#define BVR_FE_STALE_MASK             0x00FF0000u
#define BVR_FE_SOFT_SHIFT_SHIFT       24u
#define BVR_FE_SOFT_SHIFT_MASK        0x07000000u
#define BVR_FE_FROZEN_SHIFT           0u
#define BVR_FE_FROZEN_MASK            0x0000FFFFu

#define BVR_VSET_TARGET_SHIFT         0u
#define BVR_VSET_TARGET_MASK          0x000003FFu
#define BVR_VSET_SLEW_SHIFT           16u
#define BVR_VSET_SLEW_MASK            0x00FF0000u

#define BVR_SHED_FORCE_N_SHIFT        0u
#define BVR_SHED_FORCE_N_MASK         0x00000007u
#define BVR_SHED_AUTO                 0x00000100u
#define BVR_SHED_DWELL_SHIFT          16u
#define BVR_SHED_DWELL_MASK           0x00FF0000u
#define BVR_SHED_ADD_THR_SHIFT        0u
#define BVR_SHED_ADD_THR_MASK         0x000003FFu
#define BVR_SHED_SHED_THR_SHIFT       16u
#define BVR_SHED_SHED_THR_MASK        0x03FF0000u

#define BVR_ERR_BAND_SHIFT            0u
#define BVR_ERR_BAND_MASK             0x000000FFu

/* COEF01 holds B0 and B1, COEF23 B2 and A1, COEF45 A2 and A3 */
#define BVR_COEF_LO_SHIFT             0u
#define BVR_COEF_LO_MASK              0x0000FFFFu
#define BVR_COEF_HI_SHIFT             16u
#define BVR_COEF_HI_MASK              0xFFFF0000u
#define BVR_COEF_SHIFT_SHIFT          0u
#define BVR_COEF_SHIFT_MASK           0x0000001Fu

#define BVR_BAND_THR1_SHIFT           0u
#define BVR_BAND_THR1_MASK            0x00001FFFu
#define BVR_BAND_THR2_SHIFT           16u
#define BVR_BAND_THR2_MASK            0x1FFF0000u
#define BVR_BAND_THR3_SHIFT           0u
#define BVR_BAND_THR3_MASK            0x00001FFFu
#define BVR_BAND_HYST_SHIFT           16u
#define BVR_BAND_HYST_MASK            0x1FFF0000u

#define BVR_DUTY_CMD_SHIFT            0u
#define BVR_DUTY_CMD_MASK             0x00003FFFu
#define BVR_DUTY_BAND_SHIFT           16u
#define BVR_DUTY_BAND_MASK            0x00030000u
#define BVR_IRAIL_SHIFT               0u
#define BVR_IRAIL_MASK                0x00001FFFu

/* DT_LIVE, DT_CMD, FLOOR and DT_TABLE share the low two bytes */
#define BVR_DT_LH_SHIFT               0u
#define BVR_DT_LH_MASK                0x000000FFu
#define BVR_DT_HL_SHIFT               8u
#define BVR_DT_HL_MASK                0x0000FF00u
#define BVR_DT_FLOOR_LH_SHIFT         16u
#define BVR_DT_FLOOR_LH_MASK          0x00FF0000u
#define BVR_DT_FLOOR_HL_SHIFT         24u
#define BVR_DT_FLOOR_HL_MASK          0xFF000000u
#define BVR_DT_MAX                    205u

#define BVR_COUNT_MASK                0x0000FFFFu

#define BVR_OPT_EN                    0x00000001u
#define BVR_OPT_CONV_R_SHIFT          8u
#define BVR_OPT_CONV_R_MASK           0x0000FF00u
#define BVR_OPT_START_STEP_SHIFT      16u
#define BVR_OPT_START_STEP_MASK       0x00FF0000u
#define BVR_OPT_MAX_STEP_SHIFT        24u
#define BVR_OPT_MAX_STEP_MASK         0xFF000000u
#define BVR_OPT_SETTLE_SHIFT          0u
#define BVR_OPT_SETTLE_MASK           0x0000FFFFu
#define BVR_OPT_PAIRS_SHIFT           0u
#define BVR_OPT_PAIRS_MASK            0x0000000Fu
#define BVR_OPT_PAIRS_MAX_SHIFT       4u
#define BVR_OPT_PAIRS_MAX_MASK        0x000000F0u
#define BVR_OPT_TRIM_MAX_STEP_SHIFT   8u
#define BVR_OPT_TRIM_MAX_STEP_MASK    0x0000FF00u
#define BVR_OPT_RERUNS_SHIFT          16u
#define BVR_OPT_RERUNS_MASK           0x000F0000u

/* The window is 32 (WIN + 1) periods and K has 4 fractional bits */
#define BVR_PE_WIN_SHIFT              0u
#define BVR_PE_WIN_MASK               0x0000001Fu
#define BVR_PE_SETTLE_SHIFT           8u
#define BVR_PE_SETTLE_MASK            0x0000FF00u
#define BVR_PE_VAR_SHIFT_SHIFT        16u
#define BVR_PE_VAR_SHIFT_MASK         0x000F0000u
#define BVR_PE_K_SHIFT                24u
#define BVR_PE_K_MASK                 0xFF000000u
#define BVR_PE_REJ_LIMIT_SHIFT        0u
#define BVR_PE_REJ_LIMIT_MASK         0x0000FFFFu
#define BVR_PE_LOAD_DELTA_SHIFT       16u
#define BVR_PE_LOAD_DELTA_MASK        0x03FF0000u

/* Load-contrast limit in 0.1 mW of output power, B windows less A windows */
#define BVR_PE_CONTRAST_LIMIT_SHIFT   0u
#define BVR_PE_CONTRAST_LIMIT_MASK    0x0000FFFFu

/* Pair limit in 0.1 mW and the step shift of the offset learning */
#define BVR_PE_PAIR_LIMIT_SHIFT       0u
#define BVR_PE_PAIR_LIMIT_MASK        0x0000FFFFu
#define BVR_PE_OFFS_SHIFT_SHIFT       16u
#define BVR_PE_OFFS_SHIFT_MASK        0x000F0000u

/* PE_OFFS0 and PE_OFFS1 hold one rail's signed offset coefficients, 8
 * fractional bits, in 0.1 mW per tick of summed B - A */
#define BVR_PE_OFFS_LH_SHIFT          0u
#define BVR_PE_OFFS_LH_MASK           0x0000FFFFu
#define BVR_PE_OFFS_HL_SHIFT          16u
#define BVR_PE_OFFS_HL_MASK           0xFFFF0000u

#define BVR_LEARN_SEL_PHASE_SHIFT     0u
#define BVR_LEARN_SEL_PHASE_MASK      0x00000007u
#define BVR_LEARN_SEL_BAND_SHIFT      3u
#define BVR_LEARN_SEL_BAND_MASK       0x00000018u
#define BVR_LEARN_LH_SHIFT            0u
#define BVR_LEARN_LH_MASK             0x000000FFu
#define BVR_LEARN_HL_SHIFT            8u
#define BVR_LEARN_HL_MASK             0x0000FF00u
#define BVR_LEARN_LH_VALID            0x00010000u
#define BVR_LEARN_HL_VALID            0x00020000u

#define BVR_OPT_CONVERGED(r)          (0x1u << (uint32_t)(r))
#define BVR_OPT_TRIM_SETTLED(r)       (0x4u << (uint32_t)(r))
#define BVR_OPT_STALLED(r)            (0x10u << (uint32_t)(r))
#define BVR_OPT_GROUP_SHIFT           8u
#define BVR_OPT_GROUP_MASK            0x00001F00u
#define BVR_OPT_STEP_SHIFT            16u
#define BVR_OPT_STEP_MASK             0x00FF0000u
#define BVR_OPT_DECISIONS_SHIFT       0u
#define BVR_OPT_DECISIONS_MASK        0x0000FFFFu
#define BVR_OPT_DROPS_SHIFT           16u
#define BVR_OPT_DROPS_MASK            0xFFFF0000u

/* PE_DP, PE_Z and PE_D read as 24-bit values and PE_SUM as a 29-bit value,
 * all sign-extended to 32 bits. PE_VARD_HI has the layout of PE_VAR_HI. */
#define BVR_PE_VAR_HI_SHIFT           0u
#define BVR_PE_VAR_HI_MASK            0x00003FFFu
#define BVR_PE_VERDICT_SHIFT          0u
#define BVR_PE_VERDICT_MASK           0x00000003u
#define BVR_PE_VERDICT_NONE           0u
#define BVR_PE_VERDICT_B              1u
#define BVR_PE_VERDICT_A              2u
#define BVR_PE_GROUP_FLAGGED          0x00000004u
#define BVR_PE_BUSY                   0x00000008u
#define BVR_PE_WINDOW_FLAGGED         0x00000010u
#define BVR_PE_ORDER_BAAB             0x00000020u
#define BVR_PE_LEAD_IN                0x00000040u
#define BVR_PE_PAIR_DONE              0x00000080u
#define BVR_PE_POOL_N_SHIFT           8u
#define BVR_PE_POOL_N_MASK            0x00001F00u
#define BVR_PE_GROUPS_SHIFT           16u
#define BVR_PE_GROUPS_MASK            0x001F0000u
#define BVR_PE_PAIR_FLAGGED           0x00200000u

#define BVR_PHASE_STATE_SHIFT(p)      (3u * (uint32_t)(p))
#define BVR_PHASE_STATE_MASK(p)       (0x7u << BVR_PHASE_STATE_SHIFT(p))
#define BVR_PH_OFF                    0u
#define BVR_PH_LS_ON                  1u
#define BVR_PH_DEAD_LH                2u
#define BVR_PH_HS_ON                  3u
#define BVR_PH_DEAD_HL                4u

#define BVR_FIELD_GET(word, name)     (((word) & name##_MASK) >> name##_SHIFT)
#define BVR_FIELD_SET(name, value)    (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define BVR_CTRL_RESET_6P             0x00000001u
#define BVR_CTRL_RESET_4P2            0x00000003u
#define BVR_PWM_CFG_RESET             0x00183020u
#define BVR_COMP_CLAMP_RESET          0x20000040u
#define BVR_PROT_OC_RESET             0x00080190u
#define BVR_PROT_VOLT_RESET           0x0008CE32u
#define BVR_SHARE_RESET               0x01000016u
#define BVR_DT_CFG_RESET              0x00000008u
#define BVR_FE_ERR_CFG_RESET          0x03000000u
#define BVR_FE_ERR_FROZEN_RESET       0x00000100u
#define BVR_FE_ERR_RANGE_RESET        0x007F0080u
#define BVR_FE_IPH_RANGE_RESET        0x01FF0200u
#define BVR_FE_VI_RANGE_RESET         0x0FFF0000u
#define BVR_FE_ERR_CHAN_RESET         0x00400000u
#define BVR_FE_IPH_CHAN_RESET         0x00404001u
#define BVR_FE_VIN_CHAN_RESET         0x00400001u
#define BVR_FE_IIN_CHAN_RESET         0x00404001u
#define BVR_VSET_RESET                0x00010320u
#define BVR_SHED_RESET                0x00400000u
#define BVR_SHED_THR_RESET            0x00640096u
#define BVR_ERR_BAND_RESET            0x0000000Au
#define BVR_COEF01_RESET_6P           0x5271D5CCu
#define BVR_COEF23_RESET_6P           0x0009D7BDu
#define BVR_COEF45_RESET_6P           0x0002FFF9u
#define BVR_COEF_SHIFT_RESET_6P       0x00000002u
#define BVR_COEF01_RESET_4P           0x3656E419u
#define BVR_COEF23_RESET_4P           0x0009E58Cu
#define BVR_COEF45_RESET_4P           0x0002FFF9u
#define BVR_COEF_SHIFT_RESET_4P       0x00000002u
#define BVR_COEF01_RESET_2P           0x65FCCAFCu
#define BVR_COEF23_RESET_2P           0x0011CEF4u
#define BVR_COEF45_RESET_2P           0x0004FFF3u
#define BVR_COEF_SHIFT_RESET_2P       0x00000003u
#define BVR_BAND_THR01_RESET          0x015E0096u
#define BVR_BAND_THR2H_RESET          0x00140258u
#define BVR_DT_LIVE_RESET             0x0000CDCDu
#define BVR_DT_CMD_RESET              0x0000CDCDu
#define BVR_FLOOR_RESET               0x00000000u
#define BVR_DT_TABLE_RESET            0x0000CDCDu
#define BVR_OPT_CTRL_RESET            0x40100400u
#define BVR_OPT_SETTLE_RESET          0x00000100u
#define BVR_PE_CFG_RESET              0x30040807u
#define BVR_PE_VAR_INIT_RESET         0x01000000u
#define BVR_PE_LIMITS_RESET           0x00140008u
#define BVR_LEARN_SEL_RESET           0x00000000u
#define BVR_OPT_POOL_RESET            0x00041082u
#define BVR_PE_CONTRAST_RESET         0x00000FA0u
#define BVR_PE_PAIR_RESET             0x000309C4u

/* Coefficient reset words of a rail: the six-phase bank, or the four- and
 * two-phase banks of rails 0 and 1 in the 4+2 build */
#define BVR_COEF_RESET_SELECT(name, rails, rail) \
  ((rails) == 1 ? name##_6P : ((rail) == 0 ? name##_4P : name##_2P))
#define BVR_COEF01_RESET(rails, rail)      BVR_COEF_RESET_SELECT(BVR_COEF01_RESET, rails, rail)
#define BVR_COEF23_RESET(rails, rail)      BVR_COEF_RESET_SELECT(BVR_COEF23_RESET, rails, rail)
#define BVR_COEF45_RESET(rails, rail)      BVR_COEF_RESET_SELECT(BVR_COEF45_RESET, rails, rail)
#define BVR_COEF_SHIFT_RESET(rails, rail)  BVR_COEF_RESET_SELECT(BVR_COEF_SHIFT_RESET, rails, rail)

#endif /* BVR_REGS_H */
