/* Bourget-DSP register map */

#ifndef BGT_REGS_H
#define BGT_REGS_H

/* Register offsets */
#define BGT_ID_OFFSET                0x000u
#define BGT_CTRL_OFFSET              0x004u
#define BGT_STATUS_OFFSET            0x008u
#define BGT_AFE_OFFSET               0x00Cu
#define BGT_SHAPER_OFFSET            0x010u
#define BGT_DESKEW_OFFSET            0x014u
#define BGT_CANCEL_SHIFT_OFFSET      0x018u
#define BGT_COEF_ADDR_OFFSET         0x020u
#define BGT_COEF_WDATA_OFFSET        0x024u
#define BGT_COEF_RDATA_OFFSET        0x028u
#define BGT_COEF_CMD_OFFSET          0x02Cu
#define BGT_CNT_ILLEGAL_PHASE_OFFSET 0x030u
#define BGT_CNT_ILLEGAL_TX_OFFSET(p) (0x040u + 4u * (unsigned)(p))
#define BGT_CNT_FFE_SAT_OFFSET(p)    (0x050u + 4u * (unsigned)(p))
#define BGT_CNT_SUM_SAT_OFFSET(p)    (0x060u + 4u * (unsigned)(p))
#define BGT_ADAPT_CTRL_OFFSET        0x070u
#define BGT_ADAPT_STEP_OFFSET        0x074u
#define BGT_FREEZE_OFFSET            0x078u
#define BGT_CNT_CLAMP_OFFSET(p)      (0x080u + 4u * (unsigned)(p))

#define BGT_NUM_PAIRS 4u

/* Reset values */
#define BGT_ID_VALUE                0x42475401u
#define BGT_CTRL_RESET              0x00000000u
#define BGT_STATUS_RESET            0x00000000u
#define BGT_AFE_RESET               0x00002000u
#define BGT_SHAPER_RESET            0x00002060u
#define BGT_DESKEW_RESET            0x00000000u
#define BGT_CANCEL_SHIFT_RESET      0x00000000u
#define BGT_COEF_ADDR_RESET         0x00000000u
#define BGT_COEF_WDATA_RESET        0x00000000u
#define BGT_COEF_RDATA_RESET        0x00000000u
#define BGT_COEF_CMD_RESET          0x00000000u
#define BGT_ADAPT_CTRL_RESET        0x00000000u
#define BGT_ADAPT_STEP_RESET        0x00000000u
#define BGT_FREEZE_RESET            0x00000000u
#define BGT_CNT_RESET               0x00000000u

/* CTRL */
#define BGT_CTRL_SLICER_MODE_SHIFT 0u
#define BGT_CTRL_SLICER_MODE_MASK  0x00000003u

#define BGT_SLICER_MODE_BY_PHASE 0u
#define BGT_SLICER_MODE_TRAINING 1u
#define BGT_SLICER_MODE_PAM5     2u

/* STATUS */
#define BGT_STATUS_PHASE_SHIFT           0u
#define BGT_STATUS_PHASE_MASK            0x00000003u
#define BGT_STATUS_ROLE_SHIFT            2u
#define BGT_STATUS_ROLE_MASK             0x00000004u
#define BGT_STATUS_LOC_RCVR_STATUS_SHIFT 3u
#define BGT_STATUS_LOC_RCVR_STATUS_MASK  0x00000008u

#define BGT_PHASE_IDLE     0u
#define BGT_PHASE_SILENT   1u
#define BGT_PHASE_TRAINING 2u
#define BGT_PHASE_DATA     3u

#define BGT_ROLE_FOLLOWER 0u
#define BGT_ROLE_LEADER   1u

/* AFE */
#define BGT_AFE_PHASE_SHIFT 0u
#define BGT_AFE_PHASE_MASK  0x0000007Fu
#define BGT_AFE_GAIN_SHIFT  8u
#define BGT_AFE_GAIN_MASK   0x00003F00u

/* SHAPER, the post tap is two's complement */
#define BGT_SHAPER_MAIN_SHIFT 0u
#define BGT_SHAPER_MAIN_MASK  0x0000007Fu
#define BGT_SHAPER_POST_SHIFT 8u
#define BGT_SHAPER_POST_MASK  0x00007F00u

/* DESKEW, one field per pair */
#define BGT_DESKEW_SHIFT(p) (4u * (unsigned)(p))
#define BGT_DESKEW_MASK(p)  (0xFu << BGT_DESKEW_SHIFT(p))
#define BGT_DESKEW_MAX      8u

/* CANCEL_SHIFT, one echo and one NEXT field per pair */
#define BGT_CANCEL_SHIFT_ECHO_SHIFT(p) (4u * (unsigned)(p))
#define BGT_CANCEL_SHIFT_ECHO_MASK(p)  (0x3u << BGT_CANCEL_SHIFT_ECHO_SHIFT(p))
#define BGT_CANCEL_SHIFT_NEXT_SHIFT(p) (4u * (unsigned)(p) + 2u)
#define BGT_CANCEL_SHIFT_NEXT_MASK(p)  (0x3u << BGT_CANCEL_SHIFT_NEXT_SHIFT(p))

/* COEF_ADDR */
#define BGT_COEF_ADDR_TAP_SHIFT    0u
#define BGT_COEF_ADDR_TAP_MASK     0x0000007Fu
#define BGT_COEF_ADDR_FILTER_SHIFT 8u
#define BGT_COEF_ADDR_FILTER_MASK  0x00000300u
#define BGT_COEF_ADDR_PAIR_SHIFT   12u
#define BGT_COEF_ADDR_PAIR_MASK    0x00003000u
#define BGT_COEF_ADDR_UNIT_SHIFT   16u
#define BGT_COEF_ADDR_UNIT_MASK    0x00070000u

#define BGT_COEF_UNIT_ECHO 0u
#define BGT_COEF_UNIT_NEXT 1u
#define BGT_COEF_UNIT_FFE  2u
#define BGT_COEF_UNIT_DFE  3u
#define BGT_COEF_UNIT_GAIN 4u

/* Valid taps and filters per unit (DFE tap field 0 is tap 1) */
#define BGT_COEF_ECHO_TAPS    128u
#define BGT_COEF_NEXT_TAPS    48u
#define BGT_COEF_NEXT_FILTERS 3u
#define BGT_COEF_FFE_TAPS     16u
#define BGT_COEF_DFE_TAPS     12u
#define BGT_COEF_GAIN_TAPS    1u

/* COEF_WDATA and COEF_RDATA */
#define BGT_COEF_WDATA_MASK 0x00FFFFFFu
#define BGT_COEF_RDATA_MASK 0xFFFFFFFFu

/* COEF_CMD, write the command and read BUSY */
#define BGT_COEF_CMD_SHIFT     0u
#define BGT_COEF_CMD_MASK      0x00000003u
#define BGT_COEF_CMD_BUSY_MASK 0x00000001u

#define BGT_COEF_CMD_NONE 0u
#define BGT_COEF_CMD_READ 1u
#define BGT_COEF_CMD_LOAD 2u

/* Adaptation units, the bit of each in ADAPT_CTRL.MASK and FREEZE */
#define BGT_ADAPT_UNIT_ECHO 0u
#define BGT_ADAPT_UNIT_NEXT 1u
#define BGT_ADAPT_UNIT_FFE  2u
#define BGT_ADAPT_UNIT_DFE  3u
#define BGT_ADAPT_UNIT_GAIN 4u
#define BGT_ADAPT_UNITS     5u

#define BGT_ADAPT_UNIT_BIT(u) (1u << (unsigned)(u))

/* ADAPT_CTRL */
#define BGT_ADAPT_CTRL_MASK_SHIFT     0u
#define BGT_ADAPT_CTRL_MASK_MASK      0x0000001Fu
#define BGT_ADAPT_CTRL_RESIDUAL_SHIFT 8u
#define BGT_ADAPT_CTRL_RESIDUAL_MASK  0x00000100u

/* ADAPT_STEP, one step shift per unit */
#define BGT_ADAPT_STEP_SHIFT(u) (5u * (unsigned)(u))
#define BGT_ADAPT_STEP_MASK(u)  (0x1Fu << BGT_ADAPT_STEP_SHIFT(u))
#define BGT_ADAPT_STEP_MAX      31u

/* FREEZE */
#define BGT_FREEZE_UNIT_SHIFT   0u
#define BGT_FREEZE_UNIT_MASK    0x0000001Fu
#define BGT_FREEZE_GLOBAL_SHIFT 31u
#define BGT_FREEZE_GLOBAL_MASK  0x80000000u

/* Counters */
#define BGT_CNT_MASK 0x0000FFFFu
#define BGT_CNT_MAX  65535u

/* Build a COEF_ADDR word */
#define BGT_COEF_ADDR(unit, pair, filter, tap)                                  \
  ((((unsigned)(unit) << BGT_COEF_ADDR_UNIT_SHIFT) & BGT_COEF_ADDR_UNIT_MASK) | \
   (((unsigned)(pair) << BGT_COEF_ADDR_PAIR_SHIFT) & BGT_COEF_ADDR_PAIR_MASK) | \
   (((unsigned)(filter) << BGT_COEF_ADDR_FILTER_SHIFT) &                       \
    BGT_COEF_ADDR_FILTER_MASK) |                                               \
   (((unsigned)(tap) << BGT_COEF_ADDR_TAP_SHIFT) & BGT_COEF_ADDR_TAP_MASK))

/* Build an ADAPT_STEP word from the step shift of every unit */
#define BGT_ADAPT_STEP(echo, next, ffe, dfe, gain)                    \
  ((((unsigned)(echo) << BGT_ADAPT_STEP_SHIFT(BGT_ADAPT_UNIT_ECHO)) & \
    BGT_ADAPT_STEP_MASK(BGT_ADAPT_UNIT_ECHO)) |                       \
   (((unsigned)(next) << BGT_ADAPT_STEP_SHIFT(BGT_ADAPT_UNIT_NEXT)) & \
    BGT_ADAPT_STEP_MASK(BGT_ADAPT_UNIT_NEXT)) |                       \
   (((unsigned)(ffe) << BGT_ADAPT_STEP_SHIFT(BGT_ADAPT_UNIT_FFE)) &   \
    BGT_ADAPT_STEP_MASK(BGT_ADAPT_UNIT_FFE)) |                        \
   (((unsigned)(dfe) << BGT_ADAPT_STEP_SHIFT(BGT_ADAPT_UNIT_DFE)) &   \
    BGT_ADAPT_STEP_MASK(BGT_ADAPT_UNIT_DFE)) |                        \
   (((unsigned)(gain) << BGT_ADAPT_STEP_SHIFT(BGT_ADAPT_UNIT_GAIN)) & \
    BGT_ADAPT_STEP_MASK(BGT_ADAPT_UNIT_GAIN)))

#endif
