// Adaptation and symbol error rate targets

  localparam real SER_RATIO_LIMIT = 1.5;
  localparam real SER_LOW = 1.0e-4;
  localparam real SER_HIGH = 1.0e-3;
  localparam int STEP_WRITE_LEAD = 4;

  function automatic bit has_run_value(bgt_tb_env env, string name, int index);
    return env.coefs.metric.exists($sformatf("m_%s %0d", name, index));
  endfunction

  function automatic longint run_value(bgt_tb_env env, string name, int index);
    return longint'(env.coefs.get_metric(name, index));
  endfunction

  function automatic tx_mode_e model_tx_mode(longint code);
    case (code)
      1: return TX_PAM5;
      2: return TX_TRAINING;
      default: return TX_ZERO;
    endcase
  endfunction

  function automatic partner_mode_e model_partner_mode(longint code);
    case (code)
      1: return PARTNER_PAM5;
      2: return PARTNER_TRAINING;
      default: return PARTNER_SILENT;
    endcase
  endfunction

  // Wait until the given DUT cycle is in progress
  task automatic wait_until(bgt_tb_env env, longint cycle);
    while (env.dut_cycle < cycle) env.cycles(1);
  endtask

  // Replay the start-up of the LMS model: phase, symbol sources and adaptation steps
  task automatic replay_startup(bgt_tb_env env, longint origin);
    longint count;
    longint cycle;
    int unsigned ctrl;
    int unsigned steps;
    int unsigned last_ctrl;
    int unsigned last_steps;
    count = run_value(env, "lms_events", 0);
    last_ctrl = 0;
    last_steps = 0;
    for (int event_index = 0; event_index < int'(count); event_index++) begin
      cycle = origin + run_value(env, "lms_event_cycle", event_index);
      ctrl  = int'(run_value(env, "lms_event_ctrl", event_index));
      steps = int'(run_value(env, "lms_event_step", event_index));

      // Change the line at its cycle, and the steps so that the writes end before theirs
      if (ctrl != last_ctrl || steps != last_steps) wait_until(env, cycle - STEP_WRITE_LEAD);
      else wait_until(env, cycle);
      env.ctl_phase = int'(run_value(env, "lms_event_phase", event_index));
      env.tx_mode = model_tx_mode(run_value(env, "lms_event_tx", event_index));
      env.partner.mode = model_partner_mode(run_value(env, "lms_event_partner", event_index));
      if (steps != last_steps) env.write_reg(REG_ADAPT_STEP, steps);
      if (ctrl != last_ctrl) env.write_reg(REG_ADAPT_CTRL, ctrl);
      if (ctrl != last_ctrl || steps != last_steps)
        env.note($sformatf(
                 "model cycle %0d: phase %0d, ADAPT_CTRL 0x%08h, ADAPT_STEP 0x%07h",
                 cycle - origin,
                 env.ctl_phase,
                 ctrl,
                 steps
                 ));
      last_ctrl  = ctrl;
      last_steps = steps;
    end
  endtask

  // Start-up from reset through the schedule of the LMS model, SNR against its steady state
  task automatic test_adapt_lms(bgt_tb_env env, string tag);
    longint origin;
    longint window_start;
    longint run_end;
    real dut;
    real model;
    real mmse;
    real snr[NUM_PAIRS];
    env.open_channel(tag, tag);
    if (!has_run_value(env, "lms_events", 0) || !has_run_value(env, "lms_gain_init", 0)) begin
      env.fail($sformatf("coefficient file %s holds no LMS run of the model", tag));
      return;
    end
    env.note($sformatf(
             "LMS model: status OK in TRAINING at cycle %0d, steady state from cycle %0d to %0d",
             run_value(env, "lms_ok_cycle", 0),
             run_value(env, "lms_window_start", 0),
             run_value(env, "lms_run_end", 0)
             ));
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      env.note($sformatf(
               "LMS model pair %0d: drift between the last two eighths %0.3f dB, limit %0.3f dB",
               pair,
               env.coefs.get_metric("snr_lms_drift_db", pair),
               env.coefs.get_metric("snr_lms_drift_limit_db", pair)
               ));
    env.check(run_value(env, "lms_settled", 0) == 1,
              "the LMS model did not settle, so its SNR is no reference");

    // Reset coefficients, the model's AFE setting and canceller shifts, line quiet
    env.adc_mode = ADC_CHANNEL;
    env.tx_mode = TX_ZERO;
    env.partner.mode = PARTNER_SILENT;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(8);
    env.write_reg(REG_AFE, (env.coefs.afe_gain << 8) | env.coefs.afe_phase);
    env.write_reg(REG_CANCEL_SHIFT, env.coefs.cancel_shift_word());

    // Load the model's initial gain trim, which stands in for the gain loop
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      env.load_coef(4, pair, 0, 0, int'(run_value(env, "lms_gain_init", 0)));
    env.cycles(HISTORY);
    origin = env.dut_cycle + STEP_WRITE_LEAD + 1;
    env.note($sformatf("schedule replay starts in DUT cycle %0d", origin));

    // Start-up, then the steady-state window
    window_start = origin + run_value(env, "lms_window_start", 0);
    run_end = origin + run_value(env, "lms_run_end", 0);
    replay_startup(env, origin);
    wait_until(env, window_start + RX_LATENCY);
    measure_snr(env, int'(run_end - window_start - RX_LATENCY), snr);

    env.note($sformatf(
             "steady-state slicer SNR at %s against the LMS model (target: within %0.1f dB)", tag,
             SNR_TOLERANCE_DB));
    env.note("pair    DUT dB   LMS model dB   MMSE dB   difference dB");
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      dut = snr[pair];
      model = env.coefs.get_metric("snr_lms_db", pair);
      mmse = env.coefs.get_metric("snr_double_db", pair);
      env.note($sformatf("%4d %9.2f %14.2f %9.2f %15.2f", pair, dut, model, mmse, dut - model));
      env.check(dut >= model - SNR_TOLERANCE_DB && dut <= model + SNR_TOLERANCE_DB, $sformatf(
                "pair %0d steady-state SNR %0.2f dB is not within %0.1f dB of the model (%0.2f dB)",
                pair,
                dut,
                SNR_TOLERANCE_DB,
                model
                ));
    end
  endtask

  // PAM5 symbol errors with the ideal coefficients loaded, against the double-precision count
  task automatic test_ser(bgt_tb_env env, string tag);
    real model_errors;
    real model_symbols;
    real model_rate;
    real dut_rate;
    int cycles;
    start_link(env, tag, tag, PARTNER_PAM5);
    if (!has_run_value(env, "ser_errors", 0)) begin
      env.fail($sformatf("coefficient file %s holds no error count of the model", tag));
      return;
    end
    model_errors  = 0.0;
    model_symbols = 0.0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      model_errors += env.coefs.get_metric("ser_errors", pair);
      model_symbols += env.coefs.get_metric("ser_symbols", pair);
    end
    model_rate = model_errors / model_symbols;

    // Count decisions against the partner symbols
    cycles = env.scaled(40000, 500000);
    env.note($sformatf(
             "counting decision errors over %0d symbols per pair%s",
             2 * cycles,
             env.long_run ? "" : " (short run, the full count runs with make -C dv long)"
             ));
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(cycles);
    env.align_on = 1'b0;
    dut_rate = real'(env.align_errors) / real'(env.align_checks);

    env.note($sformatf("DUT: %0d errors in %0d decisions, SER %0.3e", env.align_errors,
                       env.align_checks, dut_rate));
    env.note($sformatf("double-precision model: %0.0f errors in %0.0f decisions, SER %0.3e",
                       model_errors, model_symbols, model_rate));
    env.note($sformatf("ratio %0.2f (target: at most %0.1f)", dut_rate / model_rate,
                       SER_RATIO_LIMIT));
    env.check(model_rate >= SER_LOW && model_rate <= SER_HIGH, $sformatf(
              "the model SER %0.3e is outside %0.0e to %0.0e, so the noise setting is wrong",
              model_rate,
              SER_LOW,
              SER_HIGH
              ));
    env.check(env.align_checks > 0, "no decision was checked against the partner");
    env.check(dut_rate <= SER_RATIO_LIMIT * model_rate, $sformatf(
              "SER %0.3e is more than %0.1f times the model's %0.3e",
              dut_rate,
              SER_RATIO_LIMIT,
              model_rate
              ));
  endtask
