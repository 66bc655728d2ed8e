// Datapath and LMS engines of the reference model

class bgt_ref_datapath;

  localparam int RING = 256;

  // Fraction bits of the scaled estimate before its rounding, one per negative shift
  localparam int CANCEL_SCALE_GUARD = 4;

  // Cycles, after the port cycle of an event, at whose end it is counted
  localparam int ILLEGAL_TX_COUNT_CYCLE = 1;
  localparam int FFE_SAT_COUNT_CYCLE = 7;
  localparam int SUM_SAT_COUNT_CYCLE = 9;
  localparam int EVENT_COUNT_CYCLE = 1;

  // Datapath settings held in the current cycle
  int               cycle;
  int               shaper_main;
  int               shaper_post;
  int               echo_shift      [NUM_PAIRS];
  int               next_shift      [NUM_PAIRS];
  int               deskew          [NUM_PAIRS];

  // Coefficients held in the current cycle
  int               echo_coef       [NUM_PAIRS] [     EC_TAPS];
  int               next_coef       [NUM_PAIRS] [NEXT_FILTERS] [NEXT_TAPS];
  int               ffe_coef        [NUM_PAIRS] [    FFE_TAPS];
  int               gain_coef       [NUM_PAIRS];
  int               dfe_coef        [NUM_PAIRS] [    DFE_TAPS];

  // Step shifts of the updates computed in the current cycle
  int unsigned      adapt_step_word;

  // Symbol streams, indexed by symbol mod RING
  int               adc             [NUM_PAIRS] [        RING];
  int               code            [NUM_PAIRS] [        RING];
  int               dac             [NUM_PAIRS] [        RING];
  longint           ffe_sum         [NUM_PAIRS] [        RING];
  int               ffe_out         [NUM_PAIRS] [        RING];
  longint           echo_sum        [NUM_PAIRS] [        RING];
  longint           next_sum        [NUM_PAIRS] [        RING];
  longint           echo_est        [NUM_PAIRS] [        RING];
  longint           next_est        [NUM_PAIRS] [        RING];
  bgt_dfe_ref       dfe             [NUM_PAIRS];

  // Units whose update clamped a coefficient, one bit per adapt_unit_e, by symbol mod RING
  int               clamp_units     [NUM_PAIRS] [        RING];

  // Statistics of the datapath
  bgt_event_counter illegal_tx_count[NUM_PAIRS];
  bgt_event_counter ffe_sat_count   [NUM_PAIRS];
  bgt_event_counter sum_sat_count   [NUM_PAIRS];
  bgt_event_counter clamp_count     [NUM_PAIRS];

  function new();
    foreach (dfe[pair]) begin
      dfe[pair] = new();
      illegal_tx_count[pair] = new();
      ffe_sat_count[pair] = new();
      sum_sat_count[pair] = new();
      clamp_count[pair] = new();
    end
  endfunction

  function void reset_datapath();
    cycle = 0;
    shaper_main = 'h60;
    shaper_post = 'h20;
    adapt_step_word = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      echo_shift[pair] = 0;
      next_shift[pair] = 0;
      deskew[pair] = 0;
      gain_coef[pair] = int'(GAIN_RESET);
      for (int tap = 0; tap < EC_TAPS; tap++) echo_coef[pair][tap] = 0;
      for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
        for (int tap = 0; tap < NEXT_TAPS; tap++) next_coef[pair][filter][tap] = 0;
      end
      for (int tap = 0; tap < FFE_TAPS; tap++) ffe_coef[pair][tap] = 0;
      ffe_coef[pair][FFE_CURSOR] = int'(FFE_MAIN_RESET);
      for (int tap = 0; tap < DFE_TAPS; tap++) dfe_coef[pair][tap] = 0;
      for (int index = 0; index < RING; index++) begin
        adc[pair][index] = 0;
        code[pair][index] = 0;
        dac[pair][index] = 0;
        ffe_sum[pair][index] = 0;
        ffe_out[pair][index] = 0;
        echo_sum[pair][index] = 0;
        next_sum[pair][index] = 0;
        echo_est[pair][index] = 0;
        next_est[pair][index] = 0;
        clamp_units[pair][index] = 0;
      end
      dfe[pair].reset();
      illegal_tx_count[pair].reset();
      ffe_sat_count[pair].reset();
      sum_sat_count[pair].reset();
      clamp_count[pair].reset();
    end
  endfunction

  // Stored coefficient as held in the current cycle
  function int coef_value(coef_unit_e unit, int pair, int filter, int tap);
    case (unit)
      COEF_UNIT_ECHO: return echo_coef[pair][tap];
      COEF_UNIT_NEXT: return next_coef[pair][filter][tap];
      COEF_UNIT_FFE:  return ffe_coef[pair][tap];
      COEF_UNIT_DFE:  return dfe_coef[pair][tap];
      default:        return gain_coef[pair];
    endcase
  endfunction

  function void store_coef(coef_unit_e unit, int pair, int filter, int tap, int value);
    case (unit)
      COEF_UNIT_ECHO: echo_coef[pair][tap] = value;
      COEF_UNIT_NEXT: next_coef[pair][filter][tap] = value;
      COEF_UNIT_FFE:  ffe_coef[pair][tap] = value;
      COEF_UNIT_DFE:  dfe_coef[pair][tap] = value;
      default:        gain_coef[pair] = value;
    endcase
  endfunction

  // Results of recent symbols
  function int slot(int symbol);
    return ((symbol % RING) + RING) % RING;
  endfunction

  function int tx_code(int pair, int symbol);
    return symbol < 0 ? 0 : code[pair][slot(symbol)];
  endfunction

  function int adc_sample(int pair, int symbol);
    return symbol < 0 ? 0 : adc[pair][slot(symbol)];
  endfunction

  function int dac_word(int pair, int symbol);
    return symbol < 0 ? 0 : dac[pair][slot(symbol)];
  endfunction

  function int ffe_output(int pair, int symbol);
    return symbol < 0 ? 0 : ffe_out[pair][slot(symbol)];
  endfunction

  function longint echo_estimate(int pair, int symbol);
    return symbol < 0 ? 0 : echo_est[pair][slot(symbol)];
  endfunction

  function longint next_estimate(int pair, int symbol);
    return symbol < 0 ? 0 : next_est[pair][slot(symbol)];
  endfunction

  function int soft_symbol(int pair, int symbol);
    return dfe[pair].soft_at(symbol);
  endfunction

  function int decision(int pair, int symbol);
    return dfe[pair].decision_at(symbol);
  endfunction

  function int slicer_error(int pair, int symbol);
    return dfe[pair].error_at(symbol);
  endfunction

  function int residual(int pair, int symbol);
    return dfe[pair].residual_at(symbol);
  endfunction

  // Units whose update for this symbol clamped a coefficient
  function int clamp_mask(int pair, int symbol);
    return symbol < 0 ? 0 : clamp_units[pair][slot(symbol)];
  endfunction

  function int ffe_used_tap(int pair, int tap);
    return int'(rnd(longint'(ffe_coef[pair][tap]), FFE_DROP));
  endfunction

  function void dfe_taps(int pair, output int taps[DFE_TAPS+1]);
    taps[0] = 0;
    for (int k = 1; k <= DFE_TAPS; k++)
    taps[k] = int'(rnd(longint'(dfe_coef[pair][k-1]), DFE_DROP));
  endfunction

  // Capture the port inputs of this cycle
  function void capture(int adc_in[NUM_PAIRS][LANES], int tx_in[NUM_PAIRS][LANES]);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int symbol = 2 * cycle + lane;
        adc[pair][slot(symbol)] = adc_in[pair][lane];
        if (code_illegal(tx_in[pair][lane])) begin
          code[pair][slot(symbol)] = 0;
          illegal_tx_count[pair].add(cycle + ILLEGAL_TX_COUNT_CYCLE);
        end else begin
          code[pair][slot(symbol)] = tx_in[pair][lane];
        end
      end
    end
  endfunction

  // Cycle n+1: shaper
  function void shape(int pair, int n);
    for (int lane = 0; lane < LANES; lane++) begin
      int symbol = 2 * n + lane;
      dac[pair][slot(symbol)] = shaper_main * tx_code(pair, symbol) +
          shaper_post * tx_code(pair, symbol - 1);
    end
  endfunction

  // Cycle n+3: FFE taps
  function void ffe_filter(int pair, int n);
    for (int lane = 0; lane < LANES; lane++) begin
      int     symbol = 2 * n + lane;
      longint sum = 0;
      for (int k = 0; k < FFE_TAPS; k++) begin
        sum += rnd(longint'(ffe_coef[pair][k]), FFE_DROP) *
            adc_sample(pair, symbol + FFE_CURSOR - k);
      end
      ffe_sum[pair][slot(symbol)] = sum;
    end
  endfunction

  // Cycle n+5: gain trim, rounding and saturation
  function void ffe_gain(int pair, int n);
    longint gain = rnd(longint'(gain_coef[pair]), GAIN_DROP);
    for (int lane = 0; lane < LANES; lane++) begin
      int     symbol = 2 * n + lane;
      longint unbounded = rnd(ffe_sum[pair][slot(symbol)] * gain, GAIN_ROUND_SHIFT);
      longint value = sat(unbounded, FFE_OUT_W);
      ffe_out[pair][slot(symbol)] = int'(value);
      if (value != unbounded) ffe_sat_count[pair].add(n + FFE_SAT_COUNT_CYCLE);
    end
  endfunction

  // Cycle n+4: echo and NEXT taps
  function void cancel_filter(int pair, int n);
    for (int lane = 0; lane < LANES; lane++) begin
      int     symbol = 2 * n + lane;
      int     newest = symbol - CANCEL_WINDOW_START;
      longint echo = 0;
      longint next = 0;
      for (int k = 0; k < EC_TAPS; k++) begin
        echo += rnd(longint'(echo_coef[pair][k]), CANCEL_DROP) * tx_code(pair, newest - k);
      end
      for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
        int source = (pair + 1 + filter) % NUM_PAIRS;
        for (int k = 0; k < NEXT_TAPS; k++) begin
          next += rnd(longint'(next_coef[pair][filter][k]), CANCEL_DROP) *
              tx_code(source, newest - k);
        end
      end
      echo_sum[pair][slot(symbol)] = echo;
      next_sum[pair][slot(symbol)] = next;
    end
  endfunction

  // Cycle n+6: canceller output shifts
  function void cancel_scale(int pair, int n);
    for (int lane = 0; lane < LANES; lane++) begin
      int symbol = 2 * n + lane;
      echo_est[pair][slot(symbol)] = scale_estimate(echo_sum[pair][slot(symbol)], echo_shift[pair]);
      next_est[pair][slot(symbol)] = scale_estimate(next_sum[pair][slot(symbol)], next_shift[pair]);
    end
  endfunction

  // Shifts below 0 round half up to the 2**-11 level of the canceller sum
  function longint scale_estimate(longint sum, int shift);
    return rnd(sum * (longint'(1) << (shift + CANCEL_SCALE_GUARD)), CANCEL_SCALE_GUARD);
  endfunction

  // Cycle n+7: DFE taps read early
  function void dfe_early(int pair, int n);
    int     taps[DFE_TAPS+1];
    longint ffe [         2];
    longint echo[         2];
    longint next[         2];
    dfe_taps(pair, taps);
    for (int lane = 0; lane < LANES; lane++) begin
      ffe[lane]  = longint'(ffe_output(pair, 2 * n + lane));
      echo[lane] = echo_estimate(pair, 2 * n + lane);
      next[lane] = next_estimate(pair, 2 * n + lane);
    end
    dfe[pair].early(n, ffe, echo, next, taps);
  endfunction

  // Cycle n+8: decision loop
  function void dfe_close(int pair, int n, bit training);
    int taps[DFE_TAPS+1];
    dfe_taps(pair, taps);
    dfe[pair].close(n, taps, training);
    for (int lane = 0; lane < LANES; lane++) begin
      if (dfe[pair].saturated_at(2 * n + lane)) sum_sat_count[pair].add(n + SUM_SAT_COUNT_CYCLE);
    end
  endfunction

  // Run each stage on the symbol pair that reads its values in this cycle
  function void run_stages(bit training);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (cycle >= SHAPER_READ_CYCLE) shape(pair, cycle - SHAPER_READ_CYCLE);
      if (cycle >= FFE_TAP_READ_CYCLE) ffe_filter(pair, cycle - FFE_TAP_READ_CYCLE);
      if (cycle >= CANCEL_TAP_READ_CYCLE) cancel_filter(pair, cycle - CANCEL_TAP_READ_CYCLE);
      if (cycle >= GAIN_READ_CYCLE) ffe_gain(pair, cycle - GAIN_READ_CYCLE);
      if (cycle >= CANCEL_SHIFT_READ_CYCLE) cancel_scale(pair, cycle - CANCEL_SHIFT_READ_CYCLE);
      if (cycle >= DFE_EARLY_READ_CYCLE) dfe_early(pair, cycle - DFE_EARLY_READ_CYCLE);
      if (cycle >= DFE_LOOP_READ_CYCLE) dfe_close(pair, cycle - DFE_LOOP_READ_CYCLE, training);
    end
  endfunction

  // Cycle n+9: LMS updates
  function int adapt_step(adapt_unit_e unit);
    return (adapt_step_word >> (STEP_W * unit)) & ((1 << STEP_W) - 1);
  endfunction

  function bit adapt_echo(int pair, int symbol, int error);
    int newest = symbol - CANCEL_WINDOW_START;
    bit clamped = 0;
    for (int k = symbol % 4; k < EC_TAPS; k += 4) begin
      bit hit;
      longint delta = lms_delta(
          ADAPT_ECHO, error, tx_code(pair, newest - k), adapt_step(ADAPT_ECHO)
      );
      echo_coef[pair][k] = coef_update(COEF_UNIT_ECHO, echo_coef[pair][k], delta, hit);
      clamped |= hit;
    end
    return clamped;
  endfunction

  function bit adapt_next(int pair, int symbol, int error);
    int newest = symbol - CANCEL_WINDOW_START;
    bit clamped = 0;
    for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
      int source = (pair + 1 + filter) % NUM_PAIRS;
      for (int k = symbol % 4; k < NEXT_TAPS; k += 4) begin
        bit hit;
        longint delta = lms_delta(
            ADAPT_NEXT, error, tx_code(source, newest - k), adapt_step(ADAPT_NEXT)
        );
        next_coef[pair][filter][k] =
            coef_update(COEF_UNIT_NEXT, next_coef[pair][filter][k], delta, hit);
        clamped |= hit;
      end
    end
    return clamped;
  endfunction

  function bit adapt_ffe(int pair, int symbol, int error);
    bit clamped = 0;
    for (int k = 0; k < FFE_TAPS; k++) begin
      bit hit;
      longint delta;
      if (k == FFE_CURSOR) continue;
      delta = lms_delta(ADAPT_FFE, error, adc_sample(pair, symbol + FFE_CURSOR - k),
                        adapt_step(ADAPT_FFE));
      ffe_coef[pair][k] = coef_update(COEF_UNIT_FFE, ffe_coef[pair][k], delta, hit);
      clamped |= hit;
    end
    return clamped;
  endfunction

  function bit adapt_gain(int pair, int symbol, int error);
    bit clamped;
    longint delta = lms_delta(ADAPT_GAIN, error, decision(pair, symbol), adapt_step(ADAPT_GAIN));
    gain_coef[pair] = coef_update(COEF_UNIT_GAIN, gain_coef[pair], delta, clamped);
    return clamped;
  endfunction

  function bit adapt_dfe(int pair, int symbol, int error);
    bit clamped = 0;
    for (int k = 1; k <= DFE_TAPS; k++) begin
      bit hit;
      longint delta = lms_delta(
          ADAPT_DFE, error, decision(pair, symbol - k), adapt_step(ADAPT_DFE)
      );
      dfe_coef[pair][k-1] = coef_update(COEF_UNIT_DFE, dfe_coef[pair][k-1], delta, hit);
      clamped |= hit;
    end
    return clamped;
  endfunction

  function bit has_unit(int unit_mask, adapt_unit_e unit);
    return ((unit_mask >> int'(unit)) & 1) != 0;
  endfunction

  // Update one pair from the symbols 2n and 2n+1, even first, and count the clamps in cycle c + 1.
  // A clamp of the gain compensation counts with the even symbol.
  function void adapt_pair(int pair, int n, int unit_mask, bit from_residual, bit even_clamp);
    for (int lane = 0; lane < LANES; lane++) begin
      int symbol = 2 * n + lane;
      int error = slicer_error(pair, symbol);
      int cancel_error = from_residual ? residual(pair, symbol) : error;
      bit clamped[ADAPT_UNITS] = '{default: 0};
      int mask = 0;
      if (has_unit(unit_mask, ADAPT_ECHO))
        clamped[ADAPT_ECHO] = adapt_echo(pair, symbol, cancel_error);
      if (has_unit(unit_mask, ADAPT_NEXT))
        clamped[ADAPT_NEXT] = adapt_next(pair, symbol, cancel_error);
      if (has_unit(unit_mask, ADAPT_FFE)) clamped[ADAPT_FFE] = adapt_ffe(pair, symbol, error);
      if (has_unit(unit_mask, ADAPT_DFE)) clamped[ADAPT_DFE] = adapt_dfe(pair, symbol, error);
      if (has_unit(unit_mask, ADAPT_GAIN)) clamped[ADAPT_GAIN] = adapt_gain(pair, symbol, error);
      foreach (clamped[unit]) mask |= int'(clamped[unit]) << unit;
      if (symbol >= 0) clamp_units[pair][slot(symbol)] = mask;
      if (mask != 0 || (lane == 0 && even_clamp)) clamp_count[pair].add(cycle + EVENT_COUNT_CYCLE);
    end
  endfunction

  // Gain trim after a gain-step compensation, and whether it clamped
  function int compensated_gain(int held, bit down, output bit clamped);
    longint factor = down ? longint'(GAIN_COMP_DOWN) : longint'(GAIN_COMP_UP);
    longint value = rnde(longint'(held) * factor, GAIN_COMP_FRAC);
    longint low;
    longint high;
    coef_range(COEF_UNIT_GAIN, low, high);
    clamped = value < low || value > high;
    return int'(clamp(value, low, high));
  endfunction

  // Reinitialize the unit_mask of one pair
  function void reinit_pair(int pair, int unit_mask, int ffe_main, int gain, int ffe_pre = 0,
                            int ffe_post = 0);
    if (has_unit(unit_mask, ADAPT_ECHO)) begin
      for (int tap = 0; tap < EC_TAPS; tap++) echo_coef[pair][tap] = 0;
    end
    if (has_unit(unit_mask, ADAPT_NEXT)) begin
      for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
        for (int tap = 0; tap < NEXT_TAPS; tap++) next_coef[pair][filter][tap] = 0;
      end
    end
    if (has_unit(unit_mask, ADAPT_FFE)) begin
      for (int tap = 0; tap < FFE_TAPS; tap++) ffe_coef[pair][tap] = 0;
      ffe_coef[pair][FFE_CURSOR - 1] = ffe_pre;
      ffe_coef[pair][FFE_CURSOR] = ffe_main;
      ffe_coef[pair][FFE_CURSOR + 1] = ffe_post;
    end
    if (has_unit(unit_mask, ADAPT_DFE)) begin
      for (int tap = 0; tap < DFE_TAPS; tap++) dfe_coef[pair][tap] = 0;
    end
    if (has_unit(unit_mask, ADAPT_GAIN)) gain_coef[pair] = gain;
  endfunction

endclass
