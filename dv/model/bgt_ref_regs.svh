// Register map of bgt_top

// Offsets
localparam int ADDR_ID = 'h000;
localparam int ADDR_CTRL = 'h004;
localparam int ADDR_STATUS = 'h008;
localparam int ADDR_AFE = 'h00C;
localparam int ADDR_SHAPER = 'h010;
localparam int ADDR_DESKEW = 'h014;
localparam int ADDR_CANCEL_SHIFT = 'h018;
localparam int ADDR_COEF_ADDR = 'h020;
localparam int ADDR_COEF_WDATA = 'h024;
localparam int ADDR_COEF_RDATA = 'h028;
localparam int ADDR_COEF_CMD = 'h02C;
localparam int ADDR_CNT_ILLEGAL_PHASE = 'h030;
localparam int ADDR_FFE_MAIN_INIT = 'h034;
localparam int ADDR_GAIN_INIT = 'h038;
localparam int ADDR_RETRAIN = 'h03C;
localparam int ADDR_CNT_ILLEGAL_TX = 'h040;
localparam int ADDR_CNT_FFE_SAT = 'h050;
localparam int ADDR_CNT_SUM_SAT = 'h060;
localparam int ADDR_ADAPT_CTRL = 'h070;
localparam int ADDR_ADAPT_STEP = 'h074;
localparam int ADDR_FREEZE = 'h078;
localparam int ADDR_STICKY = 'h07C;
localparam int ADDR_CNT_CLAMP = 'h080;
localparam int ADDR_CNT_SLIP_FWD = 'h090;
localparam int ADDR_CNT_SLIP_BACK = 'h094;
localparam int ADDR_CNT_TIMING_LIMIT = 'h098;
localparam int ADDR_CNT_FREQ_CLAMP = 'h09C;
localparam int ADDR_CNT_RAIL_STEP = 'h0A0;
localparam int ADDR_CNT_MAXWAIT = 'h0A4;
localparam int ADDR_CNT_RETRAIN = 'h0A8;
localparam int ADDR_CNT_OVERLOAD = 'h0B0;
localparam int ADDR_MSE = 'h0C0;
localparam int ADDR_SIGNAL = 'h0D0;
localparam int ADDR_RESIDUAL = 'h0E0;
localparam int ADDR_POLARITY = 'h0F0;
localparam int ADDR_TIMING_GAIN = 'h100;
localparam int ADDR_TIMING_TARGET = 'h104;
localparam int ADDR_TIMING_SCALE = 'h108;
localparam int ADDR_TIMING_PHASE = 'h10C;
localparam int ADDR_TIMING_FREQ = 'h110;
localparam int ADDR_TIMING_LIMIT = 'h114;
localparam int ADDR_AGC_CTRL = 'h120;
localparam int ADDR_AGC_BAND = 'h124;
localparam int ADDR_SCHED_START = 'h140;
localparam int ADDR_TIMERS = 'h144;
localparam int ADDR_STATUS_HOLD = 'h148;
localparam int ADDR_HOLD_TIMES = 'h14C;
localparam int ADDR_AVERAGE = 'h150;
localparam int ADDR_MSE_OK_PAM5 = 'h160;
localparam int ADDR_MSE_FAIL_PAM5 = 'h164;
localparam int ADDR_MSE_OK_TRAINING = 'h168;
localparam int ADDR_MSE_FAIL_TRAINING = 'h16C;
localparam int ADDR_SIGNAL_PAM5 = 'h170;
localparam int ADDR_SIGNAL_TRAINING = 'h174;
localparam int ADDR_FAR_END_LEVEL = 'h178;
localparam int ADDR_MSE_GATE = 'h17C;
localparam int ADDR_COLLAPSE_HOLD = 'h180;
localparam int ADDR_COLLAPSE_STEP = 'h184;
localparam int ADDR_FFE_ALT_PRE_INIT = 'h188;
localparam int ADDR_FFE_ALT_POST_INIT = 'h18C;
localparam int ADDR_COLLAPSE_START = 'h190;
localparam int ADDR_STEP_CTRL = 'h200;
localparam int ADDR_STEP_SHIFT = 'h204;
localparam int ADDR_SCHED_LAST = ADDR_STEP_SHIFT + 8 * (SCHED_STEPS - 1);

localparam int unsigned ID_VALUE = 'h4247_5403;

// CANCEL_SHIFT fields of one pair, two's complement
localparam int CANCEL_SHIFT_STRIDE = 8;
localparam int CANCEL_SHIFT_NEXT = 4;
localparam int CANCEL_SHIFT_FIELD_W = 3;

function automatic int unsigned cancel_shift_fields(int pair, int echo, int next);
  int unsigned field_mask = (1 << CANCEL_SHIFT_FIELD_W) - 1;
  int unsigned fields = (unsigned'(echo) & field_mask) | ((unsigned'(next) & field_mask) << CANCEL_SHIFT_NEXT);
  return fields << (CANCEL_SHIFT_STRIDE * pair);
endfunction

// Reset values of the schedule, STEP_CTRL then STEP_SHIFT
localparam int unsigned STEP_CTRL_RESET[SCHED_STEPS] = '{
    'h0010_0020,
    'h0020_021C,
    'h0000_241C,
    'h0008_0E60,
    'h0008_0F03,
    'h0008_0F03,
    'h0020_4C1F,
    'h0000_641F,
    'h0010_0020,
    'h0020_0103,
    'h0010_1103,
    'h0040_0173,
    'h0020_011B,
    'h0020_001F,
    'h0000_A01F,
    'h0000_241F
};

localparam int unsigned STEP_SHIFT_RESET[SCHED_STEPS] = '{
    'h0000_0000,
    'h0084_1400,
    'h0094_9C00,
    'h0000_0000,
    'h0000_00E7,
    'h0000_0108,
    'h0094_9D08,
    'h00A5_214A,
    'h0000_0000,
    'h0000_00E7,
    'h0000_014A,
    'h0080_0108,
    'h0084_154A,
    'h0094_9D29,
    'h00A5_214A,
    'h00A5_214A
};

// Counter of a register offset, if it holds one
function automatic bit counter_at(int offset, output bgt_count_kind_e kind, output int pair);
  pair = (offset >> 2) & 3;
  kind = COUNT_ILLEGAL_PHASE;
  case (offset)
    ADDR_CNT_ILLEGAL_PHASE: kind = COUNT_ILLEGAL_PHASE;
    ADDR_CNT_SLIP_FWD:      kind = COUNT_SLIP_FWD;
    ADDR_CNT_SLIP_BACK:     kind = COUNT_SLIP_BACK;
    ADDR_CNT_TIMING_LIMIT:  kind = COUNT_TIMING_LIMIT;
    ADDR_CNT_FREQ_CLAMP:    kind = COUNT_FREQ_CLAMP;
    ADDR_CNT_RAIL_STEP:     kind = COUNT_RAIL_STEP;
    ADDR_CNT_MAXWAIT:       kind = COUNT_MAXWAIT;
    ADDR_CNT_RETRAIN:       kind = COUNT_RETRAIN;
    default: begin
      case (offset & 'hFF0)
        ADDR_CNT_ILLEGAL_TX: kind = COUNT_ILLEGAL_TX;
        ADDR_CNT_FFE_SAT:    kind = COUNT_FFE_SAT;
        ADDR_CNT_SUM_SAT:    kind = COUNT_SUM_SAT;
        ADDR_CNT_CLAMP:      kind = COUNT_CLAMP;
        ADDR_CNT_OVERLOAD:   kind = COUNT_OVERLOAD;
        default:             return 0;
      endcase
      return 1;
    end
  endcase
  pair = 0;
  return 1;
endfunction

// Registers whose value software writes and reads back
function automatic int unsigned register_mask(int offset);
  if (offset >= ADDR_STEP_CTRL && offset <= ADDR_SCHED_LAST) begin
    return offset[2] ? 'h01FF_FFFF : 'hFFFF_FF7F;
  end
  case (offset)
    ADDR_CTRL:              return 'h0000_0013;
    ADDR_AFE:               return 'h0001_3F7F;
    ADDR_SHAPER:            return 'h0000_7F7F;
    ADDR_DESKEW:            return 'h0000_FFFF;
    ADDR_CANCEL_SHIFT:      return 'h7777_7777;
    ADDR_COEF_ADDR:         return 'h0007_337F;
    ADDR_COEF_WDATA:        return 'h00FF_FFFF;
    ADDR_FFE_MAIN_INIT:     return 'h000F_FFFF;
    ADDR_GAIN_INIT:         return 'h000F_FFFF;
    ADDR_ADAPT_CTRL:        return 'h8000_077F;
    ADDR_ADAPT_STEP:        return 'h01FF_FFFF;
    ADDR_FREEZE:            return 'h8000_001F;
    ADDR_TIMING_GAIN:       return 'h000F_FFFF;
    ADDR_TIMING_TARGET:     return 'hFFFF_FFFF;
    ADDR_TIMING_SCALE:      return 'h0000_1F1F;
    ADDR_TIMING_LIMIT:      return 'h007F_FFFF;
    ADDR_AGC_CTRL:          return 'h0000_FF0F;
    ADDR_AGC_BAND:          return 'h03FF_03FF;
    ADDR_SCHED_START:       return 'h0FFF_0FFF;
    ADDR_TIMERS:            return 'hFFFF_FFFF;
    ADDR_STATUS_HOLD:       return 'hFFFF_FFFF;
    ADDR_HOLD_TIMES:        return 'hFFFF_FFFF;
    ADDR_AVERAGE:           return 'h00FF_0FFF;
    ADDR_MSE_OK_PAM5:       return 'h7FFF_FFFF;
    ADDR_MSE_FAIL_PAM5:     return 'h7FFF_FFFF;
    ADDR_MSE_OK_TRAINING:   return 'h7FFF_FFFF;
    ADDR_MSE_FAIL_TRAINING: return 'h7FFF_FFFF;
    ADDR_SIGNAL_PAM5:       return 'h7FFF_FFFF;
    ADDR_SIGNAL_TRAINING:   return 'h7FFF_FFFF;
    ADDR_FAR_END_LEVEL:     return 'h7FFF_FFFF;
    ADDR_MSE_GATE:          return 'h7FFF_FFFF;
    ADDR_COLLAPSE_HOLD:     return 'hFFFF_FFFF;
    ADDR_COLLAPSE_STEP:     return 'h0000_000F;
    ADDR_FFE_ALT_PRE_INIT:  return 'h000F_FFFF;
    ADDR_FFE_ALT_POST_INIT: return 'h000F_FFFF;
    default:                return 0;
  endcase
endfunction

function automatic int unsigned register_reset(int offset);
  if (offset >= ADDR_STEP_CTRL && offset <= ADDR_SCHED_LAST) begin
    int step = (offset - ADDR_STEP_CTRL) >> 3;
    return offset[2] ? STEP_SHIFT_RESET[step] : STEP_CTRL_RESET[step];
  end
  case (offset)
    ADDR_AFE:               return 'h0000_2000;
    ADDR_SHAPER:            return 'h0000_2060;
    ADDR_FFE_MAIN_INIT:     return 'h0004_0000;
    ADDR_GAIN_INIT:         return 'h0003_0000;
    ADDR_TIMING_GAIN:       return 'h0005_9CA4;
    ADDR_TIMING_SCALE:      return 'h0000_1010;
    ADDR_TIMING_LIMIT:      return 'h0000_1000;
    ADDR_AGC_CTRL:          return 'h0000_1008;
    ADDR_AGC_BAND:          return 'h0140_00A0;
    ADDR_SCHED_START:       return 'h0F8F_0F30;
    ADDR_TIMERS:            return 'h0400_0004;
    ADDR_STATUS_HOLD:       return 'h0800_2000;
    ADDR_HOLD_TIMES:        return 'h0100_0400;
    ADDR_AVERAGE:           return 'h00FF_088A;
    ADDR_MSE_OK_PAM5:       return 'h0008_2000;
    ADDR_MSE_FAIL_PAM5:     return 'h0010_3000;
    ADDR_MSE_OK_TRAINING:   return 'h0008_2000;
    ADDR_MSE_FAIL_TRAINING: return 'h0033_3000;
    ADDR_SIGNAL_PAM5:       return 'h0080_0000;
    ADDR_SIGNAL_TRAINING:   return 'h0080_0000;
    ADDR_FAR_END_LEVEL:     return 'h0019_0000;
    ADDR_MSE_GATE:          return 'h0020_4D5C;
    ADDR_COLLAPSE_HOLD:     return 'h8000_2000;
    ADDR_COLLAPSE_STEP:     return 'h0000_000C;
    ADDR_FFE_ALT_PRE_INIT:  return 'h0003_0000;
    ADDR_FFE_ALT_POST_INIT: return 'h000F_0000;
    default:                return 0;
  endcase
endfunction

// Offsets that software can access
function automatic bit register_in_map(int offset);
  if (register_mask(offset) != 0) return 1;
  if (offset >= ADDR_CNT_SLIP_FWD && offset <= ADDR_CNT_RETRAIN) return 1;
  case (offset & 'hFF0)
    ADDR_CNT_ILLEGAL_TX, ADDR_CNT_FFE_SAT, ADDR_CNT_SUM_SAT, ADDR_CNT_CLAMP, ADDR_CNT_OVERLOAD,
        ADDR_MSE, ADDR_SIGNAL, ADDR_RESIDUAL, ADDR_POLARITY:
    return 1;
    default: ;
  endcase
  case (offset)
    ADDR_ID, ADDR_STATUS, ADDR_COEF_RDATA, ADDR_COEF_CMD, ADDR_CNT_ILLEGAL_PHASE, ADDR_RETRAIN,
        ADDR_STICKY, ADDR_TIMING_PHASE, ADDR_TIMING_FREQ, ADDR_COLLAPSE_START:
    return 1;
    default: return 0;
  endcase
endfunction

function automatic bit register_read_only(int offset);
  case (offset & 'hFF0)
    ADDR_MSE, ADDR_SIGNAL, ADDR_RESIDUAL, ADDR_POLARITY: return 1;
    default: ;
  endcase
  return offset == ADDR_ID || offset == ADDR_STATUS || offset == ADDR_COEF_RDATA ||
      offset == ADDR_TIMING_PHASE || offset == ADDR_TIMING_FREQ || offset == ADDR_COLLAPSE_START;
endfunction

// Value stored by a write, with the clamps of DESKEW and the initial values
function automatic int unsigned register_store(int offset, int unsigned data);
  int unsigned value = data & register_mask(offset);
  case (offset)
    ADDR_DESKEW: begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if (((value >> (4 * pair)) & 'hF) > DESKEW_MAX) begin
          value = (value & ~(32'hF << (4 * pair))) | (DESKEW_MAX << (4 * pair));
        end
      end
    end
    ADDR_FFE_MAIN_INIT, ADDR_FFE_ALT_PRE_INIT, ADDR_FFE_ALT_POST_INIT: begin
      longint tap = longint'(signed'(value[FFE_COEF_W-1:0]));
      value = unsigned'(coef_clamp(COEF_UNIT_FFE, tap)) & 'h000F_FFFF;
    end
    ADDR_GAIN_INIT: value = unsigned'(coef_clamp(COEF_UNIT_GAIN, longint'(value)));
    default: ;
  endcase
  return value;
endfunction

typedef struct {
  int          cycle;
  int          offset;
  int unsigned mask;
  int unsigned value;
} bgt_register_change_t;

// Register image held in the current cycle, with writes scheduled ahead
class bgt_ref_regs;

  int unsigned          held[int];
  bgt_register_change_t pending   [$];

  function new();
    reset();
  endfunction

  function void reset();
    held.delete();
    pending.delete();
    for (int offset = 0; offset <= ADDR_SCHED_LAST; offset += 4) begin
      if (register_mask(offset) != 0) held[offset] = register_reset(offset);
    end
  endfunction

  // Store a value, or the bits of field_mask only, from effective_cycle on
  function void schedule(int effective_cycle, int offset, int unsigned value,
                         int unsigned field_mask = 32'hFFFF_FFFF);
    bgt_register_change_t change;
    change.cycle  = effective_cycle;
    change.offset = offset;
    change.mask   = field_mask;
    change.value  = value;
    pending.push_back(change);
  endfunction

  function void apply(int cycle);
    bgt_register_change_t kept[$];
    foreach (pending[index]) begin
      bgt_register_change_t change = pending[index];
      if (change.cycle > cycle) begin
        kept.push_back(change);
        continue;
      end
      held[change.offset] = (held[change.offset] & ~change.mask) | (change.value & change.mask);
    end
    pending = kept;
  endfunction

  function int unsigned word(int offset);
    return held.exists(offset) ? held[offset] : 0;
  endfunction

  function int unsigned field(int offset, int low, int width);
    return int'((longint'(word(offset)) >> low) & ((longint'(1) << width) - 1));
  endfunction

  function int signed_field(int offset, int low, int width);
    int unsigned value = field(offset, low, width);
    if (value[width-1]) return int'(value) - (1 << width);
    return int'(value);
  endfunction

  function bit flag(int offset, int position);
    return ((word(offset) >> position) & 1) != 0;
  endfunction

  // Step shift of one unit from a word laid out as ADAPT_STEP
  function int shift_of(int unsigned step_word, adapt_unit_e unit);
    return (step_word >> (STEP_W * int'(unit))) & ((1 << STEP_W) - 1);
  endfunction

  function int unsigned freeze_units();
    if (flag(ADDR_FREEZE, 31)) return (1 << ADAPT_UNITS) - 1;
    return field(ADDR_FREEZE, 0, ADAPT_UNITS);
  endfunction

endclass
