// Register address decode

module bgt_regs_decode
  import bgt_pkg::*;
  import bgt_regs_pkg::*;
(
    input  logic        [APB_ADDR_W-1:WORD_LSB] apb_dec_word,
    output reg_decode_t                         dec_regs_decode
);

  typedef logic [APB_ADDR_W-1:GROUP_LSB] group_t;
  typedef logic [APB_ADDR_W-1:SCHED_BLOCK_LSB] sched_block_t;

  reg_addr_t word_addr;
  group_t    word_group;

  // Split the address
  assign word_addr  = {apb_dec_word, WORD_LSB'(0)};
  assign word_group = word_addr[APB_ADDR_W-1:GROUP_LSB];

  // Name the pair or schedule step
  always_comb begin
    if (sched_block_t'(word_addr[APB_ADDR_W-1:SCHED_BLOCK_LSB]) ==
        ADDR_SCHED[APB_ADDR_W-1:SCHED_BLOCK_LSB]) begin
      dec_regs_decode.index = word_addr[SCHED_INDEX_LSB+:SCHED_INDEX_W];
    end else begin
      dec_regs_decode.index = sched_index_t'(word_addr[WORD_LSB+:PAIR_IDX_W]);
    end
  end

  // Find the register
  always_comb begin
    case (word_addr)
      ADDR_ID: dec_regs_decode.select = SEL_ID;
      ADDR_CTRL: dec_regs_decode.select = SEL_CTRL;
      ADDR_STATUS: dec_regs_decode.select = SEL_STATUS;
      ADDR_AFE: dec_regs_decode.select = SEL_AFE;
      ADDR_SHAPER: dec_regs_decode.select = SEL_SHAPER;
      ADDR_DESKEW: dec_regs_decode.select = SEL_DESKEW;
      ADDR_CANCEL_SHIFT: dec_regs_decode.select = SEL_CANCEL_SHIFT;
      ADDR_COEF_ADDR: dec_regs_decode.select = SEL_COEF_ADDR;
      ADDR_COEF_WDATA: dec_regs_decode.select = SEL_COEF_WDATA;
      ADDR_COEF_RDATA: dec_regs_decode.select = SEL_COEF_RDATA;
      ADDR_COEF_CMD: dec_regs_decode.select = SEL_COEF_CMD;
      ADDR_CNT_ILLEGAL_PHASE: dec_regs_decode.select = SEL_CNT_ILLEGAL_PHASE;
      ADDR_FFE_MAIN_INIT: dec_regs_decode.select = SEL_FFE_MAIN_INIT;
      ADDR_GAIN_INIT: dec_regs_decode.select = SEL_GAIN_INIT;
      ADDR_RETRAIN: dec_regs_decode.select = SEL_RETRAIN;
      ADDR_ADAPT_CTRL: dec_regs_decode.select = SEL_ADAPT_CTRL;
      ADDR_ADAPT_STEP: dec_regs_decode.select = SEL_ADAPT_STEP;
      ADDR_FREEZE: dec_regs_decode.select = SEL_FREEZE;
      ADDR_STICKY: dec_regs_decode.select = SEL_STICKY;
      ADDR_CNT_SLIP_FWD: dec_regs_decode.select = SEL_CNT_SLIP_FWD;
      ADDR_CNT_SLIP_BACK: dec_regs_decode.select = SEL_CNT_SLIP_BACK;
      ADDR_CNT_TIMING_LIMIT: dec_regs_decode.select = SEL_CNT_TIMING_LIMIT;
      ADDR_CNT_FREQ_CLAMP: dec_regs_decode.select = SEL_CNT_FREQ_CLAMP;
      ADDR_CNT_RAIL_STEP: dec_regs_decode.select = SEL_CNT_RAIL_STEP;
      ADDR_CNT_MAXWAIT: dec_regs_decode.select = SEL_CNT_MAXWAIT;
      ADDR_CNT_RETRAIN: dec_regs_decode.select = SEL_CNT_RETRAIN;
      ADDR_TIMING_GAIN: dec_regs_decode.select = SEL_TIMING_GAIN;
      ADDR_TIMING_TARGET: dec_regs_decode.select = SEL_TIMING_TARGET;
      ADDR_TIMING_SCALE: dec_regs_decode.select = SEL_TIMING_SCALE;
      ADDR_TIMING_PHASE: dec_regs_decode.select = SEL_TIMING_PHASE;
      ADDR_TIMING_FREQ: dec_regs_decode.select = SEL_TIMING_FREQ;
      ADDR_TIMING_LIMIT: dec_regs_decode.select = SEL_TIMING_LIMIT;
      ADDR_AGC_CTRL: dec_regs_decode.select = SEL_AGC_CTRL;
      ADDR_AGC_BAND: dec_regs_decode.select = SEL_AGC_BAND;
      ADDR_SCHED_START: dec_regs_decode.select = SEL_SCHED_START;
      ADDR_TIMERS: dec_regs_decode.select = SEL_TIMERS;
      ADDR_STATUS_HOLD: dec_regs_decode.select = SEL_STATUS_HOLD;
      ADDR_HOLD_TIMES: dec_regs_decode.select = SEL_HOLD_TIMES;
      ADDR_AVERAGE: dec_regs_decode.select = SEL_AVERAGE;
      ADDR_MSE_OK_PAM5: dec_regs_decode.select = SEL_MSE_OK_PAM5;
      ADDR_MSE_FAIL_PAM5: dec_regs_decode.select = SEL_MSE_FAIL_PAM5;
      ADDR_MSE_OK_TRAINING: dec_regs_decode.select = SEL_MSE_OK_TRAINING;
      ADDR_MSE_FAIL_TRAINING: dec_regs_decode.select = SEL_MSE_FAIL_TRAINING;
      ADDR_SIGNAL_PAM5: dec_regs_decode.select = SEL_SIGNAL_PAM5;
      ADDR_SIGNAL_TRAINING: dec_regs_decode.select = SEL_SIGNAL_TRAINING;
      ADDR_FAR_END_LEVEL: dec_regs_decode.select = SEL_FAR_END_LEVEL;
      ADDR_MSE_GATE: dec_regs_decode.select = SEL_MSE_GATE;
      ADDR_COLLAPSE_HOLD: dec_regs_decode.select = SEL_COLLAPSE_HOLD;
      ADDR_COLLAPSE_STEP: dec_regs_decode.select = SEL_COLLAPSE_STEP;
      ADDR_FFE_ALT_PRE_INIT: dec_regs_decode.select = SEL_FFE_ALT_PRE_INIT;
      ADDR_FFE_ALT_POST_INIT: dec_regs_decode.select = SEL_FFE_ALT_POST_INIT;
      ADDR_COLLAPSE_START: dec_regs_decode.select = SEL_COLLAPSE_START;
      default: begin
        dec_regs_decode.select = SEL_NONE;

        // Match the groups of four per-pair words
        // An if chain keeps synthesis from turning this decode into a ROM.
        if (word_group == ADDR_CNT_ILLEGAL_TX[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_CNT_ILLEGAL_TX;
        end else if (word_group == ADDR_CNT_FFE_SAT[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_CNT_FFE_SAT;
        end else if (word_group == ADDR_CNT_SUM_SAT[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_CNT_SUM_SAT;
        end else if (word_group == ADDR_CNT_CLAMP[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_CNT_CLAMP;
        end else if (word_group == ADDR_CNT_OVERLOAD[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_CNT_OVERLOAD;
        end else if (word_group == ADDR_MSE[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_MSE;
        end else if (word_group == ADDR_SIGNAL[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_SIGNAL;
        end else if (word_group == ADDR_RESIDUAL[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_RESIDUAL;
        end else if (word_group == ADDR_POLARITY[APB_ADDR_W-1:GROUP_LSB]) begin
          dec_regs_decode.select = SEL_POLARITY;
        end

        // Match the schedule table, two words per step
        if (sched_block_t'(word_addr[APB_ADDR_W-1:SCHED_BLOCK_LSB]) ==
            ADDR_SCHED[APB_ADDR_W-1:SCHED_BLOCK_LSB]) begin
          if (word_addr[SCHED_WORD_BIT]) begin
            dec_regs_decode.select = SEL_STEP_SHIFT;
          end else begin
            dec_regs_decode.select = SEL_STEP_CTRL;
          end
        end
      end
    endcase
  end

endmodule
