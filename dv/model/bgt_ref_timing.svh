// Timing recovery of the reference model

class bgt_ref_timing;

  localparam longint PHASE_MODULUS = longint'(1) << TIMING_PHASE_W;
  localparam int FREQ_LIMIT_W = 23;
  localparam int FREQ_EXTRA_FRAC = 8;
  localparam int COMMAND_MODULUS = 1 << AFE_PHASE_W;

  // Loop state held in the current cycle
  longint phase_acc;
  longint freq;
  int     command;

  // Detector registers held in the current cycle
  longint sum_held;
  longint tap_sum_held;
  bit     sum_cleared;
  longint error_held;

  // Detector terms of this cycle, the scaled error formed in it and the one its update used
  longint detector;
  longint detector_used;
  longint tap_sum;
  longint tap_term      [NUM_PAIRS];
  bit     slip_forward;
  bit     slip_backward;
  bit     limit;
  bit     freq_clamp;

  function new();
    reset();
  endfunction

  function void reset();
    phase_acc = 0;
    freq = 0;
    command = 0;
    clear_detector();
    detector = 0;
    detector_used = 0;
    tap_sum = 0;
    foreach (tap_term[pair]) tap_term[pair] = 0;
    slip_forward = 0;
    slip_backward = 0;
    limit = 0;
    freq_clamp = 0;
  endfunction

  // Clear both detector registers. A cleared sum register gives D = 0 rather than -TARGET, so
  // that both updates after a reset or a reinitialization use D = 0.
  function void clear_detector();
    sum_held = 0;
    tap_sum_held = 0;
    sum_cleared = 1;
    error_held = 0;
  endfunction

  function longint wrap(longint value, longint modulus);
    return ((value % modulus) + modulus) % modulus;
  endfunction

  // One cycle; residual and decision hold r and a of 2n - 1, 2n and 2n + 1 for each pair, and
  // the taps are the used d[1], c[P-1] and c[P+1] of each pair as held in this cycle. The update
  // uses D of two cycles before, and SCALE and TARGET scale the sums of the cycle before.
  function void step(bgt_ref_regs regs, int mode, bit training, int residual[NUM_PAIRS][3],
                     int decision[NUM_PAIRS][3], int first_tap[NUM_PAIRS],
                     int precursor_tap[NUM_PAIRS], int postcursor_tap[NUM_PAIRS], bit load,
                     bit reinit, bit windup_clear);
    int timing_pairs = regs.field(ADDR_AVERAGE, 20, NUM_PAIRS);
    longint sum = 0;
    longint scale = longint'(regs.field(ADDR_TIMING_SCALE, training ? 8 : 0, TIMING_SCALE_W));
    longint target = longint'(regs.signed_field(
        ADDR_TIMING_TARGET, training ? 16 : 0, TIMING_TARGET_W
    ));
    longint next_phase = phase_acc;
    longint next_freq = freq;
    longint freq_limit = longint'(regs.field(
        ADDR_TIMING_LIMIT, 0, FREQ_LIMIT_W
    )) << FREQ_EXTRA_FRAC;
    longint initial_phase = longint'(regs.field(ADDR_AFE, 0, AFE_PHASE_W)) << TIMING_FRAC;
    int distance;

    // Detector and tap terms over the timing pairs
    tap_sum = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      longint weight = longint'(decision[pair][0]) * decision[pair][0] +
          longint'(decision[pair][1]) * decision[pair][1];
      tap_term[pair] = longint'(first_tap[pair]) - longint'(precursor_tap[pair]) +
          longint'(postcursor_tap[pair]);
      if (!timing_pairs[pair]) continue;
      for (int k = 1; k <= 2; k++) begin
        sum += longint'(residual[pair][k]) * decision[pair][k-1] -
            longint'(residual[pair][k-1]) * decision[pair][k];
      end
      tap_sum += tap_term[pair] * weight;
    end

    // Scale the sums registered in the previous cycle
    detector = sum_cleared ? 0 : rshift((8 * sum_held - tap_sum_held) * scale, 7) - target;
    detector_used = error_held;

    // Loop update of this mode
    freq_clamp = 0;
    if (mode == int'(TIMING_ACQUIRE) || mode == int'(TIMING_TRACK)) begin
      int     kp = regs.field(ADDR_TIMING_GAIN, mode == int'(TIMING_ACQUIRE) ? 0 : 10, 5);
      int     ki = regs.field(ADDR_TIMING_GAIN, mode == int'(TIMING_ACQUIRE) ? 5 : 15, 5);
      longint unclamped = freq + rnde(detector_used * 256, ki);
      next_freq = clamp(unclamped, -freq_limit, freq_limit);
      freq_clamp = next_freq != unclamped;
      next_phase = wrap(phase_acc + rnde(freq, FREQ_EXTRA_FRAC) + rnde(detector_used * 256, kp),
                        PHASE_MODULUS);
    end else if (mode == int'(TIMING_COAST)) begin
      next_phase = wrap(phase_acc + rnde(freq, FREQ_EXTRA_FRAC), PHASE_MODULUS);
    end

    // Slew the command one code toward the integer phase
    distance =
        int'(wrap((phase_acc >> TIMING_FRAC) - longint'(command), longint'(COMMAND_MODULUS)));
    limit = distance != 0 && distance != 1 && distance != COMMAND_MODULUS - 1;
    slip_forward = 0;
    slip_backward = 0;
    if (distance >= 1 && distance <= 64) begin
      slip_forward = command == COMMAND_MODULUS - 1;
      command = (command + 1) % COMMAND_MODULUS;
    end else if (distance > 64) begin
      slip_backward = command == 0;
      command = (command + COMMAND_MODULUS - 1) % COMMAND_MODULUS;
    end

    // Load both detector registers in every mode
    sum_held = sum;
    tap_sum_held = tap_sum;
    sum_cleared = 0;
    error_held = detector;

    // An AFE write replaces the phase update only, a windup clear the frequency update and the
    // detector registers only, and a restart wins over every other write
    if (load) next_phase = initial_phase;
    if (windup_clear) begin
      next_freq = 0;
      clear_detector();
    end
    if (reinit) begin
      next_phase = initial_phase;
      next_freq  = 0;
      clear_detector();
    end
    phase_acc = next_phase;
    freq = next_freq;
  endfunction

endclass
