/* Loire-VRC register map */
#ifndef LVR_REGS_H
#define LVR_REGS_H

#include <stdint.h>

#if !defined(LVR_NUM_RAILS) || !defined(LVR_NUM_PHASES)
#error "define LVR_NUM_RAILS and LVR_NUM_PHASES before including lvr_regs.h"
#endif

/* Access types */
#define LVR_ACC_RO  0u
#define LVR_ACC_RW  1u
#define LVR_ACC_SH  2u
#define LVR_ACC_BK  3u
#define LVR_ACC_W1C 4u
#define LVR_ACC_CMD 5u

/* Register flags: shadowed, driven by the hardware, bank storage */
#define LVR_FLAG_SHADOWED 0x1u
#define LVR_FLAG_LIVE     0x2u
#define LVR_FLAG_BANKED   0x4u

/* Field helpers */
#define LVR_FIELD_MASK(shift, width) ((0xFFFFFFFFu >> (32u - (width))) << (shift))
#define LVR_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define LVR_FIELD_SET(field, x) (((uint32_t)(x) << field##_SHIFT) & field##_MASK)

/* Block addresses */
#define LVR_A_RAIL_BASE   0x100u
#define LVR_A_RAIL_STRIDE 0x100u
#define LVR_A_TRANS_BASE  0x300u
#define LVR_A_TRANS_STRIDE 0x040u
#define LVR_A_BANK_BASE   0x400u
#define LVR_A_BANK_STRIDE 0x080u
#define LVR_A_PHASE_BASE  0x800u
#define LVR_A_PHASE_STRIDE 0x010u
#define LVR_A_PHCFG_BASE  0x900u

#define LVR_RAIL_REG(r, off) (LVR_A_RAIL_BASE + LVR_A_RAIL_STRIDE * (uint32_t)(r) + (off))
#define LVR_TRANS_REG(r, off) (LVR_A_TRANS_BASE + LVR_A_TRANS_STRIDE * (uint32_t)(r) + (off))
#define LVR_BANK_REG(r, b, off) \
  (LVR_A_BANK_BASE + LVR_A_RAIL_STRIDE * (uint32_t)(r) + LVR_A_BANK_STRIDE * (uint32_t)(b) + (off))
#define LVR_PHASE_REG(p, off) (LVR_A_PHASE_BASE + LVR_A_PHASE_STRIDE * (uint32_t)(p) + (off))
#define LVR_PHCFG_REG(p, off) (LVR_A_PHCFG_BASE + LVR_A_PHASE_STRIDE * (uint32_t)(p) + (off))

/* Build-dependent values */
#define LVR_PHASE_BITS (0xFFFFFFFFu >> (32u - (uint32_t)(LVR_NUM_PHASES)))
#define LVR_RST_BUILD \
  (((uint32_t)(LVR_NUM_PHASES) << 16) | ((uint32_t)(LVR_NUM_RAILS) << 8) | LVR_VERSION)
#define LVR_RST_PHASE_EN LVR_PHASE_BITS
#define LVR_ACC_PHASE_MAP ((LVR_NUM_RAILS) > 1 ? LVR_ACC_RW : LVR_ACC_RO)
#define LVR_WM_PHASE_MAP ((LVR_NUM_RAILS) > 1 ? LVR_PHASE_BITS : 0u)

/* ------------------------------------------------------------------------ */
/* Global registers                                                          */

#define LVR_A_ID           0x000u
#define LVR_A_BUILD        0x004u
#define LVR_A_IRQ_SUMMARY  0x008u
#define LVR_A_PHASE_MAP    0x010u
#define LVR_A_PHASE_EN     0x014u
#define LVR_A_TIMESTAMP    0x018u
#define LVR_A_CVT_STATUS   0x020u
#define LVR_A_CVT_IRQ_MASK 0x024u
#define LVR_A_CVT_DROP0    0x028u
#define LVR_A_CVT_DROP1    0x02Cu

#define LVR_ID_VALUE 0x4C565243u
#define LVR_VERSION  1u

#define LVR_ID_VALUE_SHIFT 0u
#define LVR_ID_VALUE_MASK  0xFFFFFFFFu

#define LVR_BUILD_VERSION_SHIFT 0u
#define LVR_BUILD_VERSION_MASK  LVR_FIELD_MASK(0u, 4u)
#define LVR_BUILD_RAILS_SHIFT   8u
#define LVR_BUILD_RAILS_MASK    LVR_FIELD_MASK(8u, 2u)
#define LVR_BUILD_PHASES_SHIFT  16u
#define LVR_BUILD_PHASES_MASK   LVR_FIELD_MASK(16u, 5u)

#define LVR_IRQ_SUMMARY_RAIL(r)    (1u << (r))
#define LVR_IRQ_SUMMARY_CVT_SHIFT  8u
#define LVR_IRQ_SUMMARY_CVT_MASK   LVR_FIELD_MASK(8u, 1u)
#define LVR_IRQ_SUMMARY_TEL_SHIFT  9u
#define LVR_IRQ_SUMMARY_TEL_MASK   LVR_FIELD_MASK(9u, 1u)

#define LVR_PHASE_MAP_RAIL(p) (1u << (p))
#define LVR_PHASE_EN_PHASE(p) (1u << (p))
#define LVR_TIMESTAMP_VALUE_SHIFT 0u
#define LVR_TIMESTAMP_VALUE_MASK  0xFFFFFFFFu

/* CVT_STATUS and CVT_IRQ_MASK bits */
#define LVR_CVT_EADC 0x1u
#define LVR_CVT_IADC 0x2u
#define LVR_CVT_VADC 0x4u
#define LVR_CVT_TADC 0x8u
#define LVR_CVT_ALL  0xFu

#define LVR_CVT_DROP0_EADC_SHIFT 0u
#define LVR_CVT_DROP0_EADC_MASK  LVR_FIELD_MASK(0u, 16u)
#define LVR_CVT_DROP0_IADC_SHIFT 16u
#define LVR_CVT_DROP0_IADC_MASK  LVR_FIELD_MASK(16u, 16u)
#define LVR_CVT_DROP1_VADC_SHIFT 0u
#define LVR_CVT_DROP1_VADC_MASK  LVR_FIELD_MASK(0u, 16u)
#define LVR_CVT_DROP1_TADC_SHIFT 16u
#define LVR_CVT_DROP1_TADC_MASK  LVR_FIELD_MASK(16u, 16u)

/* ------------------------------------------------------------------------ */
/* Rail registers, offsets within a rail block                               */

#define LVR_R_REF_SETPOINT 0x00u
#define LVR_R_REF_SLEW     0x04u
#define LVR_R_REF_SS_SLEW  0x08u
#define LVR_R_REF_MARGIN   0x0Cu
#define LVR_R_REF_TRIM     0x10u
#define LVR_R_REF_CTRL     0x14u
#define LVR_R_EFE_CAL      0x18u
#define LVR_R_EFE_OUTLIER  0x1Cu
#define LVR_R_FF_CTRL      0x20u
#define LVR_R_FF_RECIP     0x24u
#define LVR_R_PWM_PERIOD   0x28u
#define LVR_R_PWM_MIN_ON   0x2Cu
#define LVR_R_PWM_MIN_OFF  0x30u
#define LVR_R_PWM_MAX_DUTY 0x34u
#define LVR_R_PWM_CTRL     0x38u
#define LVR_R_PHM_CTRL     0x3Cu
#define LVR_R_PROT_VOUT    0x40u
#define LVR_R_PROT_OV_ABS  0x44u
#define LVR_R_PROT_VIN     0x48u
#define LVR_R_PROT_LOF     0x4Cu
#define LVR_R_PROT_RESP    0x50u
#define LVR_R_PROT_RETRY   0x54u
#define LVR_R_PROT_OT      0x58u
#define LVR_R_ISN_CTRL     0x5Cu
#define LVR_R_ISN_TEMP     0x60u
#define LVR_R_BAL_CTRL     0x64u
#define LVR_R_BAL_LIMIT    0x68u
#define LVR_R_PROT_OC      0x6Cu
#define LVR_R_PROT_TOC     0x70u
#define LVR_R_PROT_OV_HOLD 0x74u
#define LVR_R_PROT_SLEW    0x78u
#define LVR_R_RAIL_CTRL    0x80u
#define LVR_R_COMMIT       0x84u
#define LVR_R_BANK_CTRL    0x88u
#define LVR_R_RAIL_STATUS  0x8Cu
#define LVR_R_STATUS       0x90u
#define LVR_R_IRQ_MASK     0x94u
#define LVR_R_FIRST_FAULT  0x98u
#define LVR_R_REF_STATUS   0x9Cu
#define LVR_R_COUNTS       0xA0u
#define LVR_R_RETRY_COUNT  0xA4u
#define LVR_R_LOST         0xA8u
#define LVR_R_LAST_U       0xACu
#define LVR_R_LAST_TON     0xB0u
#define LVR_R_VIN          0xB4u
#define LVR_R_ISN_TOTAL    0xB8u
#define LVR_R_CAP_VALUE(c) (0xC0u + 8u * (uint32_t)(c))
#define LVR_R_CAP_TIME(c)  (0xC4u + 8u * (uint32_t)(c))

/* Reset values */
#define LVR_RST_REF_SLEW     0x100u
#define LVR_RST_REF_SS_SLEW  0x40u
#define LVR_RST_REF_TRIM     0x40000u
#define LVR_RST_EFE_CAL      0x4000000u
#define LVR_RST_FF_CTRL      0x41u
#define LVR_RST_FF_RECIP     0x6D3A0u
#define LVR_RST_PWM_PERIOD   400u
#define LVR_RST_PWM_MIN_ON   128u
#define LVR_RST_PWM_MIN_OFF  128u
#define LVR_RST_PWM_MAX_DUTY 922u
#define LVR_RST_PWM_CTRL     0x40u
#define LVR_RST_PHM_CTRL     0x1008u
#define LVR_RST_PROT_VOUT    0x641464u
#define LVR_RST_PROT_OV_ABS  6000u
#define LVR_RST_PROT_VIN     0x7080640u
#define LVR_RST_PROT_LOF     64u
#define LVR_RST_PROT_RETRY   0x30064u
#define LVR_RST_PROT_OT      0x2A402F4u
#define LVR_RST_ISN_CTRL     0x40960u
#define LVR_RST_ISN_TEMP     0x1640000u
#define LVR_RST_BAL_CTRL     0x101001u
#define LVR_RST_BAL_LIMIT    0x200u
#define LVR_RST_PROT_OC      0x33C00u
#define LVR_RST_PROT_TOC     0x7FFFFu
#define LVR_RST_PROT_OV_HOLD 100u
#define LVR_RST_PROT_SLEW    0x100u

/* Shadowed rail fields */
#define LVR_REF_SETPOINT_CODE_SHIFT 0u
#define LVR_REF_SETPOINT_CODE_MASK  LVR_FIELD_MASK(0u, 13u)
#define LVR_REF_SLEW_STEP_SHIFT     0u
#define LVR_REF_SLEW_STEP_MASK      LVR_FIELD_MASK(0u, 16u)
#define LVR_REF_SS_SLEW_STEP_SHIFT  0u
#define LVR_REF_SS_SLEW_STEP_MASK   LVR_FIELD_MASK(0u, 16u)
#define LVR_REF_MARGIN_HI_SHIFT     0u
#define LVR_REF_MARGIN_HI_MASK      LVR_FIELD_MASK(0u, 10u)
#define LVR_REF_MARGIN_LO_SHIFT     16u
#define LVR_REF_MARGIN_LO_MASK      LVR_FIELD_MASK(16u, 10u)
#define LVR_REF_TRIM_TRIM_SHIFT     0u
#define LVR_REF_TRIM_TRIM_MASK      LVR_FIELD_MASK(0u, 12u)
#define LVR_REF_TRIM_HYST_SHIFT     16u
#define LVR_REF_TRIM_HYST_MASK      LVR_FIELD_MASK(16u, 4u)
#define LVR_REF_CTRL_MARGIN_SHIFT   0u
#define LVR_REF_CTRL_MARGIN_MASK    LVR_FIELD_MASK(0u, 2u)
#define LVR_EFE_CAL_OFFSET_SHIFT    0u
#define LVR_EFE_CAL_OFFSET_MASK     LVR_FIELD_MASK(0u, 9u)
#define LVR_EFE_CAL_GAIN_SHIFT      16u
#define LVR_EFE_CAL_GAIN_MASK       LVR_FIELD_MASK(16u, 11u)
#define LVR_EFE_OUTLIER_TH_SHIFT    0u
#define LVR_EFE_OUTLIER_TH_MASK     LVR_FIELD_MASK(0u, 9u)
#define LVR_EFE_OUTLIER_MAX_SHIFT   16u
#define LVR_EFE_OUTLIER_MAX_MASK    LVR_FIELD_MASK(16u, 4u)
#define LVR_FF_CTRL_EN_SHIFT        0u
#define LVR_FF_CTRL_EN_MASK         LVR_FIELD_MASK(0u, 1u)
#define LVR_FF_CTRL_FILT_SHIFT      4u
#define LVR_FF_CTRL_FILT_MASK       LVR_FIELD_MASK(4u, 3u)
#define LVR_FF_RECIP_VALUE_SHIFT    0u
#define LVR_FF_RECIP_VALUE_MASK     LVR_FIELD_MASK(0u, 23u)
#define LVR_PWM_PERIOD_CYCLES_SHIFT 0u
#define LVR_PWM_PERIOD_CYCLES_MASK  LVR_FIELD_MASK(0u, 11u)
#define LVR_PWM_MIN_ON_TIME_SHIFT   0u
#define LVR_PWM_MIN_ON_TIME_MASK    LVR_FIELD_MASK(0u, 12u)
#define LVR_PWM_MIN_OFF_TIME_SHIFT  0u
#define LVR_PWM_MIN_OFF_TIME_MASK   LVR_FIELD_MASK(0u, 12u)
#define LVR_PWM_MAX_DUTY_DUTY_SHIFT 0u
#define LVR_PWM_MAX_DUTY_DUTY_MASK  LVR_FIELD_MASK(0u, 10u)
#define LVR_PWM_CTRL_DE_SHIFT       0u
#define LVR_PWM_CTRL_DE_MASK        LVR_FIELD_MASK(0u, 1u)
#define LVR_PWM_CTRL_STALE_SHIFT    4u
#define LVR_PWM_CTRL_STALE_MASK     LVR_FIELD_MASK(4u, 4u)
#define LVR_PHM_CTRL_STEP_SHIFT     0u
#define LVR_PHM_CTRL_STEP_MASK      LVR_FIELD_MASK(0u, 8u)
#define LVR_PHM_CTRL_RAMP_SHIFT     8u
#define LVR_PHM_CTRL_RAMP_MASK      LVR_FIELD_MASK(8u, 8u)
#define LVR_PROT_VOUT_OV_TH_SHIFT   0u
#define LVR_PROT_VOUT_OV_TH_MASK    LVR_FIELD_MASK(0u, 8u)
#define LVR_PROT_VOUT_OV_REL_SHIFT  8u
#define LVR_PROT_VOUT_OV_REL_MASK   LVR_FIELD_MASK(8u, 8u)
#define LVR_PROT_VOUT_UV_TH_SHIFT   16u
#define LVR_PROT_VOUT_UV_TH_MASK    LVR_FIELD_MASK(16u, 8u)
#define LVR_PROT_OV_ABS_CODE_SHIFT  0u
#define LVR_PROT_OV_ABS_CODE_MASK   LVR_FIELD_MASK(0u, 13u)
#define LVR_PROT_VIN_UV_SHIFT       0u
#define LVR_PROT_VIN_UV_MASK        LVR_FIELD_MASK(0u, 12u)
#define LVR_PROT_VIN_REL_SHIFT      16u
#define LVR_PROT_VIN_REL_MASK       LVR_FIELD_MASK(16u, 12u)
#define LVR_PROT_LOF_TIME_SHIFT     0u
#define LVR_PROT_LOF_TIME_MASK      LVR_FIELD_MASK(0u, 16u)
#define LVR_PROT_RESP_SHIFT(c)      (2u * (uint32_t)(c))
#define LVR_PROT_RESP_MASK(c)       LVR_FIELD_MASK(2u * (uint32_t)(c), 2u)
#define LVR_PROT_RESP_ALL_MASK      LVR_FIELD_MASK(0u, 14u)
#define LVR_PROT_RETRY_WAIT_SHIFT   0u
#define LVR_PROT_RETRY_WAIT_MASK    LVR_FIELD_MASK(0u, 16u)
#define LVR_PROT_RETRY_COUNT_SHIFT  16u
#define LVR_PROT_RETRY_COUNT_MASK   LVR_FIELD_MASK(16u, 8u)
#define LVR_PROT_OT_TH_SHIFT        0u
#define LVR_PROT_OT_TH_MASK         LVR_FIELD_MASK(0u, 10u)
#define LVR_PROT_OT_REL_SHIFT       16u
#define LVR_PROT_OT_REL_MASK        LVR_FIELD_MASK(16u, 10u)
#define LVR_ISN_CTRL_VF_SHIFT       0u
#define LVR_ISN_CTRL_VF_MASK        LVR_FIELD_MASK(0u, 12u)
#define LVR_ISN_CTRL_RETIRE_SHIFT   16u
#define LVR_ISN_CTRL_RETIRE_MASK    LVR_FIELD_MASK(16u, 4u)
#define LVR_ISN_TEMP_TC_SHIFT       0u
#define LVR_ISN_TEMP_TC_MASK        LVR_FIELD_MASK(0u, 12u)
#define LVR_ISN_TEMP_TREF_SHIFT     16u
#define LVR_ISN_TEMP_TREF_MASK      LVR_FIELD_MASK(16u, 10u)
#define LVR_BAL_CTRL_EN_SHIFT       0u
#define LVR_BAL_CTRL_EN_MASK        LVR_FIELD_MASK(0u, 1u)
#define LVR_BAL_CTRL_KP_SHIFT       8u
#define LVR_BAL_CTRL_KP_MASK        LVR_FIELD_MASK(8u, 8u)
#define LVR_BAL_CTRL_KI_SHIFT       16u
#define LVR_BAL_CTRL_KI_MASK        LVR_FIELD_MASK(16u, 8u)
#define LVR_BAL_LIMIT_TRIM_SHIFT    0u
#define LVR_BAL_LIMIT_TRIM_MASK     LVR_FIELD_MASK(0u, 12u)
#define LVR_PROT_OC_LIMIT_SHIFT     0u
#define LVR_PROT_OC_LIMIT_MASK      LVR_FIELD_MASK(0u, 15u)
#define LVR_PROT_OC_COUNT_SHIFT     16u
#define LVR_PROT_OC_COUNT_MASK      LVR_FIELD_MASK(16u, 4u)
#define LVR_PROT_TOC_LIMIT_SHIFT    0u
#define LVR_PROT_TOC_LIMIT_MASK     LVR_FIELD_MASK(0u, 20u)
#define LVR_PROT_OV_HOLD_TIME_SHIFT 0u
#define LVR_PROT_OV_HOLD_TIME_MASK  LVR_FIELD_MASK(0u, 16u)
#define LVR_PROT_SLEW_RATE_SHIFT    0u
#define LVR_PROT_SLEW_RATE_MASK     LVR_FIELD_MASK(0u, 16u)

/* Live rail fields */
#define LVR_RAIL_CTRL_EN_SHIFT    0u
#define LVR_RAIL_CTRL_EN_MASK     LVR_FIELD_MASK(0u, 1u)
#define LVR_COMMIT_GO_SHIFT       0u
#define LVR_COMMIT_GO_MASK        LVR_FIELD_MASK(0u, 1u)
#define LVR_BANK_CTRL_SWAP_SHIFT  0u
#define LVR_BANK_CTRL_SWAP_MASK   LVR_FIELD_MASK(0u, 1u)

#define LVR_RAIL_STATUS_SEQ_SHIFT      0u
#define LVR_RAIL_STATUS_SEQ_MASK       LVR_FIELD_MASK(0u, 3u)
#define LVR_RAIL_STATUS_REF_SHIFT      3u
#define LVR_RAIL_STATUS_REF_MASK       LVR_FIELD_MASK(3u, 3u)
#define LVR_RAIL_STATUS_PREBIAS_SHIFT  6u
#define LVR_RAIL_STATUS_PREBIAS_MASK   LVR_FIELD_MASK(6u, 1u)
#define LVR_RAIL_STATUS_DE_SHIFT       7u
#define LVR_RAIL_STATUS_DE_MASK        LVR_FIELD_MASK(7u, 1u)
#define LVR_RAIL_STATUS_COMMIT_PENDING_SHIFT 8u
#define LVR_RAIL_STATUS_COMMIT_PENDING_MASK  LVR_FIELD_MASK(8u, 1u)
#define LVR_RAIL_STATUS_SWAP_PENDING_SHIFT   9u
#define LVR_RAIL_STATUS_SWAP_PENDING_MASK    LVR_FIELD_MASK(9u, 1u)
#define LVR_RAIL_STATUS_ACTIVE_BANK_SHIFT    10u
#define LVR_RAIL_STATUS_ACTIVE_BANK_MASK     LVR_FIELD_MASK(10u, 1u)
#define LVR_RAIL_STATUS_SWAP_READY_SHIFT     11u
#define LVR_RAIL_STATUS_SWAP_READY_MASK      LVR_FIELD_MASK(11u, 1u)
#define LVR_RAIL_STATUS_CLAMP_HI_SHIFT       12u
#define LVR_RAIL_STATUS_CLAMP_HI_MASK        LVR_FIELD_MASK(12u, 1u)
#define LVR_RAIL_STATUS_CLAMP_LO_SHIFT       13u
#define LVR_RAIL_STATUS_CLAMP_LO_MASK        LVR_FIELD_MASK(13u, 1u)
#define LVR_RAIL_STATUS_SWITCHING_SHIFT      14u
#define LVR_RAIL_STATUS_SWITCHING_MASK       LVR_FIELD_MASK(14u, 1u)
#define LVR_RAIL_STATUS_STALE_SHIFT          15u
#define LVR_RAIL_STATUS_STALE_MASK           LVR_FIELD_MASK(15u, 1u)
#define LVR_RAIL_STATUS_DCM_SHIFT            16u
#define LVR_RAIL_STATUS_DCM_MASK             LVR_FIELD_MASK(16u, 1u)

/* STATUS, IRQ_MASK and FIRST_FAULT bits */
#define LVR_STATUS_FAULT(c)        (1u << (c))
#define LVR_STATUS_FAULT_SHIFT     0u
#define LVR_STATUS_FAULT_MASK      LVR_FIELD_MASK(0u, 7u)
#define LVR_STATUS_EFE_SAT         (1u << 8)
#define LVR_STATUS_EFE_OUTLIER     (1u << 9)
#define LVR_STATUS_COMP_OVERRUN    (1u << 10)
#define LVR_STATUS_STALE           (1u << 11)
#define LVR_STATUS_ISN_UNEXP       (1u << 12)
#define LVR_STATUS_ISN_OVERRUN     (1u << 13)
#define LVR_STATUS_ISN_TEMP        (1u << 14)
#define LVR_STATUS_NLT_EVENT       (1u << 15)
#define LVR_STATUS_PHM_FAST        (1u << 16)
#define LVR_STATUS_EVENT_SHIFT     8u
#define LVR_STATUS_EVENT_MASK      LVR_FIELD_MASK(8u, 9u)
#define LVR_STATUS_ALL             (LVR_STATUS_FAULT_MASK | LVR_STATUS_EVENT_MASK)
#define LVR_IRQ_MASK_ALL           LVR_FIELD_MASK(0u, 17u)

#define LVR_FIRST_FAULT_CLASS(c)   (1u << (c))
#define LVR_FIRST_FAULT_SHIFT      0u
#define LVR_FIRST_FAULT_MASK       LVR_FIELD_MASK(0u, 7u)
#define LVR_REF_STATUS_DAC_SHIFT   0u
#define LVR_REF_STATUS_DAC_MASK    LVR_FIELD_MASK(0u, 13u)
#define LVR_COUNTS_OVERRUN_SHIFT   0u
#define LVR_COUNTS_OVERRUN_MASK    LVR_FIELD_MASK(0u, 16u)
#define LVR_COUNTS_OUTLIER_SHIFT   16u
#define LVR_COUNTS_OUTLIER_MASK    LVR_FIELD_MASK(16u, 16u)
#define LVR_RETRY_COUNT_USED_SHIFT 0u
#define LVR_RETRY_COUNT_USED_MASK  LVR_FIELD_MASK(0u, 8u)
#define LVR_LOST_SHIFT(c)          (4u * (uint32_t)(c))
#define LVR_LOST_MASK(c)           LVR_FIELD_MASK(4u * (uint32_t)(c), 4u)
#define LVR_LAST_U_VALUE_SHIFT     0u
#define LVR_LAST_U_VALUE_MASK      LVR_FIELD_MASK(0u, 18u)
#define LVR_LAST_TON_VALUE_SHIFT   0u
#define LVR_LAST_TON_VALUE_MASK    LVR_FIELD_MASK(0u, 20u)
#define LVR_VIN_CODE_SHIFT         0u
#define LVR_VIN_CODE_MASK          LVR_FIELD_MASK(0u, 12u)
#define LVR_CAP_VALUE_VALUE_SHIFT  0u
#define LVR_CAP_VALUE_VALUE_MASK   LVR_FIELD_MASK(0u, 16u)
#define LVR_CAP_VALUE_SOURCE_SHIFT 16u
#define LVR_CAP_VALUE_SOURCE_MASK  LVR_FIELD_MASK(16u, 5u)
#define LVR_CAP_VALUE_VALID_SHIFT  31u
#define LVR_CAP_VALUE_VALID_MASK   LVR_FIELD_MASK(31u, 1u)
#define LVR_CAP_TIME_VALUE_SHIFT   0u
#define LVR_CAP_TIME_VALUE_MASK    0xFFFFFFFFu
#define LVR_ISN_TOTAL_CURRENT_SHIFT 0u
#define LVR_ISN_TOTAL_CURRENT_MASK  LVR_FIELD_MASK(0u, 20u)
#define LVR_ISN_TOTAL_PHASES_SHIFT  24u
#define LVR_ISN_TOTAL_PHASES_MASK   LVR_FIELD_MASK(24u, 5u)

/* Codes */
#define LVR_SEQ_OFF       0u
#define LVR_SEQ_SOFTSTART 1u
#define LVR_SEQ_ON        2u
#define LVR_SEQ_SOFTSTOP  3u
#define LVR_SEQ_SHUTDOWN  4u
#define LVR_SEQ_WAIT      5u
#define LVR_SEQ_LATCHED   6u

#define LVR_REFST_IDLE 0u
#define LVR_REFST_PARK 1u
#define LVR_REFST_RAMP 2u
#define LVR_REFST_REG  3u
#define LVR_REFST_STOP 4u
#define LVR_REFST_HOLD 5u

#define LVR_FC_PHASE_OC 0u
#define LVR_FC_TOTAL_OC 1u
#define LVR_FC_OV       2u
#define LVR_FC_UV       3u
#define LVR_FC_OT       4u
#define LVR_FC_VIN_UV   5u
#define LVR_FC_LOF      6u
#define LVR_NUM_CLASSES 7u

#define LVR_RESP_LATCH  0u
#define LVR_RESP_HICCUP 1u
#define LVR_RESP_RETRY  2u

#define LVR_MARGIN_NONE 0u
#define LVR_MARGIN_HIGH 1u
#define LVR_MARGIN_LOW  2u

/* ------------------------------------------------------------------------ */
/* Rail transient registers, offsets within a transient block                */

#define LVR_T_NLT_CTRL   0x00u
#define LVR_T_NLT_UNDER  0x04u
#define LVR_T_NLT_OVER   0x08u
#define LVR_T_NLT_RPATH  0x0Cu
#define LVR_T_LL_CTRL    0x10u
#define LVR_T_PHM_AUTO   0x14u
#define LVR_T_PHM_THR    0x18u
#define LVR_T_PHM_CAP    0x1Cu
#define LVR_T_NLT_STATUS 0x20u
#define LVR_T_NLT_COUT   0x24u

#define LVR_RST_NLT_CTRL  0xFFFF04u
#define LVR_RST_NLT_UNDER 0x50028u
#define LVR_RST_NLT_OVER  0x50028u
#define LVR_RST_NLT_RPATH 0x1893u
#define LVR_RST_NLT_COUT  0x96u
#define LVR_RST_LL_CTRL   0x40000u
#define LVR_RST_PHM_AUTO  0x4010010u
#define LVR_RST_PHM_THR   0x14001E00u
#define LVR_RST_PHM_CAP   0x63000u

#define LVR_NLT_CTRL_EN_SHIFT       0u
#define LVR_NLT_CTRL_EN_MASK        LVR_FIELD_MASK(0u, 1u)
#define LVR_NLT_CTRL_K_SHIFT        1u
#define LVR_NLT_CTRL_K_MASK         LVR_FIELD_MASK(1u, 3u)
#define LVR_NLT_CTRL_MAX_DUR_SHIFT  8u
#define LVR_NLT_CTRL_MAX_DUR_MASK   LVR_FIELD_MASK(8u, 8u)
#define LVR_NLT_CTRL_EXIT_SHIFT     16u
#define LVR_NLT_CTRL_EXIT_MASK      LVR_FIELD_MASK(16u, 8u)
#define LVR_NLT_CTRL_LATE_SHIFT     24u
#define LVR_NLT_CTRL_LATE_MASK      LVR_FIELD_MASK(24u, 4u)
#define LVR_NLT_UNDER_MAG_SHIFT     0u
#define LVR_NLT_UNDER_MAG_MASK      LVR_FIELD_MASK(0u, 9u)
#define LVR_NLT_UNDER_SLOPE_SHIFT   16u
#define LVR_NLT_UNDER_SLOPE_MASK    LVR_FIELD_MASK(16u, 9u)
#define LVR_NLT_OVER_MAG_SHIFT      0u
#define LVR_NLT_OVER_MAG_MASK       LVR_FIELD_MASK(0u, 9u)
#define LVR_NLT_OVER_SLOPE_SHIFT    16u
#define LVR_NLT_OVER_SLOPE_MASK     LVR_FIELD_MASK(16u, 9u)
#define LVR_NLT_RPATH_VALUE_SHIFT   0u
#define LVR_NLT_RPATH_VALUE_MASK    LVR_FIELD_MASK(0u, 16u)
#define LVR_NLT_COUT_VALUE_SHIFT    0u
#define LVR_NLT_COUT_VALUE_MASK     LVR_FIELD_MASK(0u, 16u)
#define LVR_NLT_COUT_TAU_SHIFT      16u
#define LVR_NLT_COUT_TAU_MASK       LVR_FIELD_MASK(16u, 16u)
#define LVR_LL_CTRL_R_SHIFT         0u
#define LVR_LL_CTRL_R_MASK          LVR_FIELD_MASK(0u, 16u)
#define LVR_LL_CTRL_FILT_SHIFT      16u
#define LVR_LL_CTRL_FILT_MASK       LVR_FIELD_MASK(16u, 4u)
#define LVR_PHM_AUTO_EN_SHIFT       0u
#define LVR_PHM_AUTO_EN_MASK        LVR_FIELD_MASK(0u, 1u)
#define LVR_PHM_AUTO_MIN_SHIFT      4u
#define LVR_PHM_AUTO_MIN_MASK       LVR_FIELD_MASK(4u, 5u)
#define LVR_PHM_AUTO_MAX_SHIFT      12u
#define LVR_PHM_AUTO_MAX_MASK       LVR_FIELD_MASK(12u, 5u)
#define LVR_PHM_AUTO_DWELL_SHIFT    20u
#define LVR_PHM_AUTO_DWELL_MASK     LVR_FIELD_MASK(20u, 12u)
#define LVR_PHM_THR_ADD_SHIFT       0u
#define LVR_PHM_THR_ADD_MASK        LVR_FIELD_MASK(0u, 16u)
#define LVR_PHM_THR_SHED_SHIFT      16u
#define LVR_PHM_THR_SHED_MASK       LVR_FIELD_MASK(16u, 16u)
#define LVR_PHM_CAP_CAP_SHIFT       0u
#define LVR_PHM_CAP_CAP_MASK        LVR_FIELD_MASK(0u, 16u)
#define LVR_PHM_CAP_FILT_SHIFT      16u
#define LVR_PHM_CAP_FILT_MASK       LVR_FIELD_MASK(16u, 4u)
#define LVR_NLT_STATUS_STATE_SHIFT  0u
#define LVR_NLT_STATUS_STATE_MASK   LVR_FIELD_MASK(0u, 2u)
#define LVR_NLT_STATUS_EVENTS_SHIFT 8u
#define LVR_NLT_STATUS_EVENTS_MASK  LVR_FIELD_MASK(8u, 8u)
#define LVR_NLT_STATUS_COUNT_SHIFT  16u
#define LVR_NLT_STATUS_COUNT_MASK   LVR_FIELD_MASK(16u, 5u)

/* NLT_STATUS event states */
#define LVR_NLT_NONE    0u
#define LVR_NLT_OVERLAP 1u
#define LVR_NLT_BLANK   2u

/* ------------------------------------------------------------------------ */
/* Coefficient banks, offsets within a bank block                            */

#define LVR_B_KP      0x00u
#define LVR_B_KI      0x04u
#define LVR_B_KD      0x08u
#define LVR_B_POLE    0x0Cu
#define LVR_B_INT_MAX 0x10u
#define LVR_B_INT_MIN 0x14u
#define LVR_B_U_MAX   0x18u
#define LVR_B_U_MIN   0x1Cu
#define LVR_B_GS_BASE 0x20u
#define LVR_B_GS(k)   (LVR_B_GS_BASE + 4u * (uint32_t)(k))
#define LVR_B_KP_DCM  0x60u
#define LVR_B_KI_DCM  0x64u
#define LVR_B_KD_DCM  0x68u

#define LVR_RST_INT_MAX 0x7FFFFu
#define LVR_RST_INT_MIN 0x80000u
#define LVR_RST_U_MAX   0x3FFFFu
#define LVR_RST_GS      0x400u

#define LVR_KP_VALUE_SHIFT      0u
#define LVR_KP_VALUE_MASK       LVR_FIELD_MASK(0u, 18u)
#define LVR_KI_VALUE_SHIFT      0u
#define LVR_KI_VALUE_MASK       LVR_FIELD_MASK(0u, 18u)
#define LVR_KD_VALUE_SHIFT      0u
#define LVR_KD_VALUE_MASK       LVR_FIELD_MASK(0u, 18u)
#define LVR_POLE_VALUE_SHIFT    0u
#define LVR_POLE_VALUE_MASK     LVR_FIELD_MASK(0u, 18u)
#define LVR_INT_MAX_VALUE_SHIFT 0u
#define LVR_INT_MAX_VALUE_MASK  LVR_FIELD_MASK(0u, 20u)
#define LVR_INT_MIN_VALUE_SHIFT 0u
#define LVR_INT_MIN_VALUE_MASK  LVR_FIELD_MASK(0u, 20u)
#define LVR_U_MAX_VALUE_SHIFT   0u
#define LVR_U_MAX_VALUE_MASK    LVR_FIELD_MASK(0u, 18u)
#define LVR_U_MIN_VALUE_SHIFT   0u
#define LVR_U_MIN_VALUE_MASK    LVR_FIELD_MASK(0u, 18u)
#define LVR_GS_GAIN_SHIFT       0u
#define LVR_GS_GAIN_MASK        LVR_FIELD_MASK(0u, 12u)

#define LVR_COEF_MASK   LVR_FIELD_MASK(0u, 18u)
#define LVR_ILIM_MASK   LVR_FIELD_MASK(0u, 20u)
#define LVR_ULIM_MASK   LVR_FIELD_MASK(0u, 18u)
#define LVR_GS_MASK     LVR_FIELD_MASK(0u, 12u)
#define LVR_POLE_MAX    0x1F800u

/* ------------------------------------------------------------------------ */
/* Phase registers, offsets within a phase block                             */

#define LVR_P_STATUS 0x0u
#define LVR_P_TON    0x4u
#define LVR_P_SAMPLE 0x8u
#define LVR_P_OFFSET 0xCu

#define LVR_PH_STATUS_ACTIVE_SHIFT 0u
#define LVR_PH_STATUS_ACTIVE_MASK  LVR_FIELD_MASK(0u, 1u)
#define LVR_PH_STATUS_RAMP_SHIFT   1u
#define LVR_PH_STATUS_RAMP_MASK    LVR_FIELD_MASK(1u, 1u)
#define LVR_PH_STATUS_DE_SHIFT     2u
#define LVR_PH_STATUS_DE_MASK      LVR_FIELD_MASK(2u, 1u)
#define LVR_PH_STATUS_FAULT_SHIFT  3u
#define LVR_PH_STATUS_FAULT_MASK   LVR_FIELD_MASK(3u, 1u)
#define LVR_PH_STATUS_RAIL_SHIFT   4u
#define LVR_PH_STATUS_RAIL_MASK    LVR_FIELD_MASK(4u, 1u)
#define LVR_PH_TON_VALUE_SHIFT     0u
#define LVR_PH_TON_VALUE_MASK      LVR_FIELD_MASK(0u, 20u)
#define LVR_PH_SAMPLE_CURRENT_SHIFT 0u
#define LVR_PH_SAMPLE_CURRENT_MASK  LVR_FIELD_MASK(0u, 10u)
#define LVR_PH_SAMPLE_TEMP_SHIFT    16u
#define LVR_PH_SAMPLE_TEMP_MASK     LVR_FIELD_MASK(16u, 10u)
#define LVR_PH_OFFSET_CYCLES_SHIFT  0u
#define LVR_PH_OFFSET_CYCLES_MASK   LVR_FIELD_MASK(0u, 11u)

/* ------------------------------------------------------------------------ */
/* Phase configuration registers, offsets within a phase configuration block */

#define LVR_Q_ISN_CAL 0x0u
#define LVR_Q_IND     0x4u
#define LVR_Q_CURRENT 0x8u
#define LVR_Q_TRIM    0xCu

#define LVR_RST_ISN_CAL 0x4000040u
#define LVR_RST_IND     150u

#define LVR_ISN_CAL_OFFSET_SHIFT 0u
#define LVR_ISN_CAL_OFFSET_MASK  LVR_FIELD_MASK(0u, 10u)
#define LVR_ISN_CAL_GAIN_SHIFT   16u
#define LVR_ISN_CAL_GAIN_MASK    LVR_FIELD_MASK(16u, 11u)
#define LVR_IND_NH_SHIFT         0u
#define LVR_IND_NH_MASK          LVR_FIELD_MASK(0u, 10u)
#define LVR_CURRENT_AVG_SHIFT    0u
#define LVR_CURRENT_AVG_MASK     LVR_FIELD_MASK(0u, 16u)
#define LVR_CURRENT_MID_SHIFT    16u
#define LVR_CURRENT_MID_MASK     LVR_FIELD_MASK(16u, 16u)
#define LVR_TRIM_VALUE_SHIFT     0u
#define LVR_TRIM_VALUE_MASK      LVR_FIELD_MASK(0u, 12u)

/* ------------------------------------------------------------------------ */
/* Description tables                                                        */

typedef struct {
  const char *name;
  uint32_t offset; /* within the block */
  uint32_t reset;
  uint32_t access; /* LVR_ACC_* */
  uint32_t wmask;  /* bits that a write changes */
  uint32_t flags;  /* LVR_FLAG_* */
} lvr_reg_desc_t;

#define LVR_LIVE_RO LVR_ACC_RO, 0u, LVR_FLAG_LIVE

static const lvr_reg_desc_t lvr_global_regs[] = {
    {"ID", LVR_A_ID, LVR_ID_VALUE, LVR_ACC_RO, 0u, 0u},
    {"BUILD", LVR_A_BUILD, LVR_RST_BUILD, LVR_ACC_RO, 0u, 0u},
    {"IRQ_SUMMARY", LVR_A_IRQ_SUMMARY, 0u, LVR_LIVE_RO},
    {"PHASE_MAP", LVR_A_PHASE_MAP, 0u, LVR_ACC_PHASE_MAP, LVR_WM_PHASE_MAP, 0u},
    {"PHASE_EN", LVR_A_PHASE_EN, LVR_RST_PHASE_EN, LVR_ACC_RW, LVR_PHASE_BITS, 0u},
    {"TIMESTAMP", LVR_A_TIMESTAMP, 0u, LVR_LIVE_RO},
    {"CVT_STATUS", LVR_A_CVT_STATUS, 0u, LVR_ACC_W1C, LVR_CVT_ALL, LVR_FLAG_LIVE},
    {"CVT_IRQ_MASK", LVR_A_CVT_IRQ_MASK, 0u, LVR_ACC_RW, LVR_CVT_ALL, 0u},
    {"CVT_DROP0", LVR_A_CVT_DROP0, 0u, LVR_LIVE_RO},
    {"CVT_DROP1", LVR_A_CVT_DROP1, 0u, LVR_LIVE_RO},
};

static const lvr_reg_desc_t lvr_rail_regs[] = {
    {"REF_SETPOINT", LVR_R_REF_SETPOINT, 0u, LVR_ACC_SH, LVR_REF_SETPOINT_CODE_MASK, LVR_FLAG_SHADOWED},
    {"REF_SLEW", LVR_R_REF_SLEW, LVR_RST_REF_SLEW, LVR_ACC_SH, LVR_REF_SLEW_STEP_MASK, LVR_FLAG_SHADOWED},
    {"REF_SS_SLEW", LVR_R_REF_SS_SLEW, LVR_RST_REF_SS_SLEW, LVR_ACC_SH, LVR_REF_SS_SLEW_STEP_MASK,
     LVR_FLAG_SHADOWED},
    {"REF_MARGIN", LVR_R_REF_MARGIN, 0u, LVR_ACC_SH, LVR_REF_MARGIN_HI_MASK | LVR_REF_MARGIN_LO_MASK,
     LVR_FLAG_SHADOWED},
    {"REF_TRIM", LVR_R_REF_TRIM, LVR_RST_REF_TRIM, LVR_ACC_SH,
     LVR_REF_TRIM_TRIM_MASK | LVR_REF_TRIM_HYST_MASK, LVR_FLAG_SHADOWED},
    {"REF_CTRL", LVR_R_REF_CTRL, 0u, LVR_ACC_SH, LVR_REF_CTRL_MARGIN_MASK, LVR_FLAG_SHADOWED},
    {"EFE_CAL", LVR_R_EFE_CAL, LVR_RST_EFE_CAL, LVR_ACC_SH,
     LVR_EFE_CAL_OFFSET_MASK | LVR_EFE_CAL_GAIN_MASK, LVR_FLAG_SHADOWED},
    {"EFE_OUTLIER", LVR_R_EFE_OUTLIER, 0u, LVR_ACC_SH,
     LVR_EFE_OUTLIER_TH_MASK | LVR_EFE_OUTLIER_MAX_MASK, LVR_FLAG_SHADOWED},
    {"FF_CTRL", LVR_R_FF_CTRL, LVR_RST_FF_CTRL, LVR_ACC_SH,
     LVR_FF_CTRL_EN_MASK | LVR_FF_CTRL_FILT_MASK, LVR_FLAG_SHADOWED},
    {"FF_RECIP", LVR_R_FF_RECIP, LVR_RST_FF_RECIP, LVR_ACC_SH, LVR_FF_RECIP_VALUE_MASK,
     LVR_FLAG_SHADOWED},
    {"PWM_PERIOD", LVR_R_PWM_PERIOD, LVR_RST_PWM_PERIOD, LVR_ACC_SH, LVR_PWM_PERIOD_CYCLES_MASK,
     LVR_FLAG_SHADOWED},
    {"PWM_MIN_ON", LVR_R_PWM_MIN_ON, LVR_RST_PWM_MIN_ON, LVR_ACC_SH, LVR_PWM_MIN_ON_TIME_MASK,
     LVR_FLAG_SHADOWED},
    {"PWM_MIN_OFF", LVR_R_PWM_MIN_OFF, LVR_RST_PWM_MIN_OFF, LVR_ACC_SH, LVR_PWM_MIN_OFF_TIME_MASK,
     LVR_FLAG_SHADOWED},
    {"PWM_MAX_DUTY", LVR_R_PWM_MAX_DUTY, LVR_RST_PWM_MAX_DUTY, LVR_ACC_SH,
     LVR_PWM_MAX_DUTY_DUTY_MASK, LVR_FLAG_SHADOWED},
    {"PWM_CTRL", LVR_R_PWM_CTRL, LVR_RST_PWM_CTRL, LVR_ACC_SH,
     LVR_PWM_CTRL_DE_MASK | LVR_PWM_CTRL_STALE_MASK, LVR_FLAG_SHADOWED},
    {"PHM_CTRL", LVR_R_PHM_CTRL, LVR_RST_PHM_CTRL, LVR_ACC_SH,
     LVR_PHM_CTRL_STEP_MASK | LVR_PHM_CTRL_RAMP_MASK, LVR_FLAG_SHADOWED},
    {"PROT_VOUT", LVR_R_PROT_VOUT, LVR_RST_PROT_VOUT, LVR_ACC_SH,
     LVR_PROT_VOUT_OV_TH_MASK | LVR_PROT_VOUT_OV_REL_MASK | LVR_PROT_VOUT_UV_TH_MASK,
     LVR_FLAG_SHADOWED},
    {"PROT_OV_ABS", LVR_R_PROT_OV_ABS, LVR_RST_PROT_OV_ABS, LVR_ACC_SH, LVR_PROT_OV_ABS_CODE_MASK,
     LVR_FLAG_SHADOWED},
    {"PROT_VIN", LVR_R_PROT_VIN, LVR_RST_PROT_VIN, LVR_ACC_SH,
     LVR_PROT_VIN_UV_MASK | LVR_PROT_VIN_REL_MASK, LVR_FLAG_SHADOWED},
    {"PROT_LOF", LVR_R_PROT_LOF, LVR_RST_PROT_LOF, LVR_ACC_SH, LVR_PROT_LOF_TIME_MASK,
     LVR_FLAG_SHADOWED},
    {"PROT_RESP", LVR_R_PROT_RESP, 0u, LVR_ACC_SH, LVR_PROT_RESP_ALL_MASK, LVR_FLAG_SHADOWED},
    {"PROT_RETRY", LVR_R_PROT_RETRY, LVR_RST_PROT_RETRY, LVR_ACC_SH,
     LVR_PROT_RETRY_WAIT_MASK | LVR_PROT_RETRY_COUNT_MASK, LVR_FLAG_SHADOWED},
    {"PROT_OT", LVR_R_PROT_OT, LVR_RST_PROT_OT, LVR_ACC_SH,
     LVR_PROT_OT_TH_MASK | LVR_PROT_OT_REL_MASK, LVR_FLAG_SHADOWED},
    {"ISN_CTRL", LVR_R_ISN_CTRL, LVR_RST_ISN_CTRL, LVR_ACC_SH,
     LVR_ISN_CTRL_VF_MASK | LVR_ISN_CTRL_RETIRE_MASK, LVR_FLAG_SHADOWED},
    {"ISN_TEMP", LVR_R_ISN_TEMP, LVR_RST_ISN_TEMP, LVR_ACC_SH,
     LVR_ISN_TEMP_TC_MASK | LVR_ISN_TEMP_TREF_MASK, LVR_FLAG_SHADOWED},
    {"BAL_CTRL", LVR_R_BAL_CTRL, LVR_RST_BAL_CTRL, LVR_ACC_SH,
     LVR_BAL_CTRL_EN_MASK | LVR_BAL_CTRL_KP_MASK | LVR_BAL_CTRL_KI_MASK, LVR_FLAG_SHADOWED},
    {"BAL_LIMIT", LVR_R_BAL_LIMIT, LVR_RST_BAL_LIMIT, LVR_ACC_SH, LVR_BAL_LIMIT_TRIM_MASK,
     LVR_FLAG_SHADOWED},
    {"PROT_OC", LVR_R_PROT_OC, LVR_RST_PROT_OC, LVR_ACC_SH,
     LVR_PROT_OC_LIMIT_MASK | LVR_PROT_OC_COUNT_MASK, LVR_FLAG_SHADOWED},
    {"PROT_TOC", LVR_R_PROT_TOC, LVR_RST_PROT_TOC, LVR_ACC_SH, LVR_PROT_TOC_LIMIT_MASK,
     LVR_FLAG_SHADOWED},
    {"PROT_OV_HOLD", LVR_R_PROT_OV_HOLD, LVR_RST_PROT_OV_HOLD, LVR_ACC_SH,
     LVR_PROT_OV_HOLD_TIME_MASK, LVR_FLAG_SHADOWED},
    {"PROT_SLEW", LVR_R_PROT_SLEW, LVR_RST_PROT_SLEW, LVR_ACC_SH, LVR_PROT_SLEW_RATE_MASK,
     LVR_FLAG_SHADOWED},
    {"RAIL_CTRL", LVR_R_RAIL_CTRL, 0u, LVR_ACC_RW, LVR_RAIL_CTRL_EN_MASK, 0u},
    {"COMMIT", LVR_R_COMMIT, 0u, LVR_ACC_CMD, LVR_COMMIT_GO_MASK, 0u},
    {"BANK_CTRL", LVR_R_BANK_CTRL, 0u, LVR_ACC_CMD, LVR_BANK_CTRL_SWAP_MASK, 0u},
    {"RAIL_STATUS", LVR_R_RAIL_STATUS, 0u, LVR_LIVE_RO},
    {"STATUS", LVR_R_STATUS, 0u, LVR_ACC_W1C, LVR_STATUS_ALL, LVR_FLAG_LIVE},
    {"IRQ_MASK", LVR_R_IRQ_MASK, 0u, LVR_ACC_RW, LVR_IRQ_MASK_ALL, 0u},
    {"FIRST_FAULT", LVR_R_FIRST_FAULT, 0u, LVR_LIVE_RO},
    {"REF_STATUS", LVR_R_REF_STATUS, 0u, LVR_LIVE_RO},
    {"COUNTS", LVR_R_COUNTS, 0u, LVR_LIVE_RO},
    {"RETRY_COUNT", LVR_R_RETRY_COUNT, 0u, LVR_LIVE_RO},
    {"LOST", LVR_R_LOST, 0u, LVR_LIVE_RO},
    {"LAST_U", LVR_R_LAST_U, 0u, LVR_LIVE_RO},
    {"LAST_TON", LVR_R_LAST_TON, 0u, LVR_LIVE_RO},
    {"VIN", LVR_R_VIN, 0u, LVR_LIVE_RO},
    {"ISN_TOTAL", LVR_R_ISN_TOTAL, 0u, LVR_LIVE_RO},
    {"CAP_VALUE0", LVR_R_CAP_VALUE(0), 0u, LVR_LIVE_RO},
    {"CAP_TIME0", LVR_R_CAP_TIME(0), 0u, LVR_LIVE_RO},
    {"CAP_VALUE1", LVR_R_CAP_VALUE(1), 0u, LVR_LIVE_RO},
    {"CAP_TIME1", LVR_R_CAP_TIME(1), 0u, LVR_LIVE_RO},
    {"CAP_VALUE2", LVR_R_CAP_VALUE(2), 0u, LVR_LIVE_RO},
    {"CAP_TIME2", LVR_R_CAP_TIME(2), 0u, LVR_LIVE_RO},
    {"CAP_VALUE3", LVR_R_CAP_VALUE(3), 0u, LVR_LIVE_RO},
    {"CAP_TIME3", LVR_R_CAP_TIME(3), 0u, LVR_LIVE_RO},
    {"CAP_VALUE4", LVR_R_CAP_VALUE(4), 0u, LVR_LIVE_RO},
    {"CAP_TIME4", LVR_R_CAP_TIME(4), 0u, LVR_LIVE_RO},
    {"CAP_VALUE5", LVR_R_CAP_VALUE(5), 0u, LVR_LIVE_RO},
    {"CAP_TIME5", LVR_R_CAP_TIME(5), 0u, LVR_LIVE_RO},
    {"CAP_VALUE6", LVR_R_CAP_VALUE(6), 0u, LVR_LIVE_RO},
    {"CAP_TIME6", LVR_R_CAP_TIME(6), 0u, LVR_LIVE_RO},
};

static const lvr_reg_desc_t lvr_trans_regs[] = {
    {"NLT_CTRL", LVR_T_NLT_CTRL, LVR_RST_NLT_CTRL, LVR_ACC_SH,
     LVR_NLT_CTRL_EN_MASK | LVR_NLT_CTRL_K_MASK | LVR_NLT_CTRL_MAX_DUR_MASK | LVR_NLT_CTRL_EXIT_MASK |
         LVR_NLT_CTRL_LATE_MASK,
     LVR_FLAG_SHADOWED},
    {"NLT_UNDER", LVR_T_NLT_UNDER, LVR_RST_NLT_UNDER, LVR_ACC_SH,
     LVR_NLT_UNDER_MAG_MASK | LVR_NLT_UNDER_SLOPE_MASK, LVR_FLAG_SHADOWED},
    {"NLT_OVER", LVR_T_NLT_OVER, LVR_RST_NLT_OVER, LVR_ACC_SH,
     LVR_NLT_OVER_MAG_MASK | LVR_NLT_OVER_SLOPE_MASK, LVR_FLAG_SHADOWED},
    {"NLT_RPATH", LVR_T_NLT_RPATH, LVR_RST_NLT_RPATH, LVR_ACC_SH, LVR_NLT_RPATH_VALUE_MASK,
     LVR_FLAG_SHADOWED},
    {"LL_CTRL", LVR_T_LL_CTRL, LVR_RST_LL_CTRL, LVR_ACC_SH, LVR_LL_CTRL_R_MASK | LVR_LL_CTRL_FILT_MASK,
     LVR_FLAG_SHADOWED},
    {"PHM_AUTO", LVR_T_PHM_AUTO, LVR_RST_PHM_AUTO, LVR_ACC_SH,
     LVR_PHM_AUTO_EN_MASK | LVR_PHM_AUTO_MIN_MASK | LVR_PHM_AUTO_MAX_MASK | LVR_PHM_AUTO_DWELL_MASK,
     LVR_FLAG_SHADOWED},
    {"PHM_THR", LVR_T_PHM_THR, LVR_RST_PHM_THR, LVR_ACC_SH, LVR_PHM_THR_ADD_MASK | LVR_PHM_THR_SHED_MASK,
     LVR_FLAG_SHADOWED},
    {"PHM_CAP", LVR_T_PHM_CAP, LVR_RST_PHM_CAP, LVR_ACC_SH, LVR_PHM_CAP_CAP_MASK | LVR_PHM_CAP_FILT_MASK,
     LVR_FLAG_SHADOWED},
    {"NLT_STATUS", LVR_T_NLT_STATUS, 0u, LVR_LIVE_RO},
    {"NLT_COUT", LVR_T_NLT_COUT, LVR_RST_NLT_COUT, LVR_ACC_SH, LVR_NLT_COUT_VALUE_MASK | LVR_NLT_COUT_TAU_MASK,
     LVR_FLAG_SHADOWED},
};

static const lvr_reg_desc_t lvr_bank_regs[] = {
    {"KP", LVR_B_KP, 0u, LVR_ACC_BK, LVR_COEF_MASK, LVR_FLAG_BANKED},
    {"KI", LVR_B_KI, 0u, LVR_ACC_BK, LVR_COEF_MASK, LVR_FLAG_BANKED},
    {"KD", LVR_B_KD, 0u, LVR_ACC_BK, LVR_COEF_MASK, LVR_FLAG_BANKED},
    {"POLE", LVR_B_POLE, 0u, LVR_ACC_BK, LVR_COEF_MASK, LVR_FLAG_BANKED},
    {"INT_MAX", LVR_B_INT_MAX, LVR_RST_INT_MAX, LVR_ACC_BK, LVR_ILIM_MASK, LVR_FLAG_BANKED},
    {"INT_MIN", LVR_B_INT_MIN, LVR_RST_INT_MIN, LVR_ACC_BK, LVR_ILIM_MASK, LVR_FLAG_BANKED},
    {"U_MAX", LVR_B_U_MAX, LVR_RST_U_MAX, LVR_ACC_BK, LVR_ULIM_MASK, LVR_FLAG_BANKED},
    {"U_MIN", LVR_B_U_MIN, 0u, LVR_ACC_BK, LVR_ULIM_MASK, LVR_FLAG_BANKED},
    {"KP_DCM", LVR_B_KP_DCM, 0u, LVR_ACC_BK, LVR_COEF_MASK, LVR_FLAG_BANKED},
    {"KI_DCM", LVR_B_KI_DCM, 0u, LVR_ACC_BK, LVR_COEF_MASK, LVR_FLAG_BANKED},
    {"KD_DCM", LVR_B_KD_DCM, 0u, LVR_ACC_BK, LVR_COEF_MASK, LVR_FLAG_BANKED},
};

/* One gain-table entry; entry k is at LVR_B_GS(k) for k below LVR_NUM_PHASES */
static const lvr_reg_desc_t lvr_bank_gs_regs[] = {
    {"GS", LVR_B_GS_BASE, LVR_RST_GS, LVR_ACC_BK, LVR_GS_MASK, LVR_FLAG_BANKED},
};

static const lvr_reg_desc_t lvr_phase_regs[] = {
    {"PH_STATUS", LVR_P_STATUS, 0u, LVR_LIVE_RO},
    {"PH_TON", LVR_P_TON, 0u, LVR_LIVE_RO},
    {"PH_SAMPLE", LVR_P_SAMPLE, 0u, LVR_LIVE_RO},
    {"PH_OFFSET", LVR_P_OFFSET, 0u, LVR_LIVE_RO},
};

static const lvr_reg_desc_t lvr_phcfg_regs[] = {
    {"PH_ISN_CAL", LVR_Q_ISN_CAL, LVR_RST_ISN_CAL, LVR_ACC_RW,
     LVR_ISN_CAL_OFFSET_MASK | LVR_ISN_CAL_GAIN_MASK, 0u},
    {"PH_IND", LVR_Q_IND, LVR_RST_IND, LVR_ACC_RW, LVR_IND_NH_MASK, 0u},
    {"PH_CURRENT", LVR_Q_CURRENT, 0u, LVR_LIVE_RO},
    {"PH_TRIM", LVR_Q_TRIM, 0u, LVR_LIVE_RO},
};

#define LVR_TABLE_LEN(table) (sizeof(table) / sizeof((table)[0]))

/* ======================================================================== */
/* Telemetry and loop identification                                         */
/*                                                                           */
/* lvr_tel decodes these windows itself: the loop identification block at   */
/* 0x040-0x07F, one telemetry block per rail at 0x600 + 0x100 r, and one     */
/* word per phase at 0xA00 + 4 p. Each table below ends at an entry with a   */
/* null name. Offsets are absolute in lvr_tel_lid_regs, within the rail's    */
/* block in lvr_tel_rail_regs, and within the phase's word in                */
/* lvr_tel_phase_regs.                                                       */

#define LVR_A_TEL_LID_BASE  0x040u
#define LVR_A_TEL_LID_SIZE  0x040u
#define LVR_A_TEL_RAIL_BASE 0x600u
#define LVR_A_TEL_PH_BASE   0xA00u
#define LVR_A_TEL_PH_STRIDE 0x004u

#define LVR_TEL_RAIL_REG(r, off) (LVR_A_TEL_RAIL_BASE + LVR_A_RAIL_STRIDE * (uint32_t)(r) + (off))
#define LVR_TEL_PHASE_REG(p, off) (LVR_A_TEL_PH_BASE + LVR_A_TEL_PH_STRIDE * (uint32_t)(p) + (off))

/* Loop identification and telemetry status, absolute addresses */
#define LVR_A_TEL_CMD      0x040u
#define LVR_A_LID_CFG      0x044u
#define LVR_A_LID_FREQ     0x048u
#define LVR_A_LID_AMP      0x04Cu
#define LVR_A_TEL_STATUS   0x050u
#define LVR_A_TEL_IRQ_MASK 0x054u
#define LVR_A_TEL_STATE    0x058u
#define LVR_A_LID_COUNT    0x05Cu
#define LVR_A_LID_CS_LO    0x060u
#define LVR_A_LID_CS_HI    0x064u
#define LVR_A_LID_CC_LO    0x068u
#define LVR_A_LID_CC_HI    0x06Cu
#define LVR_A_LID_ES_LO    0x070u
#define LVR_A_LID_ES_HI    0x074u
#define LVR_A_LID_EC_LO    0x078u
#define LVR_A_LID_EC_HI    0x07Cu

#define LVR_RST_LID_CFG  0x204u
#define LVR_RST_LID_FREQ 0x10000u
#define LVR_RST_LID_AMP  0xA0u

#define LVR_TEL_CMD_SNAPSHOT_SHIFT  0u
#define LVR_TEL_CMD_SNAPSHOT_MASK   LVR_FIELD_MASK(0u, 1u)
#define LVR_TEL_CMD_LID_START_SHIFT 1u
#define LVR_TEL_CMD_LID_START_MASK  LVR_FIELD_MASK(1u, 1u)
#define LVR_TEL_CMD_LID_ABORT_SHIFT 2u
#define LVR_TEL_CMD_LID_ABORT_MASK  LVR_FIELD_MASK(2u, 1u)
#define LVR_TEL_CMD_ALL             0x7u

#define LVR_LID_CFG_PERIODS_SHIFT 0u
#define LVR_LID_CFG_PERIODS_MASK  LVR_FIELD_MASK(0u, 8u)
#define LVR_LID_CFG_SETTLE_SHIFT  8u
#define LVR_LID_CFG_SETTLE_MASK   LVR_FIELD_MASK(8u, 8u)
#define LVR_LID_CFG_RAIL_SHIFT    16u
#define LVR_LID_CFG_RAIL_MASK     LVR_FIELD_MASK(16u, 1u)
#define LVR_LID_FREQ_INC_SHIFT    0u
#define LVR_LID_FREQ_INC_MASK     LVR_FIELD_MASK(0u, 24u)
#define LVR_LID_AMP_A_SHIFT       0u
#define LVR_LID_AMP_A_MASK        LVR_FIELD_MASK(0u, 16u)
#define LVR_LID_COUNT_VALUE_SHIFT 0u
#define LVR_LID_COUNT_VALUE_MASK  LVR_FIELD_MASK(0u, 22u)

/* TEL_STATUS and TEL_IRQ_MASK bits */
#define LVR_TEL_STATUS_LID_DONE  0x1u
#define LVR_TEL_STATUS_LID_ABORT 0x2u
#define LVR_TEL_STATUS_E_SAT(r)  (0x4u << (r))
#define LVR_TEL_STATUS_ALL       0xFu

#define LVR_TEL_STATE_LID_SHIFT           0u
#define LVR_TEL_STATE_LID_MASK            LVR_FIELD_MASK(0u, 2u)
#define LVR_TEL_STATE_RAIL_SHIFT          2u
#define LVR_TEL_STATE_RAIL_MASK           LVR_FIELD_MASK(2u, 1u)
#define LVR_TEL_STATE_CORR_SHIFT          3u
#define LVR_TEL_STATE_CORR_MASK           LVR_FIELD_MASK(3u, 1u)
#define LVR_TEL_STATE_CAUSE_SHIFT         4u
#define LVR_TEL_STATE_CAUSE_MASK          LVR_FIELD_MASK(4u, 3u)
#define LVR_TEL_STATE_SNAP_PENDING_SHIFT  8u
#define LVR_TEL_STATE_SNAP_PENDING_MASK   LVR_FIELD_MASK(8u, 1u)
#define LVR_TEL_STATE_CLEAR_PENDING_SHIFT 9u
#define LVR_TEL_STATE_CLEAR_PENDING_MASK  LVR_FIELD_MASK(9u, 1u)

/* Loop identification states and abort causes */
#define LVR_LID_IDLE 0u
#define LVR_LID_ARM  1u
#define LVR_LID_RUN  2u
#define LVR_LID_STOP 3u

#define LVR_LID_CAUSE_FAULT    1u
#define LVR_LID_CAUSE_STOP     2u
#define LVR_LID_CAUSE_SWAP     3u
#define LVR_LID_CAUSE_NLT      4u
#define LVR_LID_CAUSE_SOFTWARE 5u
#define LVR_LID_CAUSE_LENGTH   6u
#define LVR_LID_CAUSE_OVERRUN  7u

#define LVR_LID_CFG_ALL (LVR_LID_CFG_PERIODS_MASK | LVR_LID_CFG_SETTLE_MASK | LVR_LID_CFG_RAIL_MASK)

/* Rail telemetry block, offsets within the block. Quantity q is 0 Vout
   (31.25 uV), 1 Iout (3.90625 mA), 2 Vin (0.25 mV, unsigned), 3 Pout and 4 Pin
   (0.5 mW); the energy LSB is 160 pJ. Values are signed unless noted. */
#define LVR_T_CTRL      0x00u
#define LVR_T_CLEAR     0x04u
#define LVR_T_WINDOWS   0x08u
#define LVR_T_AVG(q)    (0x10u + 0x10u * (uint32_t)(q))
#define LVR_T_MIN(q)    (0x14u + 0x10u * (uint32_t)(q))
#define LVR_T_MAX(q)    (0x18u + 0x10u * (uint32_t)(q))
#define LVR_T_ENERGY_LO 0x60u
#define LVR_T_ENERGY_HI 0x64u

#define LVR_TQ_VOUT 0u
#define LVR_TQ_IOUT 1u
#define LVR_TQ_VIN  2u
#define LVR_TQ_POUT 3u
#define LVR_TQ_PIN  4u
#define LVR_TEL_NUM_QUANTITIES 5u

#define LVR_RST_TEL_CTRL 8u

#define LVR_TEL_CTRL_WIN_SHIFT        0u
#define LVR_TEL_CTRL_WIN_MASK         LVR_FIELD_MASK(0u, 4u)
#define LVR_TEL_CLEAR_MINMAX_SHIFT    0u
#define LVR_TEL_CLEAR_MINMAX_MASK     LVR_FIELD_MASK(0u, 1u)
#define LVR_TEL_CLEAR_ENERGY_SHIFT    1u
#define LVR_TEL_CLEAR_ENERGY_MASK     LVR_FIELD_MASK(1u, 1u)
#define LVR_TEL_WINDOWS_COUNT_SHIFT   0u
#define LVR_TEL_WINDOWS_COUNT_MASK    LVR_FIELD_MASK(0u, 16u)

/* Per-phase average current, offset within the phase's word (3.90625 mA) */
#define LVR_TP_IAVG 0x0u

static const lvr_reg_desc_t lvr_tel_lid_regs[] = {
    {"TEL_CMD", LVR_A_TEL_CMD, 0u, LVR_ACC_CMD, LVR_TEL_CMD_ALL, 0u},
    {"LID_CFG", LVR_A_LID_CFG, LVR_RST_LID_CFG, LVR_ACC_RW, LVR_LID_CFG_ALL, 0u},
    {"LID_FREQ", LVR_A_LID_FREQ, LVR_RST_LID_FREQ, LVR_ACC_RW, LVR_LID_FREQ_INC_MASK, 0u},
    {"LID_AMP", LVR_A_LID_AMP, LVR_RST_LID_AMP, LVR_ACC_RW, LVR_LID_AMP_A_MASK, 0u},
    {"TEL_STATUS", LVR_A_TEL_STATUS, 0u, LVR_ACC_W1C, LVR_TEL_STATUS_ALL, LVR_FLAG_LIVE},
    {"TEL_IRQ_MASK", LVR_A_TEL_IRQ_MASK, 0u, LVR_ACC_RW, LVR_TEL_STATUS_ALL, 0u},
    {"TEL_STATE", LVR_A_TEL_STATE, 0u, LVR_LIVE_RO},
    {"LID_COUNT", LVR_A_LID_COUNT, 0u, LVR_LIVE_RO},
    {"LID_CS_LO", LVR_A_LID_CS_LO, 0u, LVR_LIVE_RO},
    {"LID_CS_HI", LVR_A_LID_CS_HI, 0u, LVR_LIVE_RO},
    {"LID_CC_LO", LVR_A_LID_CC_LO, 0u, LVR_LIVE_RO},
    {"LID_CC_HI", LVR_A_LID_CC_HI, 0u, LVR_LIVE_RO},
    {"LID_ES_LO", LVR_A_LID_ES_LO, 0u, LVR_LIVE_RO},
    {"LID_ES_HI", LVR_A_LID_ES_HI, 0u, LVR_LIVE_RO},
    {"LID_EC_LO", LVR_A_LID_EC_LO, 0u, LVR_LIVE_RO},
    {"LID_EC_HI", LVR_A_LID_EC_HI, 0u, LVR_LIVE_RO},
    {0, 0u, 0u, 0u, 0u, 0u},
};

/* Every value register of a rail reads the snapshot */
static const lvr_reg_desc_t lvr_tel_rail_regs[] = {
    {"TEL_CTRL", LVR_T_CTRL, LVR_RST_TEL_CTRL, LVR_ACC_RW, LVR_TEL_CTRL_WIN_MASK, 0u},
    {"TEL_CLEAR", LVR_T_CLEAR, 0u, LVR_ACC_CMD, LVR_TEL_CLEAR_MINMAX_MASK | LVR_TEL_CLEAR_ENERGY_MASK, 0u},
    {"TEL_WINDOWS", LVR_T_WINDOWS, 0u, LVR_LIVE_RO},
    {"VOUT_AVG", LVR_T_AVG(LVR_TQ_VOUT), 0u, LVR_LIVE_RO},
    {"VOUT_MIN", LVR_T_MIN(LVR_TQ_VOUT), 0u, LVR_LIVE_RO},
    {"VOUT_MAX", LVR_T_MAX(LVR_TQ_VOUT), 0u, LVR_LIVE_RO},
    {"IOUT_AVG", LVR_T_AVG(LVR_TQ_IOUT), 0u, LVR_LIVE_RO},
    {"IOUT_MIN", LVR_T_MIN(LVR_TQ_IOUT), 0u, LVR_LIVE_RO},
    {"IOUT_MAX", LVR_T_MAX(LVR_TQ_IOUT), 0u, LVR_LIVE_RO},
    {"VIN_AVG", LVR_T_AVG(LVR_TQ_VIN), 0u, LVR_LIVE_RO},
    {"VIN_MIN", LVR_T_MIN(LVR_TQ_VIN), 0u, LVR_LIVE_RO},
    {"VIN_MAX", LVR_T_MAX(LVR_TQ_VIN), 0u, LVR_LIVE_RO},
    {"POUT_AVG", LVR_T_AVG(LVR_TQ_POUT), 0u, LVR_LIVE_RO},
    {"POUT_MIN", LVR_T_MIN(LVR_TQ_POUT), 0u, LVR_LIVE_RO},
    {"POUT_MAX", LVR_T_MAX(LVR_TQ_POUT), 0u, LVR_LIVE_RO},
    {"PIN_AVG", LVR_T_AVG(LVR_TQ_PIN), 0u, LVR_LIVE_RO},
    {"PIN_MIN", LVR_T_MIN(LVR_TQ_PIN), 0u, LVR_LIVE_RO},
    {"PIN_MAX", LVR_T_MAX(LVR_TQ_PIN), 0u, LVR_LIVE_RO},
    {"ENERGY_LO", LVR_T_ENERGY_LO, 0u, LVR_LIVE_RO},
    {"ENERGY_HI", LVR_T_ENERGY_HI, 0u, LVR_LIVE_RO},
    {0, 0u, 0u, 0u, 0u, 0u},
};

static const lvr_reg_desc_t lvr_tel_phase_regs[] = {
    {"PH_IAVG", LVR_TP_IAVG, 0u, LVR_LIVE_RO},
    {0, 0u, 0u, 0u, 0u, 0u},
};

/* ======================================================================== */

#undef LVR_LIVE_RO

#endif /* LVR_REGS_H */
