// Start-up sequencer of the reference model

class bgt_ref_seq;

  localparam int RAIL_RING = 32;
  localparam int RUN_LIMIT = (1 << 16) - 1;
  localparam int TIMER_LIMIT = 1 << 24;
  localparam int MAXWAIT_LIMIT = (1 << 24) - 1;
  localparam longint AVERAGE_TOP = (longint'(1) << AVERAGE_W) - 1;
  localparam int POLARITY_AVERAGE_SHIFT = 8;
  localparam int EQUALIZER_UNITS = (1 << int'(ADAPT_FFE)) | (1 << int'(ADAPT_DFE)) |
      (1 << int'(ADAPT_GAIN));
  localparam int WINDUP_HOLD_CYCLES = 4096;
  localparam longint WINDUP_MARGIN = 224;
  localparam int FREQ_LIMIT_W = 23;

  // Schedule
  int          step_index;
  int unsigned step_ctrl;
  int unsigned step_shift;
  int          step_timer;

  // Status, timers and flags
  bit          status;
  bit          far_end;
  int          minwait_count;
  int          maxwait_count;
  int          good_run;
  int          fail_run        [NUM_PAIRS];
  int          negated_run     [NUM_PAIRS];
  int          far_run;
  int          windup_run;

  // Collapse restart: start bit and the failing and slow runs of each pair
  bit          alt             [NUM_PAIRS];
  int          collapse_fail_run[NUM_PAIRS];
  int          collapse_slow_run[NUM_PAIRS];

  // Overload hold-off
  bit          rail            [NUM_PAIRS] [RAIL_RING];
  bit          holdoff_previous[NUM_PAIRS];
  int          holdoff_run     [NUM_PAIRS];
  bit          coast_pending;
  bit          coast_due;

  // Averages
  longint      average_mse     [NUM_PAIRS];
  longint      average_signal  [NUM_PAIRS];
  longint      average_residual[NUM_PAIRS];
  longint      average_polarity[NUM_PAIRS];

  // Control of the current cycle
  int          adapt_units     [NUM_PAIRS];
  int unsigned adapt_shifts;
  bit          adapt_residual;
  int          timing_mode;
  int          agc_mode;
  bit          holdoff         [NUM_PAIRS];
  bit          gated           [NUM_PAIRS];

  // Restarts at the end of the current cycle
  int          reinit_units;
  int          pair_units      [NUM_PAIRS];
  bit          loop_reinit;
  bit          windup_clear;
  bit          collapse_jump;

  // Events of the current cycle
  bit          maxwait_event;
  bit          retrain_event;
  bit          overload_event  [NUM_PAIRS];
  bit          negated_event   [NUM_PAIRS];
  bit          collapse_event  [NUM_PAIRS];

  function new();
    reset();
  endfunction

  function void reset();
    step_index = 0;
    step_ctrl = 0;
    step_shift = 0;
    step_timer = 0;
    status = 0;
    far_end = 0;
    minwait_count = 0;
    maxwait_count = 0;
    good_run = 0;
    far_run = 0;
    windup_run = 0;
    adapt_shifts = 0;
    adapt_residual = 0;
    timing_mode = int'(TIMING_HOLD);
    agc_mode = int'(AGC_OFF);
    reinit_units = 0;
    loop_reinit = 0;
    windup_clear = 0;
    collapse_jump = 0;
    maxwait_event = 0;
    retrain_event = 0;
    coast_pending = 0;
    coast_due = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      fail_run[pair] = 0;
      negated_run[pair] = 0;
      pair_units[pair] = 0;
      negated_event[pair] = 0;
      alt[pair] = 0;
      collapse_fail_run[pair] = 0;
      collapse_slow_run[pair] = 0;
      collapse_event[pair] = 0;
      foreach (rail[pair][index]) rail[pair][index] = 0;
      holdoff_previous[pair] = 0;
      holdoff_run[pair] = 0;
      average_mse[pair] = AVERAGE_TOP;
      average_signal[pair] = 0;
      average_residual[pair] = 0;
      average_polarity[pair] = 0;
      adapt_units[pair] = 0;
      holdoff[pair] = 0;
      gated[pair] = 0;
      overload_event[pair] = 0;
    end
  endfunction

  // A rail sample on the port in cycle k holds off cycles k + 7 to k + 21
  function bit holdoff_at(int pair, int cycle);
    for (int back = OVERLOAD_START; back < OVERLOAD_START + OVERLOAD_CYCLES; back++) begin
      if (cycle - back >= 0 && rail[pair][(cycle-back)%RAIL_RING]) return 1;
    end
    return 0;
  endfunction

  // Run counter of a rule that asks for a condition in each of the last hold cycles
  function int advance(int run, bit condition);
    if (!condition) return 0;
    return run < RUN_LIMIT ? run + 1 : run;
  endfunction

  function bit fires(int run, bit condition, int hold);
    return condition && run + 1 >= (hold > 1 ? hold : 1);
  endfunction

  function longint average_step(longint average, longint square, int shift);
    return average + rshift(square - average, shift);
  endfunction

  // Hold-off of every pair in a cycle whose rail samples are all known
  function int holdoff_bits(int cycle);
    int bits = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) bits |= int'(holdoff_at(pair, cycle)) << pair;
    return bits;
  endfunction

  // One cycle: the control of cycle c, then the state held in c + 1
  function void step(bgt_ref_regs regs, int cycle, int phase_now, int phase_before, int role,
                     bit training, int error[NUM_PAIRS][LANES], int decision[NUM_PAIRS][LANES],
                     int residual[NUM_PAIRS][LANES], int samples[NUM_PAIRS][LANES+1],
                     int adc[NUM_PAIRS][LANES], bit retrain, longint freq);
    bit idle = phase_now == int'(PHASE_IDLE);
    bit changed = phase_now != phase_before;
    bit software = regs.flag(ADDR_ADAPT_CTRL, 31);
    int freeze = regs.freeze_units();
    int status_pairs = regs.field(ADDR_AVERAGE, 16, NUM_PAIRS);
    int timing_pairs = regs.field(ADDR_AVERAGE, 20, NUM_PAIRS);
    int unsigned control = software ? regs.word(ADDR_ADAPT_CTRL) : step_ctrl;
    bit status_hold = !software && step_ctrl[11];
    bit gate = !software && step_ctrl[14];
    longint mse_gate = longint'(regs.word(ADDR_MSE_GATE));
    bit exit_far_end = step_ctrl[12];
    int ok_hold = regs.field(ADDR_STATUS_HOLD, 0, 16);
    int fail_hold = regs.field(ADDR_STATUS_HOLD, 16, 16);
    int far_hold = regs.field(ADDR_HOLD_TIMES, 0, 16);
    int overload_hold = regs.field(ADDR_HOLD_TIMES, 16, 16);
    longint far_level = longint'(regs.word(ADDR_FAR_END_LEVEL));
    longint freq_limit = longint'(regs.field(ADDR_TIMING_LIMIT, 0, FREQ_LIMIT_W));
    bit windup_armed = role == int'(ROLE_FOLLOWER) && phase_now == int'(PHASE_SILENT) && !software;
    bit collapse_armed = role == int'(ROLE_LEADER) && phase_now == int'(PHASE_TRAINING) &&
        step_ctrl[15] && !software && !status && ((freeze >> int'(ADAPT_FFE)) & 1) == 0;
    int collapse_failing_hold = regs.field(ADDR_COLLAPSE_HOLD, 0, 16);
    int collapse_slow_hold = regs.field(ADDR_COLLAPSE_HOLD, 16, 16);
    bit wound = (freq < 0 ? -freq : freq) > WINDUP_MARGIN * freq_limit;
    longint mse_ok = longint'(regs.word(training ? ADDR_MSE_OK_TRAINING : ADDR_MSE_OK_PAM5));
    longint mse_fail = longint'(regs.word(training ? ADDR_MSE_FAIL_TRAINING : ADDR_MSE_FAIL_PAM5));
    longint signal_min = longint'(regs.word(training ? ADDR_SIGNAL_TRAINING : ADDR_SIGNAL_PAM5));
    int mode;
    bit coast = coast_due;
    bit coast_now = 0;
    bit counted_timing_pair = 0;
    bit counted_all_failing = 1;
    bit good_all = 1;
    bit good_paused = 0;
    bit far_all = 1;
    bit failing[NUM_PAIRS];
    bit good[NUM_PAIRS];
    bit collapse_acts[NUM_PAIRS];
    bit collapse_any = 0;
    bit ok_fires;
    bit fail_fires = 0;
    bit expiry = 0;
    bit forced;
    bit restart;
    bit restart_averages;
    bit next_status;

    // Hold-off of this cycle and the rail samples that start new ones
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      holdoff[pair] = holdoff_at(pair, cycle);
      overload_event[pair] = holdoff[pair] && !holdoff_previous[pair];
      rail[pair][cycle%RAIL_RING] = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (adc[pair][lane] == -512 || adc[pair][lane] == 511) rail[pair][cycle%RAIL_RING] = 1;
      end
      if (holdoff[pair] && timing_pairs[pair]) coast_now = 1;
    end

    // Delay the hold-off coast by two cycles
    // The update at the end of cycle c uses D[c - 2], so the coast follows the hold-off and
    // TIMING_PAIRS of that cycle.
    coast_due = coast_pending;
    coast_pending = coast_now;

    // Failing pairs of this cycle
    // TRACK is forced to COAST only while every pair in both masks fails. One failing pair must
    // not stop the loop, because the phase of the healthy pairs would drift with the frequency error.
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      bit overloaded = fires(holdoff_run[pair], holdoff[pair], overload_hold);
      failing[pair] = average_mse[pair] > mse_fail || average_signal[pair] < signal_min ||
          average_polarity[pair] < 0 || overloaded;
      if (timing_pairs[pair] && status_pairs[pair]) begin
        counted_timing_pair = 1;
        if (!failing[pair]) counted_all_failing = 0;
      end
    end

    // Adaptation control
    adapt_shifts   = software ? regs.word(ADDR_ADAPT_STEP) : step_shift;
    adapt_residual = control[8];
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      adapt_units[pair] = holdoff[pair] ? 0 : int'(control & ((1 << ADAPT_UNITS) - 1)) & ~freeze;
      gated[pair] = gate && average_mse[pair] >= mse_gate;
      if (gated[pair]) adapt_units[pair] &= ~EQUALIZER_UNITS;
    end

    // Timing and gain-loop modes
    mode = (control >> 9) & 3;
    if (role == int'(ROLE_LEADER)) mode = int'(TIMING_HOLD);
    else if (coast && (mode == int'(TIMING_ACQUIRE) || mode == int'(TIMING_TRACK))) begin
      mode = int'(TIMING_COAST);
    end else if (!idle && counted_timing_pair && counted_all_failing &&
                 mode == int'(TIMING_TRACK)) begin
      mode = int'(TIMING_COAST);
    end
    timing_mode = mode;
    agc_mode = !control[5] ? int'(AGC_OFF) : control[6] ? int'(AGC_DOWN_ONLY) : int'(AGC_ON);

    // Maxwait timer
    if (changed || status ||
        (phase_now != int'(PHASE_SILENT) && phase_now != int'(PHASE_TRAINING))) begin
      maxwait_count = 0;
    end else if (regs.field(
            ADDR_TIMERS, 16, 16
        ) != 0 && maxwait_count >= regs.field(
            ADDR_TIMERS, 16, 16
        ) * 256) begin
      expiry = 1;
      maxwait_count = 0;
    end else if (maxwait_count < MAXWAIT_LIMIT) begin
      maxwait_count++;
    end
    maxwait_event = expiry;

    // Conditions of the run rules in this cycle
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      good[pair] = average_signal[pair] >= signal_min && average_mse[pair] < mse_ok &&
          average_polarity[pair] > 0;
      if (status_pairs[pair]) begin
        if (!good[pair]) good_all = 0;
        if (holdoff[pair]) good_paused = 1;
        if (average_residual[pair] < far_level) far_all = 0;
        if (fires(fail_run[pair], failing[pair], fail_hold)) fail_fires = 1;
      end
      holdoff_run[pair] = advance(holdoff_run[pair], holdoff[pair]);
    end
    ok_fires = !good_paused && fires(good_run, good_all, ok_hold);

    // Windup of the follower's frequency in SILENT, with I and FREQ_LIMIT as held in this cycle
    windup_clear = windup_armed && fires(windup_run, wound, WINDUP_HOLD_CYCLES);

    // Negated pairs, evaluated outside IDLE and software mode, and not in a held step
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      bit negative = average_polarity[pair] < 0;
      negated_event[pair] = !idle && !software && !status_hold &&
          fires(negated_run[pair], negative, fail_hold);
    end

    // Collapse restart of the leader's counted pairs in a step with COLLAPSE, while NOT_OK
    // A hold of 0 turns its own condition off instead of firing in every cycle.
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      collapse_acts[pair] = collapse_armed && status_pairs[pair];
      collapse_event[pair] = collapse_acts[pair] &&
          ((collapse_failing_hold != 0 &&
            fires(collapse_fail_run[pair], failing[pair], collapse_failing_hold)) ||
           (collapse_slow_hold != 0 &&
            fires(collapse_slow_run[pair], !good[pair], collapse_slow_hold)));
      if (collapse_event[pair]) collapse_any = 1;
      pair_units[pair] = negated_event[pair] || collapse_event[pair] ?
          EQUALIZER_UNITS & ~freeze : 0;
    end

    // Loc_rcvr_status
    restart = changed || expiry || retrain || windup_clear;
    forced = idle || retrain || expiry || windup_clear ||
        (changed && phase_now == int'(PHASE_TRAINING) && role == int'(ROLE_FOLLOWER));
    next_status = status;
    if (forced) next_status = 0;
    else if (!status_hold) begin
      if (fail_fires) next_status = 0;
      else if (ok_fires && minwait_count >= regs.field(ADDR_TIMERS, 0, 16) * 256) next_status = 1;
    end

    // Good and failing runs restart with the status and the schedule, and pause while it is held
    // The good run also pauses over the hold-off of a counted pair, whose averages are frozen then.
    if (forced || restart) begin
      good_run = 0;
      foreach (fail_run[pair]) fail_run[pair] = 0;
    end else if (!status_hold) begin
      if (!good_paused) good_run = advance(good_run, good_all);
      foreach (fail_run[pair]) fail_run[pair] = advance(fail_run[pair], failing[pair]);
    end

    // Negated-pair runs follow the failing runs, and restart in software mode and on firing
    foreach (negated_run[pair]) begin
      if (forced || restart || software || negated_event[pair]) negated_run[pair] = 0;
      else if (!status_hold)
        negated_run[pair] = advance(negated_run[pair], average_polarity[pair] < 0);
    end

    // A collapse restart starts the pair's negated run and the good run again
    foreach (collapse_event[pair]) begin
      if (!collapse_event[pair]) continue;
      good_run = 0;
      negated_run[pair] = 0;
    end

    // Collapse runs restart outside the rule, with the schedule and at any pair's firing
    foreach (collapse_acts[pair]) begin
      if (!collapse_acts[pair] || restart || collapse_any) begin
        collapse_fail_run[pair] = 0;
        collapse_slow_run[pair] = 0;
      end else begin
        collapse_fail_run[pair] = advance(collapse_fail_run[pair], failing[pair]);
        collapse_slow_run[pair] = advance(collapse_slow_run[pair], !good[pair]);
      end
    end
    retrain_event = status && !next_status && phase_now == int'(PHASE_DATA);
    status = next_status;

    // Windup run; it restarts outside the follower's SILENT, in software mode and with the schedule
    if (!windup_armed || restart) windup_run = 0;
    else windup_run = advance(windup_run, wound);

    // Minwait timer
    if (idle || retrain) minwait_count = 0;
    else if (minwait_count < TIMER_LIMIT) minwait_count++;

    // Averages, then their restart values on entering SILENT or TRAINING
    restart_averages = expiry || retrain || windup_clear ||
        (changed && (phase_now == int'(PHASE_SILENT) || phase_now == int'(PHASE_TRAINING)));
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (!idle && !holdoff[pair]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          longint e = longint'(error[pair][lane]);
          longint a = longint'(decision[pair][lane]);
          longint r = longint'(residual[pair][lane]);
          longint product = a * (longint'(samples[pair][lane]) + longint'(samples[pair][lane+1]));
          average_mse[pair] =
              average_step(average_mse[pair], e * e * 256, regs.field(ADDR_AVERAGE, 0, 4));
          average_signal[pair] = average_step(average_signal[pair], a * a * 65536 * 256,
                                              regs.field(ADDR_AVERAGE, 4, 4));
          average_residual[pair] =
              average_step(average_residual[pair], r * r * 256, regs.field(ADDR_AVERAGE, 8, 4));
          average_polarity[pair] =
              average_step(average_polarity[pair], product * 256, POLARITY_AVERAGE_SHIFT);
        end
      end
      if (negated_event[pair]) begin
        average_mse[pair] = AVERAGE_TOP;
        average_polarity[pair] = 0;
      end
      if (collapse_event[pair]) begin
        average_mse[pair] = AVERAGE_TOP;
        average_signal[pair] = 0;
        average_polarity[pair] = 0;
      end
      if (restart_averages) begin
        average_mse[pair] = AVERAGE_TOP;
        average_signal[pair] = 0;
        average_residual[pair] = 0;
        average_polarity[pair] = 0;
      end
      holdoff_previous[pair] = holdoff[pair];

      // Start bit; a clear in IDLE or with every average wins over the inversion
      if (idle || restart_averages) alt[pair] = 0;
      else if (collapse_event[pair]) alt[pair] = !alt[pair];
    end

    // Schedule; IDLE has no steps, so its entry loads the idle step
    collapse_jump = collapse_any && !restart;
    if (restart && idle) begin
      if (changed) begin
        step_ctrl  = 0;
        step_shift = 0;
        step_timer = 0;
      end
    end else if (restart) begin
      start_step(regs, regs.field(ADDR_SCHED_START, 16 * role + 4 * (phase_now - 1), SCHED_INDEX_W
                 ));
    end else if (collapse_any) begin
      start_step(regs, regs.field(ADDR_COLLAPSE_STEP, 0, SCHED_INDEX_W));
    end else if (!idle && !step_ctrl[13] && step_timer >= int'(step_ctrl >> 16) * 256 &&
                 (!step_ctrl[12] || far_end)) begin
      start_step(regs, (step_index + 1) % SCHED_STEPS);
    end else if (step_timer < TIMER_LIMIT) begin
      step_timer++;
    end

    // Far-end flag; its run counter counts only in steps with EXIT_FAR_END
    if (fires(far_run, far_all, far_hold)) far_end = 1;
    if (restart) far_end = 0;
    far_run = exit_far_end ? advance(far_run, far_all) : 0;

    // Reinitialization at the end of this cycle; RETRAIN keeps the timing loop and gain code
    loop_reinit = changed && idle && !regs.flag(ADDR_CTRL, 4);
    reinit_units = 0;
    if (loop_reinit || retrain || (expiry && phase_now == int'(PHASE_TRAINING))) begin
      reinit_units = ((1 << ADAPT_UNITS) - 1) & ~freeze;
    end
    if (windup_clear) reinit_units |= EQUALIZER_UNITS & ~freeze;

    // Keep the follower's equalizer over TRAINING restarts
    // Its TRAINING steps gate the FFE, DFE and gain trim by MSE_GATE, which no pair reaches from the
    // initial values, so a reinitialized equalizer would never train again.
    if (role == int'(ROLE_FOLLOWER) && phase_now == int'(PHASE_TRAINING)) begin
      reinit_units &= ~EQUALIZER_UNITS;
    end
  endfunction

  // Copy the control word and shifts of a table entry as held now
  function void start_step(bgt_ref_regs regs, int index);
    step_index = index;
    step_ctrl  = regs.word(ADDR_STEP_CTRL + 8 * index);
    step_shift = regs.word(ADDR_STEP_SHIFT + 8 * index);
    step_timer = 0;
  endfunction

endclass
