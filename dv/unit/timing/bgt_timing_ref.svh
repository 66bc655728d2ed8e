// Serial timing loop reference

class bgt_timing_ref;

  localparam longint PHASE_TURN = 64'sd1 << (bgt_pkg::TIMING_PHASE_W);
  localparam int CODES = 1 << bgt_pkg::AFE_PHASE_W;
  localparam int FRAC = bgt_pkg::TIMING_FRAC;
  localparam int FREQ_EXTRA_FRAC = 8;

  // Loop state as held in the current cycle
  longint phase;
  longint freq;
  int command;
  bit slip_forward;
  bit slip_backward;
  bit limit;
  bit freq_clamp;

  // Last symbol of each pair
  int residual_last[bgt_pkg::NUM_PAIRS];
  int decision_last[bgt_pkg::NUM_PAIRS];

  // Detector registers: Z and Q of the previous cycle, and the D formed from them
  longint sum_held;
  longint tap_sum_held;
  bit sum_cleared;
  longint error_held;

  // Detector terms of the last step, the D it formed and the D its update used
  longint detector;
  longint detector_used;
  longint sum;
  longint tap_sum;
  longint tap_term[bgt_pkg::NUM_PAIRS];
  int weight[bgt_pkg::NUM_PAIRS];
  longint pair_sum[bgt_pkg::NUM_PAIRS];
  longint pair_tap_sum[bgt_pkg::NUM_PAIRS];

  function new();
    reset();
  endfunction

  function void reset();
    phase = 0;
    freq = 0;
    command = 0;
    slip_forward = 0;
    slip_backward = 0;
    limit = 0;
    freq_clamp = 0;
    clear_pipeline();
    detector = 0;
    detector_used = 0;
    sum = 0;
    tap_sum = 0;
    foreach (residual_last[p]) begin
      residual_last[p] = 0;
      decision_last[p] = 0;
      tap_term[p] = 0;
      weight[p] = 0;
      pair_sum[p] = 0;
      pair_tap_sum[p] = 0;
    end
  endfunction

  // Clear both detector registers. The cleared sums give D = 0 rather than -TARGET, so that the
  // two updates after a reset or a reinitialization both use D = 0.
  function void clear_pipeline();
    sum_held = 0;
    tap_sum_held = 0;
    sum_cleared = 1;
    error_held = 0;
  endfunction

  // Divide by a power of two, rounding to the nearest quotient and a tie to the even one
  static function longint round_even(longint value, int shift);
    longint divisor;
    longint quotient;
    longint remainder;
    if (shift == 0) return value;
    divisor   = 64'sd1 << shift;
    quotient  = value / divisor;
    remainder = value - quotient * divisor;
    if (remainder < 0) begin
      quotient -= 1;
      remainder += divisor;
    end
    if (2 * remainder > divisor || (2 * remainder == divisor && quotient % 2 != 0)) begin
      quotient += 1;
    end
    return quotient;
  endfunction

  // Mueller-Muller sum of the symbols of one cycle, in symbol order
  function longint detector_sum(int residual[bgt_pkg::NUM_PAIRS][bgt_pkg::LANES],
                                int decision[bgt_pkg::NUM_PAIRS][bgt_pkg::LANES],
                                bit [bgt_pkg::NUM_PAIRS-1:0] pairs);
    longint total = 0;
    for (int p = 0; p < bgt_pkg::NUM_PAIRS; p++) begin
      pair_sum[p] = 0;
      for (int l = 0; l < bgt_pkg::LANES; l++) begin
        pair_sum[p] += longint'(residual[p][l]) * decision_last[p] -
            longint'(residual_last[p]) * decision[p][l];
        residual_last[p] = residual[p][l];
        decision_last[p] = decision[p][l];
      end
      if (pairs[p]) total += pair_sum[p];
    end
    return total;
  endfunction

  // One cycle: inputs held in the cycle, state written at its end
  function void step(int residual[bgt_pkg::NUM_PAIRS][bgt_pkg::LANES],
                     int decision[bgt_pkg::NUM_PAIRS][bgt_pkg::LANES],
                     int first_tap[bgt_pkg::NUM_PAIRS], int precursor_tap[bgt_pkg::NUM_PAIRS],
                     int postcursor_tap[bgt_pkg::NUM_PAIRS], bit training,
                     bgt_pkg::timing_mode_e mode, bit reinit, bit load, int phase_init,
                     bgt_pkg::timing_config_t settings, bit freq_clear = 0);
    int gain_kp;
    int gain_ki;
    longint freq_sum;
    longint freq_next;
    longint freq_limit = longint'(settings.freq_limit) << FREQ_EXTRA_FRAC;
    longint phase_next;
    int gap;
    int set = training ? 1 : 0;

    // Tap terms weighted by a[2n-1]**2 + a[2n]**2, taken before the walk moves the last decision
    tap_sum = 0;
    for (int p = 0; p < bgt_pkg::NUM_PAIRS; p++) begin
      tap_term[p] = longint'(first_tap[p]) - longint'(precursor_tap[p]) +
          longint'(postcursor_tap[p]);
      weight[p] = decision_last[p] * decision_last[p] + decision[p][0] * decision[p][0];
      pair_tap_sum[p] = tap_term[p] * longint'(weight[p]);
      if (settings.pairs[p]) tap_sum += pair_tap_sum[p];
    end

    // Sums of this cycle
    sum = detector_sum(residual, decision, settings.pairs);

    // Scale the sums of the previous cycle with the settings of this one
    if (sum_cleared) detector = 0;
    else begin
      detector = (((8 * sum_held - tap_sum_held) * longint'(settings.scale[set])) >>> 7) -
          longint'($signed(settings.target[set]));
    end
    detector_used = error_held;

    // Loop update
    gain_kp = (mode == bgt_pkg::TIMING_ACQUIRE) ? int'(settings.kp_acquire) : int'(settings.kp_track);
    gain_ki = (mode == bgt_pkg::TIMING_ACQUIRE) ? int'(settings.ki_acquire) : int'(settings.ki_track);
    phase_next = phase;
    freq_next = freq;
    freq_clamp = 0;
    if (mode == bgt_pkg::TIMING_ACQUIRE || mode == bgt_pkg::TIMING_TRACK) begin
      freq_sum  = freq + round_even(detector_used * 256, gain_ki);
      freq_next = freq_sum;
      if (freq_sum > freq_limit) freq_next = freq_limit;
      if (freq_sum < -freq_limit) freq_next = -freq_limit;
      freq_clamp = (freq_next != freq_sum);
      phase_next = phase + round_even(freq, FREQ_EXTRA_FRAC) +
          round_even(detector_used * 256, gain_kp);
    end else if (mode == bgt_pkg::TIMING_COAST) begin
      phase_next = phase + round_even(freq, FREQ_EXTRA_FRAC);
    end

    // Load the detector registers in every mode
    sum_held = sum;
    tap_sum_held = tap_sum;
    sum_cleared = 0;
    error_held = detector;

    // Windup clear: I and both detector registers, while the phase takes its update
    if (freq_clear) begin
      freq_next = 0;
      clear_pipeline();
    end

    // Reinitialize or load the phase
    if (reinit) begin
      phase_next = longint'(phase_init) << FRAC;
      freq_next  = 0;
      clear_pipeline();
    end else if (load) begin
      phase_next = longint'(phase_init) << FRAC;
    end
    phase_next = ((phase_next % PHASE_TURN) + PHASE_TURN) % PHASE_TURN;

    // Command, from the phase held in this cycle
    gap = int'(((phase >> FRAC) - longint'(command) + longint'(CODES)) % longint'(CODES));
    limit = !(gap == 0 || gap == 1 || gap == CODES - 1);
    slip_forward = 0;
    slip_backward = 0;
    if (gap >= 1 && gap <= CODES / 2) begin
      slip_forward = (command == CODES - 1);
      command = (command + 1) % CODES;
    end else if (gap > CODES / 2) begin
      slip_backward = (command == 0);
      command = (command + CODES - 1) % CODES;
    end

    phase = phase_next;
    freq  = freq_next;
  endfunction

endclass
