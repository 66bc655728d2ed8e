// Cancellation of weak echoes

  localparam int unsigned AFE_GAIN_OVERRIDE = 32'h0001_0000;
  localparam int CANCEL_SHIFT_LOWEST = -4;
  localparam int CANCEL_USED_LIMIT = 8190;
  localparam int CANCEL_USED_HALF = 4095;
  localparam int unsigned ADAPT_ECHO_NEXT_RESIDUAL = 32'h8000_0103;

  // Channels of one test, each with four draws of echo and NEXT
  function automatic void cancel_channels(string name, ref string tags[$]);
    string list;
    int start;
    tags.delete();
    if ($value$plusargs("CANCEL_CHANNELS=%s", list)) begin
      start = 0;
      for (int index = 0; index <= list.len(); index++) begin
        if (index < list.len() && list[index] != ",") continue;
        if (index > start) tags.push_back(list.substr(start, index - 1));
        start = index + 1;
      end
      return;
    end
    case (name)
      "echo_cancel_weak": tags = '{"cancel_weak_1", "cancel_weak_2", "cancel_floor"};
      "echo_cancel_strong": tags = '{"cancel_strong_1", "cancel_strong_2"};
      default: ;
    endcase
  endfunction

  // Check the shift rule on the loaded words. The largest used value must fit,
  // and at one shift lower it must not, unless the shift is already the lowest.
  function automatic void check_shift_rule(bgt_tb_env env, int pair, string unit, int shift, int largest);
    env.check(largest <= CANCEL_USED_LIMIT, $sformatf(
              "pair %0d %s: largest used coefficient %0d is above %0d", pair, unit, largest,
              CANCEL_USED_LIMIT));
    env.check(shift == CANCEL_SHIFT_LOWEST || largest >= CANCEL_USED_HALF, $sformatf(
              "pair %0d %s: shift %0d is not the smallest at which %0d fits", pair, unit, shift,
              largest));
  endfunction

  function automatic int largest_used(bgt_tb_env env, int pair, bit next_unit);
    int largest;
    int used;
    largest = 0;
    if (!next_unit) begin
      for (int tap = 0; tap < EC_TAPS; tap++) begin
        used = int'(round_shift(64'(env.coefs.echo[pair][tap]), CANCEL_DROP));
        if (used < 0) used = -used;
        if (used > largest) largest = used;
      end
      return largest;
    end
    for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
      for (int tap = 0; tap < NEXT_TAPS; tap++) begin
        used = int'(round_shift(64'(env.coefs.next[pair][filter][tap]), CANCEL_DROP));
        if (used < 0) used = -used;
        if (used > largest) largest = used;
      end
    end
    return largest;
  endfunction

  // Reset on a line channel with the FFE at reset, the gain trim and the
  // shifts of its file, the AFE gain held at its code, partner silent, no noise
  task automatic start_cancel(bgt_tb_env env, string tag, bgt_tb_coef_file set, bit frozen);
    int unsigned shift_word;
    env.channel.noise_on = 1'b0;
    env.adc_mode = ADC_CHANNEL;
    env.tx_mode = TX_PAM5;
    env.partner.mode = PARTNER_SILENT;
    env.ctl_phase = int'(PHASE_DATA);
    env.reset_dut(8);
    software_control(env);
    if (frozen) env.write_reg(REG_FREEZE, FREEZE_GLOBAL);
    env.program_design(set);
    env.write_reg(REG_AFE, AFE_GAIN_OVERRIDE | (set.afe_gain << 8) | set.afe_phase);

    // Read the shifts back
    env.read_reg(REG_CANCEL_SHIFT, shift_word);
    env.note($sformatf("%s: CANCEL_SHIFT 0x%08h, echo shifts %0d %0d %0d %0d, NEXT shifts %0d %0d %0d %0d",
                       tag, shift_word, set.echo_shift[0], set.echo_shift[1], set.echo_shift[2],
                       set.echo_shift[3], set.next_shift[0], set.next_shift[1], set.next_shift[2],
                       set.next_shift[3]));
    env.check(shift_word == set.cancel_shift_word(), $sformatf(
              "CANCEL_SHIFT reads 0x%08h after a write of 0x%08h", shift_word, set.cancel_shift_word()));
  endtask

  function automatic real clean_ratio(bgt_tb_env env, int pair);
    return decibel(env.cancel_input[pair]) - decibel(env.cancel_clean[pair]);
  endfunction

  // Ideal coefficients loaded with every unit frozen, residual against the target per draw
  task automatic test_cancel_draws(bgt_tb_env env, string name);
    string tags[$];
    string summary[$];
    int draws;
    int passed;
    real ratio;
    real level;
    cancel_channels(name, tags);
    if (tags.size() == 0) begin
      env.fail($sformatf("no channel for %s", name));
      return;
    end
    draws  = 0;
    passed = 0;
    foreach (tags[index]) begin
      env.open_channel(tags[index], tags[index]);
      start_cancel(env, tags[index], env.coefs, 1'b1);
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        check_shift_rule(env, pair, "echo", env.coefs.echo_shift[pair], largest_used(env, pair, 1'b0));
        check_shift_rule(env, pair, "NEXT", env.coefs.next_shift[pair], largest_used(env, pair, 1'b1));
      end
      env.cycles(SETTLE_CYCLES);
      measure_cancellation(env, tags[index], 1'b1, env.scaled(3000, 50000));

      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        ratio = clean_ratio(env, pair);
        level = $sqrt(env.cancel_input[pair] / real'(env.cancel_count[pair]) / 65536.0);
        draws++;
        if (ratio >= CANCEL_TARGET_DB) passed++;
        summary.push_back($sformatf(
                          "%-16s %4d %11.3f %11s %11s %10.2f %10.2f", tags[index], pair, level,
                          $sformatf("%0d", env.coefs.echo_shift[pair]),
                          $sformatf("%0d", env.coefs.next_shift[pair]), ratio,
                          env.coefs.get_metric("cancel_ratio_no_adc_db", pair)));
      end
    end

    env.note($sformatf("%s: residual echo plus NEXT per draw, ADC quantization excluded (target: at least %0.1f dB)",
                       name, CANCEL_TARGET_DB));
    env.note("channel          pair  rms at FFE  echo shift  NEXT shift  below, dB  model, dB");
    foreach (summary[index]) env.note(summary[index]);
    env.note($sformatf("%0d of %0d draws at least %0.1f dB below the input", passed, draws,
                       CANCEL_TARGET_DB));
  endtask

  // Echo and NEXT adapting from the residual on a line echo, from zero
  // coefficients, with the step shifts lowered by the negative output shifts
  task automatic test_adapt_residual_weak(bgt_tb_env env);
    bgt_tb_coef_file start;
    int echo_lowering;
    int next_lowering;
    int echo_steps[3];
    int next_steps[3];
    int durations[3];
    env.open_channel("cancel_adapt", "cancel_adapt");
    start = env.coefs.copy();
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int tap = 0; tap < EC_TAPS; tap++) start.echo[pair][tap] = 0;
      for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
        for (int tap = 0; tap < NEXT_TAPS; tap++) start.next[pair][filter][tap] = 0;
      end
    end
    start_cancel(env, "cancel_adapt", start, 1'b0);
    env.cycles(SETTLE_CYCLES);
    measure_cancellation(env, "echo and NEXT coefficients zero", 1'b0, env.scaled(500, 2000));

    // Lower each step by the most negative shift of its unit, so that no pair adapts slower than at shift 0
    echo_lowering = 0;
    next_lowering = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (-start.echo_shift[pair] > echo_lowering) echo_lowering = -start.echo_shift[pair];
      if (-start.next_shift[pair] > next_lowering) next_lowering = -start.next_shift[pair];
    end
    if (echo_lowering < 0) echo_lowering = 0;
    if (next_lowering < 0) next_lowering = 0;
    echo_steps = '{7 - echo_lowering, 9 - echo_lowering, 10 - echo_lowering};
    next_steps = '{7 - next_lowering, 9 - next_lowering, 10 - next_lowering};
    durations = '{6000, 8000, 14000};
    env.note($sformatf("echo step shifts lowered by %0d, NEXT step shifts by %0d", echo_lowering,
                       next_lowering));

    // Converge fast, then reduce the step
    for (int stage = 0; stage < 3; stage++) begin
      env.write_reg(REG_ADAPT_STEP, adapt_step_word(echo_steps[stage], next_steps[stage], 0, 0, 0));
      if (stage == 0) env.write_reg(REG_ADAPT_CTRL, ADAPT_ECHO_NEXT_RESIDUAL);
      if (stage < 2) begin
        env.cycles(durations[stage] - 500);
        measure_cancellation(env, $sformatf("echo step shift %0d, NEXT %0d", echo_steps[stage],
                                            next_steps[stage]), 1'b0, 500);
      end else env.cycles(durations[stage]);
    end
    measure_cancellation(env, $sformatf(
                         "converged, echo step shift %0d, NEXT %0d, still adapting", echo_steps[2],
                         next_steps[2]), 1'b1, env.scaled(3000, 50000));
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      env.note($sformatf("pair %0d: %0.2f dB below the input (target: at least %0.1f dB)", pair,
                         clean_ratio(env, pair), CANCEL_TARGET_DB));
  endtask
