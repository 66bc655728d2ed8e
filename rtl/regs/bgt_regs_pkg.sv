// Register map

package bgt_regs_pkg;

  import bgt_pkg::*;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;
  typedef logic [APB_DATA_W-1:0] reg_word_t;

  // Address bits
  localparam int WORD_LSB = 2;
  localparam int GROUP_LSB = WORD_LSB + PAIR_IDX_W;
  localparam int SCHED_WORD_BIT = WORD_LSB;
  localparam int SCHED_INDEX_LSB = WORD_LSB + 1;
  localparam int SCHED_BLOCK_LSB = SCHED_INDEX_LSB + SCHED_INDEX_W;

  // Register offsets
  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_CTRL = 12'h004;
  localparam reg_addr_t ADDR_STATUS = 12'h008;
  localparam reg_addr_t ADDR_AFE = 12'h00C;
  localparam reg_addr_t ADDR_SHAPER = 12'h010;
  localparam reg_addr_t ADDR_DESKEW = 12'h014;
  localparam reg_addr_t ADDR_CANCEL_SHIFT = 12'h018;
  localparam reg_addr_t ADDR_COEF_ADDR = 12'h020;
  localparam reg_addr_t ADDR_COEF_WDATA = 12'h024;
  localparam reg_addr_t ADDR_COEF_RDATA = 12'h028;
  localparam reg_addr_t ADDR_COEF_CMD = 12'h02C;
  localparam reg_addr_t ADDR_CNT_ILLEGAL_PHASE = 12'h030;
  localparam reg_addr_t ADDR_FFE_MAIN_INIT = 12'h034;
  localparam reg_addr_t ADDR_GAIN_INIT = 12'h038;
  localparam reg_addr_t ADDR_RETRAIN = 12'h03C;
  localparam reg_addr_t ADDR_CNT_ILLEGAL_TX = 12'h040;
  localparam reg_addr_t ADDR_CNT_FFE_SAT = 12'h050;
  localparam reg_addr_t ADDR_CNT_SUM_SAT = 12'h060;
  localparam reg_addr_t ADDR_ADAPT_CTRL = 12'h070;
  localparam reg_addr_t ADDR_ADAPT_STEP = 12'h074;
  localparam reg_addr_t ADDR_FREEZE = 12'h078;
  localparam reg_addr_t ADDR_STICKY = 12'h07C;
  localparam reg_addr_t ADDR_CNT_CLAMP = 12'h080;
  localparam reg_addr_t ADDR_CNT_SLIP_FWD = 12'h090;
  localparam reg_addr_t ADDR_CNT_SLIP_BACK = 12'h094;
  localparam reg_addr_t ADDR_CNT_TIMING_LIMIT = 12'h098;
  localparam reg_addr_t ADDR_CNT_FREQ_CLAMP = 12'h09C;
  localparam reg_addr_t ADDR_CNT_RAIL_STEP = 12'h0A0;
  localparam reg_addr_t ADDR_CNT_MAXWAIT = 12'h0A4;
  localparam reg_addr_t ADDR_CNT_RETRAIN = 12'h0A8;
  localparam reg_addr_t ADDR_CNT_OVERLOAD = 12'h0B0;
  localparam reg_addr_t ADDR_MSE = 12'h0C0;
  localparam reg_addr_t ADDR_SIGNAL = 12'h0D0;
  localparam reg_addr_t ADDR_RESIDUAL = 12'h0E0;
  localparam reg_addr_t ADDR_POLARITY = 12'h0F0;
  localparam reg_addr_t ADDR_TIMING_GAIN = 12'h100;
  localparam reg_addr_t ADDR_TIMING_TARGET = 12'h104;
  localparam reg_addr_t ADDR_TIMING_SCALE = 12'h108;
  localparam reg_addr_t ADDR_TIMING_PHASE = 12'h10C;
  localparam reg_addr_t ADDR_TIMING_FREQ = 12'h110;
  localparam reg_addr_t ADDR_TIMING_LIMIT = 12'h114;
  localparam reg_addr_t ADDR_AGC_CTRL = 12'h120;
  localparam reg_addr_t ADDR_AGC_BAND = 12'h124;
  localparam reg_addr_t ADDR_SCHED_START = 12'h140;
  localparam reg_addr_t ADDR_TIMERS = 12'h144;
  localparam reg_addr_t ADDR_STATUS_HOLD = 12'h148;
  localparam reg_addr_t ADDR_HOLD_TIMES = 12'h14C;
  localparam reg_addr_t ADDR_AVERAGE = 12'h150;
  localparam reg_addr_t ADDR_MSE_OK_PAM5 = 12'h160;
  localparam reg_addr_t ADDR_MSE_FAIL_PAM5 = 12'h164;
  localparam reg_addr_t ADDR_MSE_OK_TRAINING = 12'h168;
  localparam reg_addr_t ADDR_MSE_FAIL_TRAINING = 12'h16C;
  localparam reg_addr_t ADDR_SIGNAL_PAM5 = 12'h170;
  localparam reg_addr_t ADDR_SIGNAL_TRAINING = 12'h174;
  localparam reg_addr_t ADDR_FAR_END_LEVEL = 12'h178;
  localparam reg_addr_t ADDR_MSE_GATE = 12'h17C;
  localparam reg_addr_t ADDR_COLLAPSE_HOLD = 12'h180;
  localparam reg_addr_t ADDR_COLLAPSE_STEP = 12'h184;
  localparam reg_addr_t ADDR_FFE_ALT_PRE_INIT = 12'h188;
  localparam reg_addr_t ADDR_FFE_ALT_POST_INIT = 12'h18C;
  localparam reg_addr_t ADDR_COLLAPSE_START = 12'h190;
  localparam reg_addr_t ADDR_SCHED = 12'h200;

  // Constant and reset words
  localparam reg_word_t ID_VALUE = 32'h4247_5403;
  localparam reg_word_t AFE_RESET = 32'h0000_2000;
  localparam reg_word_t SHAPER_RESET = 32'h0000_2060;
  localparam reg_word_t FFE_MAIN_INIT_RESET = 32'h0004_0000;
  localparam reg_word_t GAIN_INIT_RESET = 32'h0003_0000;
  localparam reg_word_t TIMING_GAIN_RESET = 32'h0005_9CA4;
  localparam reg_word_t TIMING_TARGET_RESET = 32'h0000_0000;
  localparam reg_word_t TIMING_SCALE_RESET = 32'h0000_1010;
  localparam reg_word_t TIMING_LIMIT_RESET = 32'h0000_1000;
  localparam reg_word_t AGC_CTRL_RESET = 32'h0000_1008;
  localparam reg_word_t AGC_BAND_RESET = 32'h0140_00A0;
  localparam reg_word_t SCHED_START_RESET = 32'h0F8F_0F30;
  localparam reg_word_t TIMERS_RESET = 32'h0400_0004;
  localparam reg_word_t STATUS_HOLD_RESET = 32'h0800_2000;
  localparam reg_word_t HOLD_TIMES_RESET = 32'h0100_0400;
  localparam reg_word_t AVERAGE_RESET = 32'h00FF_088A;
  localparam reg_word_t MSE_OK_PAM5_RESET = 32'h0008_2000;
  localparam reg_word_t MSE_FAIL_PAM5_RESET = 32'h0010_3000;
  localparam reg_word_t MSE_OK_TRAINING_RESET = 32'h0008_2000;
  localparam reg_word_t MSE_FAIL_TRAINING_RESET = 32'h0033_3000;
  localparam reg_word_t SIGNAL_PAM5_RESET = 32'h0080_0000;
  localparam reg_word_t SIGNAL_TRAINING_RESET = 32'h0080_0000;
  localparam reg_word_t FAR_END_LEVEL_RESET = 32'h0019_0000;
  localparam reg_word_t MSE_GATE_RESET = 32'h0020_4D5C;
  localparam reg_word_t COLLAPSE_HOLD_RESET = 32'h8000_2000;
  localparam reg_word_t COLLAPSE_STEP_RESET = 32'h0000_000C;
  localparam reg_word_t FFE_ALT_PRE_INIT_RESET = 32'h0003_0000;
  localparam reg_word_t FFE_ALT_POST_INIT_RESET = 32'h000F_0000;

  // Reset schedule, STEP_CTRL and STEP_SHIFT of every step
  localparam reg_word_t [SCHED_STEPS-1:0] STEP_CTRL_RESET = '{
      0: 32'h0010_0020,
      1: 32'h0020_021C,
      2: 32'h0000_241C,
      3: 32'h0008_0E60,
      4: 32'h0008_0F03,
      5: 32'h0008_0F03,
      6: 32'h0020_4C1F,
      7: 32'h0000_641F,
      8: 32'h0010_0020,
      9: 32'h0020_0103,
      10: 32'h0010_1103,
      11: 32'h0040_0173,
      12: 32'h0020_011B,
      13: 32'h0020_001F,
      14: 32'h0000_A01F,
      15: 32'h0000_241F
  };

  localparam reg_word_t [SCHED_STEPS-1:0] STEP_SHIFT_RESET = '{
      0: 32'h0000_0000,
      1: 32'h0084_1400,
      2: 32'h0094_9C00,
      3: 32'h0000_0000,
      4: 32'h0000_00E7,
      5: 32'h0000_0108,
      6: 32'h0094_9D08,
      7: 32'h00A5_214A,
      8: 32'h0000_0000,
      9: 32'h0000_00E7,
      10: 32'h0000_014A,
      11: 32'h0080_0108,
      12: 32'h0084_154A,
      13: 32'h0094_9D29,
      14: 32'h00A5_214A,
      15: 32'h00A5_214A
  };

  // Field positions
  localparam int CTRL_MODE_LSB = 0;
  localparam int CTRL_WARM_RESTART_BIT = 4;
  localparam int STATUS_PHASE_LSB = 0;
  localparam int STATUS_ROLE_BIT = 2;
  localparam int STATUS_LOC_RCVR_BIT = 3;
  localparam int STATUS_STEP_LSB = 4;
  localparam int STATUS_FAR_END_BIT = 8;
  localparam int STATUS_HOLDOFF_LSB = 12;
  localparam int STATUS_PHASE_CMD_LSB = 16;
  localparam int STATUS_GAIN_CODE_LSB = 24;
  localparam int AFE_PHASE_LSB = 0;
  localparam int AFE_GAIN_LSB = 8;
  localparam int AFE_GAIN_OVERRIDE_BIT = 16;
  localparam int SHAPER_MAIN_LSB = 0;
  localparam int SHAPER_POST_LSB = 8;
  localparam int PAIR_FIELD_W = 4;
  localparam int SHIFT_FIELD_W = 8;
  localparam int SHIFT_ECHO_LSB = 0;
  localparam int SHIFT_NEXT_LSB = 4;
  localparam int COEF_TAP_LSB = 0;
  localparam int COEF_FILTER_LSB = 8;
  localparam int COEF_PAIR_LSB = 12;
  localparam int COEF_UNIT_LSB = 16;
  localparam int COEF_UNIT_W = $bits(coef_unit_e);
  localparam int COEF_CMD_W = $bits(coef_cmd_e);
  localparam int RETRAIN_BIT = 0;
  localparam int ADAPT_MASK_LSB = 0;
  localparam int ADAPT_RESIDUAL_BIT = 8;
  localparam int ADAPT_SOFTWARE_BIT = 31;
  localparam int ADAPT_STEP_LSB = 0;
  localparam int FREEZE_UNIT_LSB = 0;
  localparam int FREEZE_GLOBAL_BIT = 31;
  localparam int STICKY_MAXWAIT_BIT = 0;
  localparam int STICKY_RETRAIN_BIT = 1;
  localparam int STICKY_RAIL_STEP_BIT = 2;
  localparam int STICKY_TIMING_LIMIT_BIT = 3;
  localparam int STICKY_FREQ_CLAMP_BIT = 4;
  localparam int STICKY_OVERLOAD_LSB = 8;
  localparam int TIMING_KP_ACQUIRE_LSB = 0;
  localparam int TIMING_KI_ACQUIRE_LSB = 5;
  localparam int TIMING_KP_TRACK_LSB = 10;
  localparam int TIMING_KI_TRACK_LSB = 15;
  localparam int TIMING_SET_TARGET_LSB = 16;
  localparam int TIMING_SET_SCALE_LSB = 8;
  localparam int TIMING_FREQ_LIMIT_LSB = 0;
  localparam int AGC_WINDOW_LSB = 0;
  localparam int AGC_RAIL_LIMIT_LSB = 8;
  localparam int AGC_LOW_LSB = 0;
  localparam int AGC_HIGH_LSB = 16;
  localparam int START_ROLE_LSB = 16;
  localparam int START_PHASE_W = 4;
  localparam int LOW_HALF_LSB = 0;
  localparam int HIGH_HALF_LSB = 16;
  localparam int AVERAGE_MSE_LSB = 0;
  localparam int AVERAGE_SIGNAL_LSB = 4;
  localparam int AVERAGE_RESIDUAL_LSB = 8;
  localparam int AVERAGE_STATUS_PAIRS_LSB = 16;
  localparam int AVERAGE_TIMING_PAIRS_LSB = 20;
  localparam int COLLAPSE_STEP_LSB = 0;

  // Bits that a write stores, the rest read as zero
  localparam reg_word_t CTRL_BITS = 32'h0000_0013;
  localparam reg_word_t AFE_BITS = 32'h0001_3F7F;
  localparam reg_word_t SHAPER_BITS = 32'h0000_7F7F;
  localparam reg_word_t DESKEW_BITS = 32'h0000_FFFF;
  localparam reg_word_t CANCEL_SHIFT_BITS = 32'h7777_7777;
  localparam reg_word_t FFE_MAIN_INIT_BITS = 32'h000F_FFFF;
  localparam reg_word_t GAIN_INIT_BITS = 32'h000F_FFFF;
  localparam reg_word_t ADAPT_CTRL_BITS = 32'h8000_077F;
  localparam reg_word_t ADAPT_STEP_BITS = 32'h01FF_FFFF;
  localparam reg_word_t FREEZE_BITS = 32'h8000_001F;
  localparam reg_word_t STICKY_BITS = 32'h0000_0F1F;
  localparam reg_word_t TIMING_GAIN_BITS = 32'h000F_FFFF;
  localparam reg_word_t TIMING_TARGET_BITS = 32'hFFFF_FFFF;
  localparam reg_word_t TIMING_SCALE_BITS = 32'h0000_1F1F;
  localparam reg_word_t TIMING_LIMIT_BITS = 32'h007F_FFFF;
  localparam reg_word_t AGC_CTRL_BITS = 32'h0000_FF0F;
  localparam reg_word_t AGC_BAND_BITS = 32'h03FF_03FF;
  localparam reg_word_t SCHED_START_BITS = 32'h0FFF_0FFF;
  localparam reg_word_t TIMERS_BITS = 32'hFFFF_FFFF;
  localparam reg_word_t STATUS_HOLD_BITS = 32'hFFFF_FFFF;
  localparam reg_word_t HOLD_TIMES_BITS = 32'hFFFF_FFFF;
  localparam reg_word_t AVERAGE_BITS = 32'h00FF_0FFF;
  localparam reg_word_t THRESHOLD_BITS = 32'h7FFF_FFFF;
  localparam reg_word_t COLLAPSE_HOLD_BITS = 32'hFFFF_FFFF;
  localparam reg_word_t COLLAPSE_STEP_BITS = 32'h0000_000F;
  localparam reg_word_t FFE_ALT_INIT_BITS = 32'h000F_FFFF;
  localparam reg_word_t STEP_CTRL_BITS = 32'hFFFF_FF7F;
  localparam reg_word_t STEP_SHIFT_BITS = 32'h01FF_FFFF;

  // ADAPT_CTRL bits that share the STEP_CTRL layout
  localparam reg_word_t SOFTWARE_CTRL_BITS = 32'h0000_077F;

  // Register selected by an address
  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_AFE,
    SEL_SHAPER,
    SEL_DESKEW,
    SEL_CANCEL_SHIFT,
    SEL_COEF_ADDR,
    SEL_COEF_WDATA,
    SEL_COEF_RDATA,
    SEL_COEF_CMD,
    SEL_CNT_ILLEGAL_PHASE,
    SEL_FFE_MAIN_INIT,
    SEL_GAIN_INIT,
    SEL_RETRAIN,
    SEL_CNT_ILLEGAL_TX,
    SEL_CNT_FFE_SAT,
    SEL_CNT_SUM_SAT,
    SEL_ADAPT_CTRL,
    SEL_ADAPT_STEP,
    SEL_FREEZE,
    SEL_STICKY,
    SEL_CNT_CLAMP,
    SEL_CNT_SLIP_FWD,
    SEL_CNT_SLIP_BACK,
    SEL_CNT_TIMING_LIMIT,
    SEL_CNT_FREQ_CLAMP,
    SEL_CNT_RAIL_STEP,
    SEL_CNT_MAXWAIT,
    SEL_CNT_RETRAIN,
    SEL_CNT_OVERLOAD,
    SEL_MSE,
    SEL_SIGNAL,
    SEL_RESIDUAL,
    SEL_POLARITY,
    SEL_TIMING_GAIN,
    SEL_TIMING_TARGET,
    SEL_TIMING_SCALE,
    SEL_TIMING_PHASE,
    SEL_TIMING_FREQ,
    SEL_TIMING_LIMIT,
    SEL_AGC_CTRL,
    SEL_AGC_BAND,
    SEL_SCHED_START,
    SEL_TIMERS,
    SEL_STATUS_HOLD,
    SEL_HOLD_TIMES,
    SEL_AVERAGE,
    SEL_MSE_OK_PAM5,
    SEL_MSE_FAIL_PAM5,
    SEL_MSE_OK_TRAINING,
    SEL_MSE_FAIL_TRAINING,
    SEL_SIGNAL_PAM5,
    SEL_SIGNAL_TRAINING,
    SEL_FAR_END_LEVEL,
    SEL_MSE_GATE,
    SEL_COLLAPSE_HOLD,
    SEL_COLLAPSE_STEP,
    SEL_FFE_ALT_PRE_INIT,
    SEL_FFE_ALT_POST_INIT,
    SEL_COLLAPSE_START,
    SEL_STEP_CTRL,
    SEL_STEP_SHIFT
  } reg_select_e;

  // Decoded address: register and its pair or schedule step
  typedef struct packed {
    reg_select_e  select;
    sched_index_t index;
  } reg_decode_t;

endpackage
