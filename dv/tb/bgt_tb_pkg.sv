// Bourget-DSP testbench models

package bgt_tb_pkg;
  import bgt_pkg::*;
  import bgt_model_pkg::*;

  // Register offsets
  localparam int REG_ID = 'h000;
  localparam int REG_CTRL = 'h004;
  localparam int REG_STATUS = 'h008;
  localparam int REG_AFE = 'h00C;
  localparam int REG_SHAPER = 'h010;
  localparam int REG_DESKEW = 'h014;
  localparam int REG_CANCEL_SHIFT = 'h018;
  localparam int REG_COEF_ADDR = 'h020;
  localparam int REG_COEF_WDATA = 'h024;
  localparam int REG_COEF_RDATA = 'h028;
  localparam int REG_COEF_CMD = 'h02C;
  localparam int REG_CNT_ILLEGAL_PHASE = 'h030;
  localparam int REG_CNT_ILLEGAL_TX = 'h040;
  localparam int REG_CNT_FFE_SAT = 'h050;
  localparam int REG_CNT_SUM_SAT = 'h060;
  localparam int REG_ADAPT_CTRL = 'h070;
  localparam int REG_ADAPT_STEP = 'h074;
  localparam int REG_FREEZE = 'h078;
  localparam int REG_CNT_CLAMP = 'h080;
  localparam int REG_FFE_MAIN_INIT = 'h034;
  localparam int REG_GAIN_INIT = 'h038;
  localparam int REG_RETRAIN = 'h03C;
  localparam int REG_STICKY = 'h07C;
  localparam int REG_CNT_SLIP_FWD = 'h090;
  localparam int REG_CNT_SLIP_BACK = 'h094;
  localparam int REG_CNT_TIMING_LIMIT = 'h098;
  localparam int REG_CNT_FREQ_CLAMP = 'h09C;
  localparam int REG_CNT_RAIL_STEP = 'h0A0;
  localparam int REG_CNT_MAXWAIT = 'h0A4;
  localparam int REG_CNT_RETRAIN = 'h0A8;
  localparam int REG_CNT_OVERLOAD = 'h0B0;
  localparam int REG_MSE = 'h0C0;
  localparam int REG_SIGNAL = 'h0D0;
  localparam int REG_RESIDUAL = 'h0E0;
  localparam int REG_POLARITY = 'h0F0;
  localparam int REG_TIMING_GAIN = 'h100;
  localparam int REG_TIMING_TARGET = 'h104;
  localparam int REG_TIMING_SCALE = 'h108;
  localparam int REG_TIMING_PHASE = 'h10C;
  localparam int REG_TIMING_FREQ = 'h110;
  localparam int REG_TIMING_LIMIT = 'h114;
  localparam int REG_AGC_CTRL = 'h120;
  localparam int REG_AGC_BAND = 'h124;
  localparam int REG_SCHED_START = 'h140;
  localparam int REG_TIMERS = 'h144;
  localparam int REG_STATUS_HOLD = 'h148;
  localparam int REG_HOLD_TIMES = 'h14C;
  localparam int REG_AVERAGE = 'h150;
  localparam int REG_STEP_CTRL = 'h200;
  localparam int REG_STEP_SHIFT = 'h204;

  localparam int unsigned ID_VALUE = 32'h4247_5403;
  localparam int AFE_RESET = 'h2000;
  localparam int SHAPER_RESET = 'h2060;

  // Adaptation control fields
  localparam int unsigned ADAPT_MASK_ALL = 32'h0000_001F;
  localparam int unsigned ADAPT_RESIDUAL = 32'h0000_0100;
  localparam int unsigned ADAPT_SOFTWARE = 32'h8000_0000;
  localparam int unsigned FREEZE_GLOBAL = 32'h8000_0000;

  // Coefficient ranges and counts per unit
  localparam int CANCEL_LIMIT = 8388095;
  localparam int FFE_LIMIT = 524255;
  localparam int DFE_LIMIT = 524255;
  localparam int GAIN_LIMIT = 1048567;
  localparam int FFE_MAIN_STORED = 262144;
  localparam int GAIN_STORED = 196608;

  // Testbench geometry
  localparam int PHASES = 128;
  localparam int HISTORY = 1024;
  localparam longint HISTORY_MASK = 64'(HISTORY - 1);
  localparam int SYMBOL_HISTORY = 4096;
  localparam longint SYMBOL_HISTORY_MASK = 64'(SYMBOL_HISTORY - 1);
  localparam longint PARTNER_LOOKAHEAD = 4;
  localparam int AFE_COMMAND_DELAY = 3;
  localparam int ALIGN_SEARCH_SPAN = 48;

  // Decisions checked when the status goes OK, and the wrong ones allowed
  localparam int FOLLOW_WINDOW = 1024;
  localparam int FOLLOW_ERRORS = 20;

  // Reset values of STEP_CTRL, one per schedule step
  localparam int unsigned STEP_CTRL_RESET[SCHED_STEPS] = '{
      32'h0010_0020,
      32'h0020_021C,
      32'h0000_241C,
      32'h0008_0E60,
      32'h0008_0F03,
      32'h0008_0F03,
      32'h0020_4C1F,
      32'h0000_641F,
      32'h0010_0020,
      32'h0020_0103,
      32'h0010_1103,
      32'h0040_0173,
      32'h0020_011B,
      32'h0020_001F,
      32'h0000_A01F,
      32'h0000_241F
  };
  localparam int unsigned TIMERS_RESET = 32'h0400_0004;
  localparam int unsigned STATUS_HOLD_RESET = 32'h0800_2000;
  localparam int unsigned HOLD_TIMES_RESET = 32'h0100_0400;

  typedef enum int {
    TX_ZERO,
    TX_PAM5,
    TX_TRAINING,
    TX_ANY_CODE,
    TX_IDLE_SYMBOLS
  } tx_mode_e;

  typedef enum int {
    ADC_CHANNEL,
    ADC_RANDOM,
    ADC_ZERO
  } adc_mode_e;

  typedef enum int {
    PARTNER_SILENT,
    PARTNER_PAM5,
    PARTNER_TRAINING
  } partner_mode_e;

  function automatic int sign_extend(longint value, int width);
    longint mask;
    mask  = (longint'(1) << width) - 1;
    value = value & mask;
    if (value >= (longint'(1) << (width - 1))) value = value - (longint'(1) << width);
    return int'(value);
  endfunction

  function automatic longint round_shift(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic string role_name(bit leader);
    if (leader) return "leader";
    return "follower";
  endfunction

  function automatic real decibel(real value);
    if (value <= 0.0) return -300.0;
    return 10.0 * $log10(value);
  endfunction

  function automatic int coef_address(int unit, int pair, int filter, int tap);
    return (unit << 16) | (pair << 12) | (filter << 8) | tap;
  endfunction

  // Number of taps, or zero where the unit does not exist
  function automatic int coef_taps(int unit, int filter);
    case (unit)
      0: return (filter == 0) ? EC_TAPS : 0;
      1: return (filter < NEXT_FILTERS) ? NEXT_TAPS : 0;
      2: return (filter == 0) ? FFE_TAPS : 0;
      3: return (filter == 0) ? DFE_TAPS : 0;
      4: return (filter == 0) ? 1 : 0;
      default: return 0;
    endcase
  endfunction

  // Clamp a 24-bit COEF_WDATA word, taken as two's complement, to the unit range
  function automatic int coef_clamp_word(int unit, int unsigned word);
    int value;
    int low;
    int high;
    value = sign_extend(longint'(word), COEF_DATA_W);
    case (unit)
      0, 1: begin
        low  = -CANCEL_LIMIT;
        high = CANCEL_LIMIT;
      end
      2: begin
        low  = -FFE_LIMIT;
        high = FFE_LIMIT;
      end
      3: begin
        low  = -DFE_LIMIT;
        high = DFE_LIMIT;
      end
      default: begin
        low  = 0;
        high = GAIN_LIMIT;
      end
    endcase
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Stored range of a unit
  function automatic int coef_low(int unit);
    case (unit)
      0, 1: return -CANCEL_LIMIT;
      2: return -FFE_LIMIT;
      3: return -DFE_LIMIT;
      default: return 0;
    endcase
  endfunction

  function automatic int coef_high(int unit);
    case (unit)
      0, 1: return CANCEL_LIMIT;
      2: return FFE_LIMIT;
      3: return DFE_LIMIT;
      default: return GAIN_LIMIT;
    endcase
  endfunction

  function automatic int coef_clamp_int(int unit, longint value);
    if (value < longint'(coef_low(unit))) return coef_low(unit);
    if (value > longint'(coef_high(unit))) return coef_high(unit);
    return int'(value);
  endfunction

  // CANCEL_SHIFT fields of one pair, each shift -4 to 3 in three bits
  function automatic int unsigned cancel_shift_pair(int pair, int echo, int next);
    return ((unsigned'(echo) & 'h7) | ((unsigned'(next) & 'h7) << 4)) << (8 * pair);
  endfunction

  // ADAPT_STEP word from one shift per unit, in mask order
  function automatic int unsigned adapt_step_word(int echo, int next, int ffe, int dfe, int gain);
    return (echo & 'h1F) | ((next & 'h1F) << 5) | ((ffe & 'h1F) << 10) | ((dfe & 'h1F) << 15) |
        ((gain & 'h1F) << 20);
  endfunction

  typedef struct {
    int unit;
    int pair;
    int filter;
    int tap;
  } coef_slot_t;

  typedef coef_slot_t coef_slot_list_t[$];

  // Every coefficient of every unit of every pair
  function automatic coef_slot_list_t all_coefficients();
    coef_slot_list_t slots;
    coef_slot_t slot;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int unit = 0; unit < 5; unit++) begin
        for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
          for (int tap = 0; tap < coef_taps(unit, filter); tap++) begin
            slot.unit = unit;
            slot.pair = pair;
            slot.filter = filter;
            slot.tap = tap;
            slots.push_back(slot);
          end
        end
      end
    end
    return slots;
  endfunction

  // Coefficients of the units and pairs named by two bit masks
  function automatic coef_slot_list_t select_coefficients(int unit_mask, int pair_mask);
    coef_slot_list_t every;
    coef_slot_list_t chosen;
    every = all_coefficients();
    foreach (every[index]) begin
      if (((unit_mask >> every[index].unit) & 1) != 0 && ((pair_mask >> every[index].pair) & 1) != 0)
        chosen.push_back(every[index]);
    end
    return chosen;
  endfunction

  function automatic int coef_reset_value(int unit, int tap);
    if (unit == 2 && tap == FFE_CURSOR) return FFE_MAIN_STORED;
    if (unit == 4) return GAIN_STORED;
    return 0;
  endfunction

  `include "bgt_tb_rng.svh"
  `include "bgt_tb_channel.svh"
  `include "bgt_tb_adc.svh"
  `include "bgt_tb_dac.svh"
  `include "bgt_tb_partner.svh"
  `include "bgt_tb_phy_control.svh"
  `include "bgt_tb_coef_file.svh"
  `include "bgt_tb_apb_host.svh"
  `include "bgt_tb_env.svh"
  `include "bgt_tb_port_record.svh"

endpackage
