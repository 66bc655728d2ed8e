// Transaction-level reference model of bgt_top

typedef struct {
  int         cycle;
  coef_unit_e unit;
  int         pair;
  int         filter;
  int         tap;
  int         value;
} bgt_coef_load_t;

typedef struct {
  int          cycle;
  int unsigned bits;
} bgt_sticky_change_t;

class bgt_ref_model extends bgt_ref_datapath;

  // STICKY bits
  localparam int STICKY_MAXWAIT = 0;
  localparam int STICKY_RETRAIN = 1;
  localparam int STICKY_RAIL_STEP = 2;
  localparam int STICKY_TIMING_LIMIT = 3;
  localparam int STICKY_FREQ_CLAMP = 4;
  localparam int STICKY_OVERLOAD = 8;

  // Registers and port-level units held in the current cycle
  bgt_ref_regs        regs;
  bgt_ref_seq         seq;
  bgt_ref_timing      timing;
  bgt_ref_agc         agc;
  int                 slicer_mode;
  int                 phase_held;
  int                 phase_previous;
  int                 role_held;

  // Requests written over APB, by the cycle that acts on them
  bgt_coef_load_t     loads               [        $];
  int                 afe_loads           [        $];
  int                 retrains            [        $];
  int unsigned        sticky;
  bgt_sticky_change_t sticky_sets         [        $];
  bgt_sticky_change_t sticky_clears       [        $];

  // Port values of the next cycle
  int                 dac_port            [NUM_PAIRS] [LANES];
  int                 soft_port           [NUM_PAIRS] [LANES];
  int                 dec_port            [NUM_PAIRS] [LANES];
  int                 symbol_port         [NUM_PAIRS] [LANES];
  bit                 valid_port;
  int                 afe_phase_port;
  int                 afe_gain_port;

  // Port-level statistics
  bgt_event_counter   illegal_phase_count;
  bgt_event_counter   overload_count      [NUM_PAIRS];
  bgt_event_counter   slip_fwd_count;
  bgt_event_counter   slip_back_count;
  bgt_event_counter   timing_limit_count;
  bgt_event_counter   freq_clamp_count;
  bgt_event_counter   rail_step_count;
  bgt_event_counter   maxwait_count;
  bgt_event_counter   retrain_count;

  function new();
    super.new();
    regs = new();
    seq = new();
    timing = new();
    agc = new();
    illegal_phase_count = new();
    slip_fwd_count = new();
    slip_back_count = new();
    timing_limit_count = new();
    freq_clamp_count = new();
    rail_step_count = new();
    maxwait_count = new();
    retrain_count = new();
    foreach (overload_count[pair]) overload_count[pair] = new();
    reset();
  endfunction

  // Return every register to its reset value, cycle 0 comes next
  function void reset();
    reset_datapath();
    regs.reset();
    seq.reset();
    timing.reset();
    agc.reset();
    decode_settings();
    phase_held = int'(PHASE_IDLE);
    phase_previous = int'(PHASE_IDLE);
    role_held = int'(ROLE_FOLLOWER);
    loads.delete();
    afe_loads.delete();
    retrains.delete();
    sticky = 0;
    sticky_sets.delete();
    sticky_clears.delete();
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        dac_port[pair][lane] = 0;
        soft_port[pair][lane] = 0;
        dec_port[pair][lane] = 0;
        symbol_port[pair][lane] = 2 * (1 - RX_LATENCY) + lane;
      end
      overload_count[pair].reset();
    end
    valid_port = 0;
    afe_phase_port = timing.command;
    afe_gain_port = agc.code;
    illegal_phase_count.reset();
    slip_fwd_count.reset();
    slip_back_count.reset();
    timing_limit_count.reset();
    freq_clamp_count.reset();
    rail_step_count.reset();
    maxwait_count.reset();
    retrain_count.reset();
  endfunction

  // Coefficient load, stored at the end of effective_cycle - 1
  function void load_coef(int effective_cycle, coef_unit_e unit, int pair, int filter, int tap,
                          longint data);
    bgt_coef_load_t load;
    load.cycle = effective_cycle;
    load.unit = unit;
    load.pair = pair;
    load.filter = filter;
    load.tap = tap;
    load.value = coef_clamp(unit, data);
    loads.push_back(load);
  endfunction

  // Register settings seen from effective_cycle on
  function void set_register(int effective_cycle, int offset, int unsigned value);
    regs.schedule(effective_cycle, offset, register_store(offset, value));
  endfunction

  function void set_shaper(int effective_cycle, int main_tap, int post_tap);
    regs.schedule(effective_cycle, ADDR_SHAPER, (main_tap & 'h7F) | ((post_tap & 'h7F) << 8));
  endfunction

  function void set_cancel_shift(int effective_cycle, int pair, int echo, int next);
    regs.schedule(effective_cycle, ADDR_CANCEL_SHIFT,
                  cancel_shift_fields(pair, echo, next), cancel_shift_fields(pair, -1, -1));
  endfunction

  function void set_deskew(int effective_cycle, int pair, int delay);
    int stored = delay > DESKEW_MAX ? DESKEW_MAX : delay;
    regs.schedule(effective_cycle, ADDR_DESKEW, stored << (4 * pair), 32'hF << (4 * pair));
  endfunction

  function void set_slicer_mode(int effective_cycle, int mode);
    regs.schedule(effective_cycle, ADDR_CTRL, mode & 3, 3);
  endfunction

  function void set_adapt_ctrl(int effective_cycle, int unsigned value);
    set_register(effective_cycle, ADDR_ADAPT_CTRL, value);
  endfunction

  function void set_adapt_step(int effective_cycle, int unsigned value);
    set_register(effective_cycle, ADDR_ADAPT_STEP, value);
  endfunction

  function void set_freeze(int effective_cycle, int unsigned value);
    set_register(effective_cycle, ADDR_FREEZE, value);
  endfunction

  // APB write that completes at the end of write_cycle, already checked for PSLVERR
  function void write_register(int write_cycle, int offset, int unsigned data);
    bgt_count_kind_e    kind;
    int                 pair;
    bgt_sticky_change_t change;
    if (counter_at(offset, kind, pair)) begin
      clear_counter(kind, pair, write_cycle);
      return;
    end
    case (offset)
      ADDR_STICKY: begin
        change.cycle = write_cycle;
        change.bits  = data;
        sticky_clears.push_back(change);
      end
      ADDR_RETRAIN: if (data[0]) retrains.push_back(write_cycle + 1);
      ADDR_AFE: begin
        afe_loads.push_back(write_cycle + 1);
        set_register(write_cycle + 1, offset, data);
      end
      default: if (register_mask(offset) != 0) set_register(write_cycle + 1, offset, data);
    endcase
  endfunction

  // Value of a register that the model owns, for a read in the current cycle
  function int unsigned read_register(int offset, int read_cycle);
    bgt_count_kind_e kind;
    int              pair = (offset >> 2) & 3;
    if (counter_at(offset, kind, pair)) return counter_value(kind, pair, read_cycle);
    case (offset & 'hFF0)
      ADDR_MSE:      return unsigned'(int'(seq.average_mse[pair]));
      ADDR_SIGNAL:   return unsigned'(int'(seq.average_signal[pair]));
      ADDR_RESIDUAL: return unsigned'(int'(seq.average_residual[pair]));
      ADDR_POLARITY: return unsigned'(int'(seq.average_polarity[pair]));
      default:       ;
    endcase
    case (offset)
      ADDR_ID:           return ID_VALUE;
      ADDR_STATUS:       return status_word();
      ADDR_STICKY:       return sticky;
      ADDR_RETRAIN:      return 0;
      ADDR_TIMING_PHASE: return unsigned'(int'(timing.phase_acc));
      ADDR_TIMING_FREQ:  return unsigned'(int'(timing.freq));
      ADDR_COLLAPSE_START: return collapse_start_bits();
      default:           return regs.word(offset);
    endcase
  endfunction

  function int unsigned collapse_start_bits();
    int unsigned bits = 0;
    foreach (seq.alt[pair]) bits |= (seq.alt[pair] ? 32'd1 : 32'd0) << pair;
    return bits;
  endfunction

  function int unsigned status_word();
    int unsigned value = 0;
    value |= unsigned'(phase_held);
    value |= unsigned'(role_held & 1) << 2;
    value |= (seq.status ? 32'd1 : 32'd0) << 3;
    value |= unsigned'(seq.step_index) << 4;
    value |= (seq.far_end ? 32'd1 : 32'd0) << 8;
    value |= unsigned'(seq.holdoff_bits(cycle)) << 12;
    value |= unsigned'(timing.command) << 16;
    value |= unsigned'(agc.code) << 24;
    return value;
  endfunction

  function bit loc_rcvr_status();
    return seq.status;
  endfunction

  function bgt_event_counter counter(bgt_count_kind_e kind, int pair);
    case (kind)
      COUNT_ILLEGAL_PHASE: return illegal_phase_count;
      COUNT_ILLEGAL_TX:    return illegal_tx_count[pair];
      COUNT_FFE_SAT:       return ffe_sat_count[pair];
      COUNT_SUM_SAT:       return sum_sat_count[pair];
      COUNT_CLAMP:         return clamp_count[pair];
      COUNT_OVERLOAD:      return overload_count[pair];
      COUNT_SLIP_FWD:      return slip_fwd_count;
      COUNT_SLIP_BACK:     return slip_back_count;
      COUNT_TIMING_LIMIT:  return timing_limit_count;
      COUNT_FREQ_CLAMP:    return freq_clamp_count;
      COUNT_RAIL_STEP:     return rail_step_count;
      COUNT_MAXWAIT:       return maxwait_count;
      default:             return retrain_count;
    endcase
  endfunction

  // Value of a counter read that completes in read_cycle
  function int unsigned counter_value(bgt_count_kind_e kind, int pair, int read_cycle);
    return counter(kind, pair).value(read_cycle);
  endfunction

  // Events since reset, clears ignored
  function int unsigned event_total(bgt_count_kind_e kind, int pair);
    return counter(kind, pair).total;
  endfunction

  function void clear_counter(bgt_count_kind_e kind, int pair, int clear_cycle);
    counter(kind, pair).clear(clear_cycle);
  endfunction

  // Count an event of this cycle at the end of cycle + delay, with its STICKY bit
  function void count_event(bgt_count_kind_e kind, int pair, int sticky_bit,
                            int delay = EVENT_COUNT_CYCLE);
    bgt_sticky_change_t change;
    counter(kind, pair).add(cycle + delay);
    if (sticky_bit < 0) return;
    change.cycle = cycle + delay;
    change.bits  = 1 << sticky_bit;
    sticky_sets.push_back(change);
  endfunction

  // Settings held in this cycle
  function void decode_settings();
    shaper_main = regs.field(ADDR_SHAPER, 0, SHAPER_MAIN_W);
    shaper_post = regs.signed_field(ADDR_SHAPER, 8, SHAPER_POST_W);
    slicer_mode = regs.field(ADDR_CTRL, 0, 2);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      echo_shift[pair] = regs.signed_field(ADDR_CANCEL_SHIFT, CANCEL_SHIFT_STRIDE * pair,
                                           CANCEL_SHIFT_FIELD_W);
      next_shift[pair] = regs.signed_field(ADDR_CANCEL_SHIFT, CANCEL_SHIFT_STRIDE * pair + CANCEL_SHIFT_NEXT,
                                           CANCEL_SHIFT_FIELD_W);
      deskew[pair] = regs.field(ADDR_DESKEW, 4 * pair, DESKEW_W);
    end
  endfunction

  // Registers and loads due by this cycle; safe to call more than once
  function void begin_cycle();
    regs.apply(cycle);
    apply_loads(cycle);
    decode_settings();
  endfunction

  function void apply_loads(int last_cycle);
    bgt_coef_load_t kept[$];
    foreach (loads[index]) begin
      if (loads[index].cycle > last_cycle) kept.push_back(loads[index]);
      else begin
        store_coef(loads[index].unit, loads[index].pair, loads[index].filter, loads[index].tap,
                   loads[index].value);
      end
    end
    loads = kept;
  endfunction

  function bit training_set();
    case (slicer_mode)
      int'(SLICER_TRAINING): return 1;
      int'(SLICER_PAM5): return 0;
      default: return phase_held == int'(PHASE_SILENT) || phase_held == int'(PHASE_TRAINING);
    endcase
  endfunction

  // Whether a request acts in this cycle, dropping those already done
  function bit due(ref int cycles[$]);
    bit found = 0;
    int kept[$];
    foreach (cycles[index]) begin
      if (cycles[index] == cycle) found = 1;
      if (cycles[index] > cycle) kept.push_back(cycles[index]);
    end
    cycles = kept;
    return found;
  endfunction

  // Sequencer, timing loop and gain loop of this cycle
  function void run_control(int adc_in[NUM_PAIRS][LANES], bit training);
    int n = cycle - LMS_UPDATE_CYCLE;
    int error[NUM_PAIRS][LANES];
    int level[NUM_PAIRS][LANES];
    int rest[NUM_PAIRS][LANES];
    int samples[NUM_PAIRS][LANES+1];
    int detector_residual[NUM_PAIRS][3];
    int detector_decision[NUM_PAIRS][3];
    int taps[DFE_TAPS+1];
    int first_tap[NUM_PAIRS];
    int precursor_tap[NUM_PAIRS];
    int postcursor_tap[NUM_PAIRS];
    bit retrain = due(retrains);
    bit afe_load = due(afe_loads);

    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int index = 0; index < 3; index++) begin
        detector_residual[pair][index] = residual(pair, 2 * n - 1 + index);
        detector_decision[pair][index] = decision(pair, 2 * n - 1 + index);
      end
      dfe_taps(pair, taps);
      first_tap[pair] = taps[1];
      precursor_tap[pair] = ffe_used_tap(pair, FFE_CURSOR - 1);
      postcursor_tap[pair] = ffe_used_tap(pair, FFE_CURSOR + 1);
      for (int index = 0; index <= LANES; index++) begin
        samples[pair][index] = adc_sample(pair, 2 * n + index);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        error[pair][lane] = slicer_error(pair, 2 * n + lane);
        level[pair][lane] = decision(pair, 2 * n + lane);
        rest[pair][lane]  = residual(pair, 2 * n + lane);
      end
    end

    seq.step(regs, cycle, phase_held, phase_previous, role_held, training, error, level, rest,
             samples, adc_in, retrain, timing.freq);
    timing.step(regs, seq.timing_mode, training, detector_residual, detector_decision, first_tap,
                precursor_tap, postcursor_tap, afe_load, seq.loop_reinit, seq.windup_clear);
    agc.step(regs, cycle, seq.agc_mode, adc_in, afe_load, seq.loop_reinit);

    // Events of this cycle
    // The sequencer forms its maxwait, retrain and overload events in the cycle in which they
    // act, so these three count at the end of that cycle and not one cycle later.
    if (seq.maxwait_event) count_event(COUNT_MAXWAIT, 0, STICKY_MAXWAIT, 0);
    if (seq.retrain_event) count_event(COUNT_RETRAIN, 0, STICKY_RETRAIN, 0);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (seq.overload_event[pair]) count_event(COUNT_OVERLOAD, pair, STICKY_OVERLOAD + pair, 0);
    end
    if (timing.slip_forward) count_event(COUNT_SLIP_FWD, 0, -1);
    if (timing.slip_backward) count_event(COUNT_SLIP_BACK, 0, -1);
    if (timing.limit) count_event(COUNT_TIMING_LIMIT, 0, STICKY_TIMING_LIMIT);
    if (timing.freq_clamp) count_event(COUNT_FREQ_CLAMP, 0, STICKY_FREQ_CLAMP);
    if (agc.rail_step) count_event(COUNT_RAIL_STEP, 0, STICKY_RAIL_STEP);
  endfunction

  // Coefficient writes at the end of this cycle: update, then compensation, reinit and load
  function void write_coefs();
    int n = cycle - LMS_UPDATE_CYCLE;
    int freeze = regs.freeze_units();
    int ffe_main = regs.signed_field(ADDR_FFE_MAIN_INIT, 0, FFE_COEF_W);
    int gain = int'(regs.field(ADDR_GAIN_INIT, 0, GAIN_COEF_W));
    int ffe_pre = regs.signed_field(ADDR_FFE_ALT_PRE_INIT, 0, FFE_COEF_W);
    int ffe_post = regs.signed_field(ADDR_FFE_ALT_POST_INIT, 0, FFE_COEF_W);
    bit compensate = agc.compensate && !has_unit(freeze, ADAPT_GAIN);

    adapt_step_word = seq.adapt_shifts;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      bit compensation_clamped = 0;
      int compensated = compensated_gain(
          gain_coef[pair], agc.compensate_down, compensation_clamped
      );
      adapt_pair(pair, n, seq.adapt_units[pair], seq.adapt_residual,
                 compensate && compensation_clamped);
      if (compensate) gain_coef[pair] = compensated;

      // Take the second start where the pair's start bit is set after this cycle
      if (seq.alt[pair]) begin
        reinit_pair(pair, seq.reinit_units | seq.pair_units[pair], ffe_main, gain, ffe_pre,
                    ffe_post);
      end else begin
        reinit_pair(pair, seq.reinit_units | seq.pair_units[pair], ffe_main, gain);
      end
    end
    apply_loads(cycle + 1);
  endfunction

  // Advance one clock cycle with the port inputs of that cycle
  function void step(int adc_in[4][2], int tx_in[4][2], int phase_code, bit role);
    bit training;

    begin_cycle();
    training = training_set();
    capture(adc_in, tx_in);
    run_stages(training);

    // Register the port outputs of the next cycle
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int symbol = 2 * (cycle + 1 - RX_LATENCY) + lane - deskew[pair];
        dac_port[pair][lane] = dac_word(pair, 2 * (cycle - 1) + lane);
        symbol_port[pair][lane] = symbol;
        soft_port[pair][lane] = soft_symbol(pair, symbol);
        dec_port[pair][lane] = decision(pair, symbol);
      end
    end
    valid_port = cycle + 1 >= RX_LATENCY;
    afe_phase_port = timing.command;
    afe_gain_port = agc.code;

    run_control(adc_in, training);
    write_coefs();

    // Hold the phase and role
    if (phase_code > int'(PHASE_DATA)) illegal_phase_count.add(cycle + EVENT_COUNT_CYCLE);
    phase_previous = phase_held;
    if (phase_held == int'(PHASE_IDLE)) role_held = int'(role);
    if (phase_code <= int'(PHASE_DATA)) phase_held = phase_code;

    // STICKY: clears written in this cycle, then the bits counted at its end
    foreach (sticky_clears[index]) begin
      if (sticky_clears[index].cycle == cycle) sticky &= ~sticky_clears[index].bits;
    end
    sticky_clears.delete();
    foreach (sticky_sets[index]) begin
      if (sticky_sets[index].cycle == cycle) sticky |= sticky_sets[index].bits;
    end
    while (sticky_sets.size() > 0 && sticky_sets[0].cycle <= cycle) void'(sticky_sets.pop_front());

    // Fold the events counted by the end of this cycle
    illegal_phase_count.settle(cycle);
    slip_fwd_count.settle(cycle);
    slip_back_count.settle(cycle);
    timing_limit_count.settle(cycle);
    freq_clamp_count.settle(cycle);
    rail_step_count.settle(cycle);
    maxwait_count.settle(cycle);
    retrain_count.settle(cycle);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      illegal_tx_count[pair].settle(cycle);
      ffe_sat_count[pair].settle(cycle);
      sum_sat_count[pair].settle(cycle);
      clamp_count[pair].settle(cycle);
      overload_count[pair].settle(cycle);
    end
    cycle++;
  endfunction

endclass
