// Start-up tests

  localparam longint STARTUP_TARGET_SYMBOLS = 300000;
  localparam longint STARTUP_LIMIT_CYCLES = STARTUP_TARGET_SYMBOLS / 2 + 4096;
  localparam longint SHORT_LIMIT_CYCLES = 80000;
  localparam int SHORT_SCHEDULE_DIVISOR = 2;
  localparam longint PROGRESS_CYCLES = 8192;
  localparam int TRANSITION_CODES = 4;
  localparam int TRANSITION_BEFORE = 1024;
  localparam int TRANSITION_AFTER = 4096;
  localparam longint STATUS_DROP_CYCLES = 8;
  localparam int ALIGN_SEARCH_CYCLES = 1024;
  localparam real FOLLOWER_PPM = 150.0;
  localparam string STARTUP_SNR_METRIC = "snr_lms_db";
  localparam string STARTUP_RUN_VALUES[6] = '{
      "lms_partner_start",
      "lms_ok_cycle",
      "lms_data_start",
      "lms_window_start",
      "lms_run_end",
      "lms_settled"
  };

  localparam int WRAP_WINDOW_CYCLES = 64;
  localparam int WRAP_SETTLE_CYCLES = 6000;
  localparam int WRAP_RUN_CYCLES = 10000;
  localparam int RESET_DATA_CYCLES = 2000;
  localparam int PHASE_IDLE_CYCLES = 512;
  localparam longint PHASE_LEADER_SILENT_CYCLES = 30000;
  localparam int PHASE_TEST_STEP = 16;
  localparam int DRIFT_HOLD_CYCLES = 4000;
  localparam int DRIFT_CYCLES = 80000;
  localparam int LONG_DRIFT_CYCLES = 800000;
  localparam real CYCLES_PER_MS = 62500.0;

  // One wrap of the interpolator and the decisions checked across it
  typedef struct {
    longint cycle;
    bit forward;
    int code_before;
    int code_after;
    longint checks;
    int errors;
  } wrap_record_t;

  // Divide every step duration of the reset schedule
  task automatic shorten_schedule(bgt_tb_env env, int divisor);
    int unsigned duration;
    for (int step = 0; step < SCHED_STEPS; step++) begin
      duration = STEP_CTRL_RESET[step] >> 16;
      if (duration != 0) duration = (duration + divisor - 1) / divisor;
      env.write_reg(REG_STEP_CTRL + 8 * step, (duration << 16) | (STEP_CTRL_RESET[step] & 'hFFFF));
    end
    env.note($sformatf(
             "schedule durations divided by %0d by register; this run does not measure the start-up target",
             divisor
             ));
  endtask

  // Echo and NEXT shifts of the installation, from the coefficient file
  function automatic int unsigned cancel_shift_word(bgt_tb_env env);
    return env.coefs.cancel_shift_word();
  endfunction

  task automatic write_cancel_shift(bgt_tb_env env);
    env.write_reg(REG_CANCEL_SHIFT, cancel_shift_word(env));
  endtask

  // Reset the block on a generated channel, with both ends of the link under
  // PHY control and every coefficient at its reset value
  task automatic startup_setup(bgt_tb_env env, string tag, bit leader, real ppm,
                               bit short_schedule);
    env.open_channel(tag, tag);
    env.adc_mode = ADC_CHANNEL;
    env.loop_timed = 1'b1;
    env.adc.check_commands = 1'b1;
    env.follow_on = 1'b1;
    env.echo_position = design_position(env);
    env.partner.arrival_offset = real'(design_position(env)) / real'(PHASES);
    env.phy.enabled = 1'b0;
    env.phy.dut_leader = leader;
    env.phy.follower_ppm = ppm;
    env.ctl_phase = int'(PHASE_IDLE);
    env.tx_mode = TX_ZERO;
    env.partner.mode = PARTNER_SILENT;
    env.reset_dut(8);
    write_cancel_shift(env);
    if (short_schedule) shorten_schedule(env, SHORT_SCHEDULE_DIVISOR);
    env.note($sformatf(
             "DUT %s, partner clock %s ppm, partner receiver OK %0d cycles after the DUT transmits",
             role_name(
                 leader
             ),
             signed_figure(
                 leader ? 0.0 : ppm
             ),
             env.phy.partner_ok_delay
             ));
    env.phy.start(env.tb_cycle);
  endtask

  function automatic string signed_figure(real value);
    return (value > 0.0) ? $sformatf("+%0.0f", value) : $sformatf("%0.0f", value);
  endfunction

  // Interpolator position that the coefficient file was designed for, reached
  // from position 0 the shorter way
  function automatic int design_position(bgt_tb_env env);
    return (env.coefs.afe_phase <= PHASES / 2) ? env.coefs.afe_phase : env.coefs.afe_phase - PHASES;
  endfunction

  function automatic real mse_db(int unsigned average);
    if (average == 0) return 99.0;
    return decibel(real'(1 << 25) / real'(average));
  endfunction

  // Print the sequencer state and the slicer SNR that the MSE averages give
  task automatic report_progress(bgt_tb_env env, string label);
    int unsigned status;
    int unsigned average;
    string line;
    env.read_reg(REG_STATUS, status);
    line = $sformatf(
        "%s: cycle %0d, phase %0d step %0d status %0d far end %0d, phase command %0d, gain code %0d, SNR from MSE",
        label,
        env.tb_cycle,
        status & 3,
        (status >> 4) & 'hF,
        (status >> 3) & 1,
        (status >> 8) & 1,
        (status >> 16) & 'h7F,
        (status >> 24) & 'h3F
    );
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(REG_MSE + 4 * pair, average);
      line = {line, $sformatf(" %0.1f", mse_db(average))};
    end
    env.note({line, " dB"});
  endtask

  // Run until the DUT is in DATA or the limit is reached
  task automatic wait_for_data(bgt_tb_env env, string label, longint limit_cycles);
    longint start;
    longint next_report;
    start = env.tb_cycle;
    next_report = PROGRESS_CYCLES;
    while (env.phy.data_entry < 0 && env.tb_cycle - start < limit_cycles) begin
      env.cycles(256);
      if (env.tb_cycle - start >= next_report) begin
        report_progress(env, label);
        next_report += PROGRESS_CYCLES;
      end
    end
    if (env.phy.data_entry < 0) begin
      report_progress(env, label);
      env.fail($sformatf("%s: the DUT is not in DATA after %0d cycles", label, limit_cycles));
    end
  endtask

  // First rise of the status at or after a cycle, or -1
  function automatic longint first_ok_after(bgt_tb_env env, longint cycle);
    foreach (env.phy.ok_rises[index])
    if (env.phy.ok_rises[index] >= cycle) return env.phy.ok_rises[index];
    return -1;
  endfunction

  function automatic longint first_drop_after(bgt_tb_env env, longint cycle);
    foreach (env.phy.ok_drops[index])
    if (env.phy.ok_drops[index] >= cycle) return env.phy.ok_drops[index];
    return -1;
  endfunction

  // Check the start-up time of the last start against the target
  function automatic void check_startup_time(bgt_tb_env env, string label, longint ok_cycle);
    longint symbols;
    if (ok_cycle < 0) begin
      env.fail($sformatf("%s: Loc_rcvr_status never went OK", label));
      return;
    end
    symbols = 2 * (ok_cycle - env.phy.training_start());
    env.note($sformatf(
             "%s: Loc_rcvr_status OK %0d symbols after training start (target at most %0d)",
             label,
             symbols,
             STARTUP_TARGET_SYMBOLS
             ));
    env.check(symbols <= STARTUP_TARGET_SYMBOLS, $sformatf(
              "%s: start-up took %0d symbols, target %0d", label, symbols, STARTUP_TARGET_SYMBOLS));
  endfunction

  // Print the decisions checked and the wrong ones per pair
  function automatic void report_decisions(bgt_tb_env env, string label);
    string line;
    line = $sformatf("%s: %0d decisions checked against the partner symbols, %0d wrong, per pair",
                     label, env.align_checks, env.align_errors);
    foreach (env.align_pair_errors[pair]) line = {line, $sformatf(" %0d", env.align_pair_errors[pair])};
    env.note(line);
  endfunction

  // Align the decisions with the partner, then check them for a while
  task automatic check_decisions(bgt_tb_env env, string label, int count);
    env.align_start_search();
    env.cycles(ALIGN_SEARCH_CYCLES);
    env.align_lock(label);
    env.align_checks = 0;
    env.align_errors = 0;
    env.clear_alignment_counts();
    env.align_on = 1'b1;
    env.cycles(count);
    env.align_on = 1'b0;
    report_decisions(env, label);
    env.check(env.align_checks > 0, $sformatf("%s: no decision was checked", label));
    env.check(env.align_errors == 0, $sformatf(
              "%s: decisions differ from the partner symbols", label));
  endtask

  // Decisions of a start that ends in DATA, checked after the test's own checks
  task automatic check_data_decisions(bgt_tb_env env, string label);
    if (env.phy.dut_state != PHASE_DATA) begin
      env.fail($sformatf("%s: the link is not in DATA, so no decision can be checked", label));
      return;
    end
    env.cycles(512);
    check_decisions(env, label, env.scaled(2000, 20000));
  endtask

  function automatic void report_afe(bgt_tb_env env, string label);
    env.note($sformatf(
             "%s: AFE model checked %0d interpolator steps, %0d cycles slewing, wraps %0d forward %0d back, %0d command jumps in reset (largest %0d codes), %0d outside reset",
             label,
             env.adc.steps_checked,
             env.adc.slew_cycles,
             env.adc.wraps_forward,
             env.adc.wraps_backward,
             env.adc.reset_jumps,
             env.adc.largest_reset_jump,
             env.adc.command_jumps
             ));
  endfunction

  // Leader start-up with the partner silent for several times before it transmits
  task automatic test_startup_leader(bgt_tb_env env, string tag);
    longint silent_cycles[$];
    string  label;
    case (tag)
      "0m": silent_cycles = env.long_run ? '{500, 12000, 40000} : '{2000};
      "50m": silent_cycles = env.long_run ? '{500, 12000, 40000} : '{12000};
      default: silent_cycles = env.long_run ? '{500, 12000, 40000} : '{30000};
    endcase

    foreach (silent_cycles[run]) begin
      label = $sformatf("leader %s, partner silent %0d cycles", tag, silent_cycles[run]);
      env.note($sformatf("%s: start", label));
      env.phy.partner_ok_delay = silent_cycles[run];
      if (run == 0) begin
        startup_setup(env, tag, 1'b1, 0.0, 1'b0);
      end else begin
        env.note("link taken back through IDLE for the next start");
        env.phy.go_idle(env.tb_cycle);
      end
      wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
      if (env.phy.data_entry < 0) return;
      check_startup_time(env, label, first_ok_after(env, env.phy.training_entry));
      env.cycles(512);
      check_decisions(env, $sformatf("leader %s in DATA", tag), env.scaled(2000, 20000));
    end
    report_afe(env, $sformatf("leader %s", tag));
  endtask

  // Check the follower's first OK and drop, and return its second OK
  // PHY control enters TRAINING in the cycle in which it sees the first OK,
  // so the second OK is the first one after the drop.
  function automatic longint follower_second_ok(bgt_tb_env env, string label);
    longint first_ok;
    longint drop;
    longint second_ok;
    first_ok  = first_ok_after(env, env.phy.link_start);
    drop      = first_drop_after(env, env.phy.training_entry);
    second_ok = first_ok_after(env, (drop >= 0) ? drop : env.phy.training_entry + 1);
    env.note($sformatf(
             "%s: first OK at cycle %0d, TRAINING at %0d, drop at %0d, second OK at %0d, DATA at %0d",
             label,
             first_ok,
             env.phy.training_entry,
             drop,
             second_ok,
             env.phy.data_entry
             ));
    env.check(first_ok >= 0 && first_ok <= env.phy.training_entry, $sformatf(
              "%s: no OK in SILENT before TRAINING", label));
    env.check(drop >= 0 && drop - env.phy.training_entry <= STATUS_DROP_CYCLES, $sformatf(
              "%s: the status did not drop on entry to TRAINING", label));
    if (second_ok >= 0)
      env.note($sformatf(
               "%s: second OK %0d symbols after the DUT entered TRAINING",
               label,
               2 * (second_ok - env.phy.training_entry)
               ));
    return second_ok;
  endfunction

  // Follower start-up: the status drops on entry to TRAINING and the target
  // is measured at the second OK
  task automatic run_follower_startup(bgt_tb_env env, string tag, real ppm, bit first);
    string  label;
    longint second_ok;
    label = $sformatf("follower %s, partner %s ppm", tag, signed_figure(ppm));
    env.note($sformatf("%s: start", label));
    if (first) begin
      startup_setup(env, tag, 1'b0, ppm, 1'b0);
    end else begin
      env.note("link taken back through IDLE for the next start");
      env.phy.follower_ppm = ppm;
      env.phy.go_idle(env.tb_cycle);
    end
    wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
    if (env.phy.data_entry < 0) return;

    second_ok = follower_second_ok(env, label);
    check_startup_time(env, label, second_ok);
  endtask

  task automatic test_startup_follower(bgt_tb_env env, string tag);
    real ppm;
    ppm = (tag == "50m") ? -FOLLOWER_PPM : FOLLOWER_PPM;
    run_follower_startup(env, tag, ppm, 1'b1);
    if (env.phy.data_entry < 0) return;
    env.cycles(512);
    check_decisions(env, $sformatf("follower %s in DATA", tag), env.scaled(2000, 20000));
    if (env.long_run) begin
      run_follower_startup(env, tag, -ppm, 1'b0);
      if (env.phy.data_entry < 0) return;
      env.cycles(512);
      check_decisions(env, $sformatf("follower %s in DATA", tag), 20000);
    end
    report_afe(env, $sformatf("follower %s", tag));
  endtask

  function automatic longint model_run_value(bgt_tb_coef_file run, string name);
    return longint'(run.get_metric(name, 0));
  endfunction

  // Slicer SNR in steady state after a leader start-up, against the leader run
  // of the LMS model over the same window of DATA
  task automatic test_startup_snr(bgt_tb_env env, string tag);
    bgt_tb_coef_file model_run;
    string model_path;
    longint data_start;
    longint window_offset;
    longint window_cycles;
    bit model_reference;
    string model_state;
    real dut;
    real model;

    // Load the leader run of the model
    model_run  = new();
    model_path = {env.channel_dir, "/coef_", tag, "_leader.txt"};
    if (!model_run.load(model_path)) begin
      env.fail($sformatf("LMS model file %s missing", model_path));
      return;
    end
    foreach (STARTUP_RUN_VALUES[index]) begin
      if (!model_run.has_metric(STARTUP_RUN_VALUES[index], 0)) begin
        env.fail($sformatf("%s holds no %s", model_path, STARTUP_RUN_VALUES[index]));
        return;
      end
    end
    if (model_run_value(model_run, "lms_partner_start") < 0) begin
      env.fail($sformatf("%s is not a leader run of the LMS model", model_path));
      return;
    end
    data_start = model_run_value(model_run, "lms_data_start");
    window_offset = model_run_value(model_run, "lms_window_start") - data_start;
    window_cycles = model_run_value(model_run, "lms_run_end") -
        model_run_value(model_run, "lms_window_start");
    model_reference = data_start >= 0 && model_run_value(model_run, "lms_settled") == 1;
    if (data_start < 0) model_state = "no DATA";
    else if (model_reference) model_state = "settled";
    else model_state = "NOT settled";
    env.note($sformatf(
             "LMS model, leader: partner from cycle %0d, status OK in TRAINING at cycle %0d, DATA from cycle %0d, %s",
             model_run_value(model_run, "lms_partner_start"),
             model_run_value(model_run, "lms_ok_cycle"),
             data_start,
             model_state
             ));

    // Start up with the partner silent for as long as in the model
    env.phy.partner_ok_delay = model_run_value(model_run, "lms_partner_start");
    startup_setup(env, tag, 1'b1, 0.0, 1'b0);
    env.check(
        model_run.afe_phase == env.coefs.afe_phase && model_run.afe_gain == env.coefs.afe_gain,
        "the LMS model's leader run has another AFE setting than the coefficient file");
    wait_for_data(env, $sformatf("SNR %s", tag), STARTUP_LIMIT_CYCLES);
    if (env.phy.data_entry < 0) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++)
      env.note($sformatf(
               "pair %0d: LMS model %0.2f dB, no figure of the block",
               pair,
               model_run.get_metric(STARTUP_SNR_METRIC, pair)
               ));
      return;
    end
    if (data_start < 0) begin
      env.fail("the LMS model's leader run does not reach DATA, so it gives no reference");
      return;
    end

    // Measure over the model's steady-state window, counted from DATA
    env.note($sformatf(
             "the DUT leads and holds the sampling phase of the coefficient file; SNR from %0d to %0d cycles after DATA",
             window_offset,
             window_offset + window_cycles
             ));
    while (env.tb_cycle < env.phy.data_entry + window_offset + RX_LATENCY) env.cycles(1);
    env.clear_monitors();
    env.snr_on = 1'b1;
    env.cycles(int'(window_cycles));
    env.snr_on = 1'b0;
    env.note($sformatf(
             "slicer SNR at %s after start-up over %0d symbols per pair (target: within %0.1f dB of the LMS model)",
             tag,
             env.snr_count[0],
             SNR_TOLERANCE_DB
             ));
    env.note(
        "pair    DUT dB   LMS model dB   model drift dB   drift limit dB   MMSE dB   difference dB");
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      dut   = env.snr_db(pair);
      model = model_run.get_metric(STARTUP_SNR_METRIC, pair);
      env.note($sformatf(
               "%4d %9.2f %14.2f %16.3f %16.3f %9.2f %15.2f",
               pair,
               dut,
               model,
               model_run.get_metric("snr_lms_drift_db", pair),
               model_run.get_metric("snr_lms_drift_limit_db", pair),
               model_run.get_metric("snr_double_db", pair),
               dut - model
               ));
      env.check(dut >= model - SNR_TOLERANCE_DB && dut <= model + SNR_TOLERANCE_DB, $sformatf(
                "pair %0d slicer SNR %0.2f dB is not within %0.1f dB of the LMS model (%0.2f dB)",
                pair,
                dut,
                SNR_TOLERANCE_DB,
                model
                ));
    end
    env.check(model_reference,
              "the LMS model's leader run did not settle, so its SNR is no reference");
    check_data_decisions(env, $sformatf("SNR %s in DATA", tag));
  endtask

  // Clear a slip counter and note the command wraps seen on the port so far
  task automatic clear_slip(bgt_tb_env env, int address, output int port_wraps,
                            output int afe_wraps);
    env.write_reg(address, 0);
    port_wraps = (address == REG_CNT_SLIP_FWD) ? env.adc.port_wraps_forward : env.adc.port_wraps_backward;
    env.cycles(env.adc.command_delay - 1);
    afe_wraps = (address == REG_CNT_SLIP_FWD) ? env.adc.wraps_forward : env.adc.wraps_backward;
  endtask

  task automatic read_slip(bgt_tb_env env, int address, output int unsigned value,
                           output int port_wraps, output int afe_wraps);
    env.read_reg(address, value);
    port_wraps = (address == REG_CNT_SLIP_FWD) ? env.adc.port_wraps_forward : env.adc.port_wraps_backward;
    env.cycles(env.adc.command_delay - 1);
    afe_wraps = (address == REG_CNT_SLIP_FWD) ? env.adc.wraps_forward : env.adc.wraps_backward;
  endtask

  // Name of a start in labels
  function automatic string start_name(string tag, bit full_scale);
    return full_scale ? {tag, " near full scale"} : tag;
  endfunction

  function automatic longint start_limit(bit short_schedule);
    return short_schedule ? SHORT_LIMIT_CYCLES : STARTUP_LIMIT_CYCLES;
  endfunction

  // Set up a start under PHY control, with the echo and NEXT scaled down and
  // the gain loop aiming near full scale where asked (0 m only)
  task automatic start_setup(bgt_tb_env env, string tag, bit leader, real ppm, bit full_scale,
                             bit short_schedule);
    if (full_scale) begin
      if (tag != "0m") env.fail($sformatf("no full-scale start is defined at %s", tag));
      full_scale_setup(env, leader, ppm);
      if (short_schedule) shorten_schedule(env, SHORT_SCHEDULE_DIVISOR);
    end else begin
      startup_setup(env, tag, leader, ppm, short_schedule);
    end
  endtask

  // Registers that a start writes before it leaves IDLE
  task automatic program_start(bgt_tb_env env, bit full_scale, bit short_schedule);
    write_cancel_shift(env);
    if (full_scale) write_full_scale_band(env);
    if (short_schedule) shorten_schedule(env, SHORT_SCHEDULE_DIVISOR);
  endtask

  // Partner phase at the first sample of this cycle, in codes from the phase
  // that the decisions were aligned at, taken the shorter way round
  function automatic real partner_phase_codes(bgt_tb_env env);
    real offset;
    offset = env.partner_time_history[int'((2*env.tb_cycle)&HISTORY_MASK)] - env.align_phase;
    return (offset - $floor(offset + 0.5)) * real'(PHASES);
  endfunction

  // Run at a fixed clock offset
  task automatic run_wraps(bgt_tb_env env, int count, string label, ref wrap_record_t wraps[$]);
    real lag_range[2];
    run_drift(env, count, label, wraps, 0.0, 0.0, lag_range);
  endtask

  // Run with the decisions checked and keep a record of every wrap of the
  // interpolator. The AFE model steps once per cycle, before the samples of
  // the cycle are taken, and both samples take the new position. So the
  // crossing of a multiple of 128 codes always falls between lane 1 of the
  // cycle before and lane 0 of the wrap cycle, and the test records the codes
  // of both cycles to show it. The decisions of the samples around the wrap
  // come out RX_LATENCY cycles later. lag_range returns the lowest and highest
  // partner phase at the samples, in codes from the aligned phase.
  task automatic run_drift(bgt_tb_env env, int count, string label, ref wrap_record_t wraps[$],
                           input real drift_ppm, input real drift_end_ppm, ref real lag_range[2]);
    real lag;
    wrap_record_t open[$];
    wrap_record_t record;
    int forward;
    int backward;
    int code;
    int cycle;
    longint first;
    longint last;
    real drift_start_ppm;
    real offset_ppm;
    cycle = 0;
    drift_start_ppm = env.partner.frequency_offset_ppm;
    lag_range = '{1.0e9, -1.0e9};
    while (cycle < count || open.size() > 0) begin

      // Move the partner's clock by drift_ppm per cycle up to drift_end_ppm
      if (drift_ppm != 0.0) begin
        offset_ppm = drift_start_ppm + drift_ppm * real'(cycle + 1);
        if ((drift_ppm > 0.0 && offset_ppm > drift_end_ppm) || (drift_ppm < 0.0 && offset_ppm < drift_end_ppm))
          offset_ppm = drift_end_ppm;
        env.partner.frequency_offset_ppm = offset_ppm;
      end

      forward  = env.adc.wraps_forward;
      backward = env.adc.wraps_backward;
      code     = env.adc.phase_code();
      env.cycles(1);
      cycle++;
      lag = partner_phase_codes(env);
      if (lag < lag_range[0]) lag_range[0] = lag;
      if (lag > lag_range[1]) lag_range[1] = lag;

      // Open a record in the wrap cycle
      if (env.adc.wraps_forward != forward || env.adc.wraps_backward != backward) begin
        record.cycle = env.tb_cycle;
        record.forward = env.adc.wraps_forward != forward;
        record.code_before = code;
        record.code_after = env.adc.phase_code();
        record.checks = env.align_checks;
        record.errors = env.align_errors;
        open.push_back(record);
      end

      // Close the records whose window of decisions has come out
      while (open.size() > 0 &&
             env.tb_cycle - open[0].cycle >= RX_LATENCY + WRAP_WINDOW_CYCLES) begin
        record = open.pop_front();
        first = record.cycle - 64'(RX_LATENCY);
        last = record.cycle + 64'(WRAP_WINDOW_CYCLES - 1);
        record.checks = env.align_checks - record.checks;
        record.errors = env.align_errors - record.errors;
        env.note($sformatf(
                 "%s: %s wrap in cycle %0d, interpolator code %0d in both samples of the cycle before and %0d in both samples of the wrap cycle, %0d decisions of the samples from cycle %0d to %0d checked, %0d wrong",
                 label,
                 record.forward ? "forward" : "backward",
                 record.cycle,
                 record.code_before,
                 record.code_after,
                 record.checks,
                 first,
                 last,
                 record.errors
                 ));
        env.check(record.code_before == (record.forward ? PHASES - 1 : 0) &&
                  record.code_after == (record.forward ? 0 : PHASES - 1), $sformatf(
                  "%s: the wrap in cycle %0d went from code %0d to %0d",
                  label,
                  record.cycle,
                  record.code_before,
                  record.code_after
                  ));
        env.check(record.checks > 0, $sformatf(
                  "%s: no decision was checked across the wrap in cycle %0d", label, record.cycle));
        env.check(record.errors == 0, $sformatf(
                  "%s: a symbol was lost, repeated or wrong across the wrap in cycle %0d",
                  label,
                  record.cycle
                  ));
        wraps.push_back(record);
      end
    end
  endtask

  // Clear both slip counters and note where the wrap counts stand
  task automatic clear_slips(bgt_tb_env env, output int port_start[2], output int afe_start[2]);
    clear_slip(env, REG_CNT_SLIP_FWD, port_start[0], afe_start[0]);
    clear_slip(env, REG_CNT_SLIP_BACK, port_start[1], afe_start[1]);
  endtask

  // Compare the slip counters with the wraps on the port and of the
  // interpolator since the clear, and add the wraps to the totals
  task automatic check_slips(bgt_tb_env env, string label, int port_start[2], int afe_start[2],
                             int seen[2], ref int totals[2]);
    int port_end[2];
    int afe_end[2];
    int unsigned counter[2];
    int addresses[2];
    string names[2];
    addresses = '{REG_CNT_SLIP_FWD, REG_CNT_SLIP_BACK};
    names = '{"forward", "backward"};
    for (int way = 0; way < 2; way++)
      read_slip(env, addresses[way], counter[way], port_end[way], afe_end[way]);
    for (int way = 0; way < 2; way++) begin
      env.note($sformatf(
               "%s, %s wraps: CNT_SLIP %0d, command on the port %0d, interpolator %0d, recorded by the test %0d",
               label,
               names[way],
               counter[way],
               port_end[way] - port_start[way],
               afe_end[way] - afe_start[way],
               seen[way]
               ));
      env.check(int'(counter[way]) == port_end[way] - port_start[way], $sformatf(
                "%s: CNT_SLIP %s differs from the wraps of the command", label, names[way]));
      env.check(afe_end[way] - afe_start[way] == port_end[way] - port_start[way], $sformatf(
                "%s: the interpolator wrapped %s a different number of times", label, names[way]));
      if (seen[way] >= 0)
        env.check(seen[way] == afe_end[way] - afe_start[way], $sformatf(
                  "%s: the test recorded %0d %s wraps, the interpolator made %0d",
                  label,
                  seen[way],
                  names[way],
                  afe_end[way] - afe_start[way]
                  ));
      totals[way] += port_end[way] - port_start[way];
    end
  endtask

  // Lock the decisions to the partner, clear the slip counters and run at one
  // clock offset. With step_back set the partner's clock then steps to the
  // opposite offset in DATA. Otherwise every wrap is recorded on its own.
  task automatic wrap_segment(bgt_tb_env env, string label, real ppm, int settle, int count,
                              bit step_back, ref int totals[2]);
    int port_start[2];
    int afe_start[2];
    int seen[2];
    wrap_record_t wraps[$];
    env.cycles(settle);
    env.align_start_search();
    env.cycles(ALIGN_SEARCH_CYCLES);
    env.align_lock(label);
    clear_slips(env, port_start, afe_start);
    env.align_checks = 0;
    env.align_errors = 0;
    env.clear_alignment_counts();
    env.align_on = 1'b1;

    env.note($sformatf("partner at %s ppm for %0d cycles", signed_figure(ppm), count));
    if (step_back) begin
      env.cycles(count);
      report_afe(env, $sformatf("after the run at %s ppm", signed_figure(ppm)));
      env.note($sformatf("partner at %s ppm for %0d cycles", signed_figure(-ppm), count));
      env.partner.frequency_offset_ppm = -ppm;
      env.cycles(count);
      seen = '{-1, -1};
    end else begin
      run_wraps(env, count, label, wraps);
      seen = '{0, 0};
      foreach (wraps[index]) seen[wraps[index].forward ? 0 : 1]++;
    end
    env.align_on = 1'b0;

    report_decisions(env, $sformatf("%s, across the wraps", label));
    env.check(env.align_checks > 0, $sformatf("%s: no decision was checked", label));
    env.check(env.align_errors == 0, $sformatf(
              "%s: a symbol was lost, repeated or wrong across the wraps", label));
    check_slips(env, label, port_start, afe_start, seen, totals);
  endtask

  // Phase wraps in both directions with the decisions checked across each
  // one. Without second_start the partner's clock steps to the opposite
  // offset in DATA. With it the link goes back through IDLE and starts again
  // at the opposite offset, and every wrap is recorded.
  task automatic test_phase_wraps(bgt_tb_env env, string tag, real ppm, bit full_scale,
                                  bit short_schedule, bit second_start);
    int totals[2];
    string names[2];
    string label;
    names  = '{"forward", "backward"};
    totals = '{0, 0};
    label  = $sformatf("phase wraps, follower %s", start_name(tag, full_scale));

    start_setup(env, tag, 1'b0, ppm, full_scale, short_schedule);
    wait_for_data(env, label, start_limit(short_schedule));
    if (env.phy.data_entry < 0) return;
    if (second_start) begin
      wrap_segment(env, $sformatf("%s, partner %s ppm", label, signed_figure(ppm)), ppm,
                   WRAP_SETTLE_CYCLES, env.scaled(WRAP_RUN_CYCLES, 100000), 1'b0, totals);
      run_follower_startup(env, tag, -ppm, 1'b0);
      if (env.phy.data_entry < 0) return;
      wrap_segment(env, $sformatf("%s, partner %s ppm", label, signed_figure(-ppm)), -ppm,
                   WRAP_SETTLE_CYCLES, env.scaled(WRAP_RUN_CYCLES, 100000), 1'b0, totals);
      env.note(
          "every wrap was recorded in its own cycle, between lane 1 of the cycle before and lane 0 of the wrap cycle, so every wrap landed on a cycle boundary");
    end else begin
      wrap_segment(env, label, ppm, 2000, env.scaled(14000, 100000), 1'b1, totals);
      env.note(
          "every interpolator position applies to both samples of a cycle, so every wrap lands on a cycle boundary");
    end
    for (int way = 0; way < 2; way++)
      env.check(totals[way] > 0, $sformatf("no %s wrap happened", names[way]));
    report_afe(env, label);
  endtask

  // Follower at 50 m in DATA while the partner's clock drifts from -150 to
  // +150 ppm, with a hold at each end
  task automatic test_clock_drift(bgt_tb_env env);
    int totals[2];
    int port_start[2];
    int afe_start[2];
    int seen[2];
    wrap_record_t wraps[$];
    real lag_range[2];
    real lag_low;
    real lag_high;
    real rate;
    int drift_cycles;
    int count;
    int drops;
    longint data_entry;
    string label;
    label = "clock drift, follower 50m";
    drift_cycles = env.scaled(DRIFT_CYCLES, LONG_DRIFT_CYCLES);
    rate = 2.0 * FOLLOWER_PPM / real'(drift_cycles);
    totals = '{0, 0};

    run_follower_startup(env, "50m", -FOLLOWER_PPM, 1'b1);
    if (env.phy.data_entry < 0) return;
    data_entry = env.phy.data_entry;
    drops = env.phy.drops_in_data;

    // Lock the decisions to the partner
    env.cycles(WRAP_SETTLE_CYCLES);
    env.align_start_search();
    env.cycles(ALIGN_SEARCH_CYCLES);
    env.align_lock(label);
    clear_slips(env, port_start, afe_start);
    env.align_checks = 0;
    env.align_errors = 0;
    env.clear_alignment_counts();
    env.align_on = 1'b1;

    // Hold, drift, hold, from one call site to keep the build short
    lag_low  = 1.0e9;
    lag_high = -1.0e9;
    for (int segment = 0; segment < 3; segment++) begin
      if (segment == 1) begin
        count = drift_cycles;
        env.note($sformatf(
                 "partner clock drifts from %s to %s ppm over %0d cycles, %0.6f ppm per cycle (%0.1f ppm per ms)",
                 signed_figure(-FOLLOWER_PPM), signed_figure(FOLLOWER_PPM), drift_cycles, rate,
                 rate * CYCLES_PER_MS));
      end else begin
        count = DRIFT_HOLD_CYCLES;
        env.note($sformatf("partner at %s ppm for %0d cycles", signed_figure(env.partner.frequency_offset_ppm),
                           count));
      end
      run_drift(env, count, label, wraps, (segment == 1) ? rate : 0.0, FOLLOWER_PPM, lag_range);
      env.note($sformatf("partner phase at the samples: %0.2f to %0.2f codes from the aligned phase",
                         lag_range[0], lag_range[1]));
      if (lag_range[0] < lag_low) lag_low = lag_range[0];
      if (lag_range[1] > lag_high) lag_high = lag_range[1];
    end
    env.align_on = 1'b0;

    // Decisions, status and wraps
    report_decisions(env, label);
    env.note($sformatf("partner phase at the samples over the whole run: %0.2f to %0.2f codes from the aligned phase",
                       lag_low, lag_high));
    env.check(env.align_checks > 0, $sformatf("%s: no decision was checked", label));
    env.check(env.align_errors == 0, $sformatf(
              "%s: a symbol was lost, repeated or wrong during the drift", label));
    env.check(env.phy.drops_in_data == drops && env.phy.data_entry == data_entry,
              $sformatf("%s: the status dropped during the drift", label));
    seen = '{0, 0};
    foreach (wraps[index]) seen[wraps[index].forward ? 0 : 1]++;
    check_slips(env, label, port_start, afe_start, seen, totals);
    env.check(totals[0] > 0 && totals[1] > 0, $sformatf("%s: the phase did not wrap both ways", label));
    report_afe(env, label);
  endtask

  // Start-up at 100 m with the leader's AFE phase, or the partner's phase
  // seen by the follower, at a given code, then the PAM5 SER in DATA against
  // the double-precision model
  task automatic test_phase_startup(bgt_tb_env env, bit leader, int phase);
    bgt_tb_coef_file model_run;
    string model_path;
    string label;
    string role;
    string source;
    real model_errors;
    real model_symbols;
    real model_rate;
    real dut_rate;
    int unsigned afe_word;
    int position;
    int cycles;
    longint ok;

    // Load the model's SER run: at this phase for the leader, at its best phase for the follower
    // Pick the words by if, because a ternary of two literals pads the shorter one
    role = role_name(leader);
    if (leader) source = "AFE";
    else source = "partner";
    label = $sformatf("%s 100m, %s phase %0d", role, source, phase);
    model_run = new();
    model_path = leader ? $sformatf("%s/coef_100m_phase%0d.txt", env.channel_dir, phase)
                        : {env.channel_dir, "/coef_100m_best.txt"};
    if (!model_run.load(model_path) || !model_run.has_metric("ser_errors", 0)) begin
      env.fail($sformatf("model SER file %s missing or without an error count", model_path));
      return;
    end
    model_errors  = 0.0;
    model_symbols = 0.0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      model_errors += model_run.get_metric("ser_errors", pair);
      model_symbols += model_run.get_metric("ser_symbols", pair);
    end
    model_rate = model_errors / model_symbols;
    env.note($sformatf("%s: double-precision model at AFE phase %0d, %0.0f errors in %0.0f decisions (SER %0.3e)",
                       label, model_run.afe_phase, model_errors, model_symbols, model_rate));

    // Start with the phase set while the link is in IDLE
    env.phy.idle_cycles = PHASE_IDLE_CYCLES;
    if (leader) env.phy.partner_ok_delay = PHASE_LEADER_SILENT_CYCLES;
    startup_setup(env, "100m", leader, leader ? 0.0 : FOLLOWER_PPM, 1'b0);
    position = (phase <= PHASES / 2) ? phase : phase - PHASES;
    if (leader) begin
      env.partner.arrival_offset = 0.0;
      env.echo_position = position;
      env.read_reg(REG_AFE, afe_word);
      env.write_reg(REG_AFE, (afe_word & ~(PHASES - 1)) | phase);
      env.note($sformatf("%s: AFE.PHASE %0d, far end and echo sampled at channel phase %0d", label,
                         phase, phase));
    end else begin
      env.partner.arrival_offset = real'(phase) / real'(PHASES);
      env.note($sformatf("%s: the follower starts sampling the far end at channel phase %0d", label, phase));
    end
    env.check(env.phy.dut_state == PHASE_IDLE, $sformatf("%s: the link left IDLE before the phase was set", label));

    wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
    if (env.phy.data_entry < 0) return;
    ok = leader ? first_ok_after(env, env.phy.training_entry) : follower_second_ok(env, label);
    check_startup_time(env, label, ok);

    // Count decision errors in DATA
    cycles = env.scaled(40000, 500000);
    env.cycles(512);
    env.align_start_search();
    env.cycles(ALIGN_SEARCH_CYCLES);
    env.align_lock(label);
    env.note($sformatf("%s: far end sampled at channel phase %0.1f", label,
                       real'(PHASES) * (env.partner_time_history[int'((2*env.tb_cycle)&HISTORY_MASK)] -
                                        $floor(env.partner_time_history[int'((2*env.tb_cycle)&HISTORY_MASK)]))));
    env.align_checks = 0;
    env.align_errors = 0;
    env.clear_alignment_counts();
    env.align_on = 1'b1;
    env.cycles(cycles);
    env.align_on = 1'b0;
    report_decisions(env, label);
    dut_rate = real'(env.align_errors) / real'(env.align_checks);
    env.note($sformatf("%s: DUT %0d errors in %0d decisions (SER %0.3e), model %0.0f in %0.0f (SER %0.3e), target at most %0.1f times the model",
                       label, env.align_errors, env.align_checks, dut_rate, model_errors, model_symbols,
                       model_rate, SER_RATIO_LIMIT));
    env.check(env.align_checks > 0, $sformatf("%s: no decision was checked", label));
    env.check(dut_rate <= SER_RATIO_LIMIT * model_rate, $sformatf(
              "%s: SER %0.3e is more than %0.1f times the model's %0.3e", label, dut_rate,
              SER_RATIO_LIMIT, model_rate));
    env.check(env.phy.dut_state == PHASE_DATA, $sformatf("%s: the link left DATA", label));
    report_afe(env, label);
  endtask

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Command wound up over the cycles, the shorter way round
  function automatic int unwrap_step(int previous_code, int code);
    int step;
    step = (code - previous_code) & (PHASES - 1);
    if (step > PHASES / 2) step -= PHASES;
    return step;
  endfunction

  // The follower's phase command at the change from TRAINING to DATA. With a
  // clock offset the command moves with the partner's clock, so each value is
  // taken against the line through the value at the change that the offset gives.
  task automatic test_data_transition(bgt_tb_env env, string tag, real ppm, bit full_scale,
                                      bit short_schedule);
    real history[$];
    real rate;
    real offset;
    real largest;
    int unwound;
    int previous;
    int drops;
    longint limit;
    longint next_report;
    string label;
    label = $sformatf("data transition, follower %s, partner %s ppm", start_name(tag, full_scale),
                      signed_figure(ppm));
    limit = start_limit(short_schedule);
    rate = 2.0 * real'(PHASES) * ppm * 1.0e-6;
    start_setup(env, tag, 1'b0, ppm, full_scale, short_schedule);

    // Follow the command in every cycle from the entry to TRAINING, because
    // PHY control can enter DATA in the cycle in which the status goes OK
    next_report = PROGRESS_CYCLES;
    while (env.phy.training_entry < 0 && env.tb_cycle - env.phy.link_start < limit) begin
      env.cycles(64);
      if (env.phy.link_start >= 0 && env.tb_cycle - env.phy.link_start >= next_report) begin
        report_progress(env, label);
        next_report += PROGRESS_CYCLES;
      end
    end
    unwound  = 0;
    previous = int'(env.vif.dsp_afe_phase);
    while (env.phy.data_entry < 0 && env.tb_cycle - env.phy.link_start < limit) begin
      env.cycles(1);
      if (env.tb_cycle - env.phy.link_start >= next_report) begin
        report_progress(env, label);
        next_report += PROGRESS_CYCLES;
      end
      unwound += unwrap_step(previous, int'(env.vif.dsp_afe_phase));
      previous = int'(env.vif.dsp_afe_phase);
      history.push_back(real'(unwound) - rate * real'(env.tb_cycle));
      if (history.size() > TRANSITION_BEFORE) void'(history.pop_front());
    end
    if (env.phy.data_entry < 0) begin
      report_progress(env, label);
      env.fail("the DUT did not reach DATA");
      return;
    end
    offset = real'(unwound) - rate * real'(env.tb_cycle);
    drops = env.phy.drops_in_data;
    largest = 0.0;
    foreach (history[index])
    if (magnitude(history[index] - offset) > largest) largest = magnitude(history[index] - offset);
    env.note($sformatf(
             "phase command %0d at the change to DATA, at most %0.1f codes off the partner's clock in the %0d cycles before (%0.4f codes per cycle)",
             previous,
             largest,
             history.size(),
             rate
             ));
    largest = 0.0;
    for (int cycle = 0; cycle < TRANSITION_AFTER; cycle++) begin
      env.cycles(1);
      unwound += unwrap_step(previous, int'(env.vif.dsp_afe_phase));
      previous = int'(env.vif.dsp_afe_phase);
      if (magnitude(real'(unwound) - rate * real'(env.tb_cycle) - offset) > largest)
        largest = magnitude(real'(unwound) - rate * real'(env.tb_cycle) - offset);
    end
    env.note($sformatf(
             "phase command at most %0.1f codes off the partner's clock through its value at the change over %0d cycles in DATA (target at most %0d)",
             largest,
             TRANSITION_AFTER,
             TRANSITION_CODES
             ));
    env.check(largest <= real'(TRANSITION_CODES),
              "the phase command moved too far after the change to DATA");
    env.check(env.phy.drops_in_data == drops, "the status dropped after the change to DATA");
    check_data_decisions(env, $sformatf("%s, in DATA", label));
  endtask

  // Check the held role and retrain after a change of role
  task automatic retrain_with_role(bgt_tb_env env, bit leader, bit same_edge, string label,
                                   longint limit);
    int unsigned status;
    env.note($sformatf(
             "%s: role changes to %s %s",
             label,
             role_name(
                 leader
             ),
             same_edge ? "on the edge that leaves IDLE" : "while in IDLE"
             ));
    env.phy.idle_cycles = 256;
    env.phy.go_idle(env.tb_cycle);
    if (same_edge) begin
      env.phy.request_role(leader);
    end else begin
      env.cycles(128);
      env.phy.dut_leader = leader;
    end
    wait_for_data(env, label, limit);
    if (env.phy.data_entry < 0) return;
    env.read_reg(REG_STATUS, status);
    env.check(((status >> 2) & 1) == int'(leader), $sformatf(
              "%s: STATUS.ROLE is %0d", label, (status >> 2) & 1));
    env.check((status & 3) == int'(PHASE_DATA), $sformatf(
              "%s: STATUS.PHASE is %0d", label, status & 3));
    env.cycles(512);
    check_decisions(env, label, env.scaled(1000, 10000));
  endtask

  task automatic test_role_change(bgt_tb_env env, string tag, real ppm, bit full_scale,
                                  bit short_schedule);
    longint limit;
    string  name;
    limit = start_limit(short_schedule);
    name  = start_name(tag, full_scale);
    env.phy.partner_ok_delay = 2000;
    start_setup(env, tag, 1'b1, ppm, full_scale, short_schedule);
    wait_for_data(env, $sformatf("leader %s", name), limit);
    if (env.phy.data_entry < 0) return;
    check_data_decisions(env, $sformatf("leader %s, first start", name));
    retrain_with_role(env, 1'b0, 1'b1, $sformatf("%s, leader to follower", name), limit);
    if (env.phy.data_entry < 0) return;
    retrain_with_role(env, 1'b1, 1'b1, $sformatf("%s, follower to leader", name), limit);
    if (env.phy.data_entry < 0) return;
    if (env.long_run) begin
      retrain_with_role(env, 1'b0, 1'b0, $sformatf("%s, leader to follower", name), limit);
      if (env.phy.data_entry < 0) return;
      retrain_with_role(env, 1'b1, 1'b0, $sformatf("%s, follower to leader", name), limit);
      if (env.phy.data_entry < 0) return;
    end
    report_afe(env, "role change");
  endtask

  // Reset in mid-traffic on the follower, then a fresh start-up. With
  // first_access set, the first register write after the reset completes in
  // cycle 0.
  task automatic test_follower_reset(bgt_tb_env env, string tag, real ppm, bit full_scale,
                                     bit short_schedule, bit first_access);
    int phase_before;
    int unsigned rdata;
    bit error;
    longint limit;
    limit = start_limit(short_schedule);
    start_setup(env, tag, 1'b0, ppm, full_scale, short_schedule);
    wait_for_data(env, "before reset", limit);
    if (env.phy.data_entry < 0) return;

    // Check the decisions in the cycles before the reset, which draw no stimulus of their own
    check_decisions(env, "before reset", RESET_DATA_CYCLES - ALIGN_SEARCH_CYCLES);
    phase_before = int'(env.vif.dsp_afe_phase);
    env.note($sformatf("reset in DATA with the phase command at %0d", phase_before));

    // Hold IDLE long enough to program the block again
    env.phy.idle_cycles = 1024;
    #3;
    if (first_access) begin
      env.vif.rst_n = 1'b0;
      env.cycles(20);
      env.vif.rst_n = 1'b1;
      env.apb.transfer(1'b1, REG_CANCEL_SHIFT, cancel_shift_word(env), 4'hF, rdata, error);
      env.check(!error, "the first write after reset failed");
      env.note($sformatf(
               "first write after reset completed in DUT cycle %0d after %0d wait cycles",
               env.dut_cycle,
               env.apb.last_waits
               ));
      env.check(env.dut_cycle == 0, "the first write after reset did not complete in cycle 0");
      if (full_scale) write_full_scale_band(env);
      if (short_schedule) shorten_schedule(env, SHORT_SCHEDULE_DIVISOR);
    end else begin
      env.reset_dut(20);
      program_start(env, full_scale, short_schedule);
    end
    env.check(env.phy.dut_state == PHASE_IDLE, "the link did not go back to IDLE on the reset");
    wait_for_data(env, "after reset", limit);
    if (env.phy.data_entry < 0) return;
    env.cycles(512);
    check_decisions(env, "after reset", env.scaled(2000, 20000));
    report_afe(env, "follower reset");
    if (phase_before > 1 && phase_before < PHASES - 1)
      env.check(env.adc.reset_jumps > 0, "the reset did not make the phase command jump");
  endtask

  // Steer the sampling phase by register so that the far end stays at the
  // phase of the coefficient file, one code per write. The error is taken at
  // the commanded position, because the interpolator follows it a few cycles
  // late, and only within one symbol, because whole symbols only move the delay.
  task automatic steer_phase(bgt_tb_env env, int cycles);
    longint start;
    real error_symbols;
    real error_codes;
    int target;
    start  = env.tb_cycle;
    target = env.adc.position;
    while (env.tb_cycle - start < longint'(cycles)) begin
      error_symbols = real'(2 * env.tb_cycle) + real'(env.coefs.afe_phase) / real'(PHASES) -
          env.partner.partner_time(real'(2 * env.tb_cycle) + real'(target) / real'(PHASES));
      error_codes = (error_symbols - $floor(error_symbols + 0.5)) * real'(PHASES);
      if (error_codes > 0.5) target++;
      else if (error_codes < -0.5) target--;
      if (error_codes > 0.5 || error_codes < -0.5)
        env.write_reg(REG_AFE, (env.coefs.afe_gain << 8) | (target & (PHASES - 1)));
      else env.cycles(4);
    end
  endtask

  // Testbench check of the loop-timed AFE: ideal coefficients, the phase
  // steered by register against a partner clock offset in both directions
  task automatic test_afe_loop_model(bgt_tb_env env);
    int run_cycles;
    run_cycles = env.scaled(8000, 60000);
    env.open_channel("0m", "0m");
    env.adc_mode = ADC_CHANNEL;
    env.tx_mode = TX_PAM5;
    env.partner.mode = PARTNER_PAM5;
    env.ctl_phase = int'(PHASE_DATA);
    env.ctl_role = 1'b1;
    env.loop_timed = 1'b1;
    env.echo_position = design_position(env);
    env.reset_dut(8);
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE);
    env.program_design(env.coefs);
    env.cycles(SETTLE_CYCLES);
    env.adc.check_commands = 1'b1;

    env.partner.frequency_offset_ppm = FOLLOWER_PPM;
    steer_phase(env, ALIGN_SEARCH_CYCLES);
    env.align_start_search();
    steer_phase(env, ALIGN_SEARCH_CYCLES);
    env.align_lock("AFE loop model");
    env.adc.clear_checks();
    env.align_checks = 0;
    env.align_errors = 0;
    env.align_on = 1'b1;
    env.note($sformatf("partner at %s ppm for %0d cycles", signed_figure(FOLLOWER_PPM), run_cycles
             ));
    steer_phase(env, run_cycles);
    env.note($sformatf("partner at %s ppm for %0d cycles", signed_figure(-FOLLOWER_PPM), run_cycles
             ));
    env.partner.frequency_offset_ppm = -FOLLOWER_PPM;
    steer_phase(env, 2 * run_cycles);
    env.align_on = 1'b0;

    env.note($sformatf(
             "%0d decisions checked against the partner symbols, %0d wrong",
             env.align_checks,
             env.align_errors
             ));
    report_afe(env, "AFE loop model");
    env.check(env.align_errors == 0, "decisions differ from the partner symbols across the wraps");
    env.check(env.align_checks > 0, "no decision was checked");
    env.check(env.adc.wraps_forward > 0 && env.adc.wraps_backward > 0,
              "the interpolator did not wrap both ways");
    env.check(
        env.adc.wraps_forward == env.adc.port_wraps_forward &&
              env.adc.wraps_backward == env.adc.port_wraps_backward,
        "the interpolator and the command wrapped a different number of times");
  endtask

  // Reported start-ups on the symbol-spaced line channels
  localparam longint REPORT_LEADER_SILENT_CYCLES = 2000;
  localparam longint REPORT_PARTNER_START_CYCLES = 14000;
  localparam longint REPORT_PARTNER_OK_CYCLES = 4000;

  typedef struct {
    string tag;
    int afe_delay;
    int starts;
    bit first_leader;
    real first_ppm;
    bit second_leader;
    real second_ppm;
  } reported_setting_t;

  // Role, clock offset and AFE delay of each reported case. The length,
  // level, arrival phases and echo are in its channel file (dv/Makefile).
  function automatic bit reported_setting(string name, output reported_setting_t setting);
    setting.starts = 1;
    setting.afe_delay = AFE_COMMAND_DELAY;
    setting.first_leader = 1'b0;
    setting.first_ppm = FOLLOWER_PPM;
    setting.second_leader = 1'b0;
    setting.second_ppm = FOLLOWER_PPM;
    case (name)
      "closed_eye_sign_50m": begin
        setting.tag = "line_sign_50m";
        setting.afe_delay = 4;
      end
      "closed_eye_sign_50m_minus": begin
        setting.tag = "line_sign_50m_minus";
        setting.afe_delay = 4;
        setting.first_ppm = -FOLLOWER_PPM;
      end
      "closed_eye_leader_50m": begin
        setting.tag = "line_leader_50m";
        setting.first_leader = 1'b1;
      end
      "closed_eye_leader_50m_afe2": begin
        setting.tag = "line_leader_50m_afe2";
        setting.afe_delay = 2;
        setting.first_leader = 1'b1;
      end
      "closed_eye_restart_0m": begin
        setting.tag = "line_restart_0m";
        setting.starts = 2;
        setting.first_leader = 1'b1;
        setting.second_ppm = -FOLLOWER_PPM;
      end
      "closed_eye_restart_0m_leader": begin
        setting.tag = "line_restart_0m_leader";
        setting.starts = 2;
        setting.second_leader = 1'b1;
      end
      "closed_eye_follower_50m": begin
        setting.tag = "line_follower_50m";
        setting.afe_delay = 2;
      end
      "windup_full_scale": setting.tag = "line_windup_0m";
      "sparse_rail_full_scale": setting.tag = "line_sparse_rail_0m";
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Where each pair samples its pulse now, from the arrival phase in the
  // channel file and the partner's phase at this cycle's first sample
  function automatic void report_sampling(bgt_tb_env env, string label);
    real phase;
    real position;
    real first;
    real second;
    string line;
    phase = env.partner_time_history[int'((2*env.tb_cycle)&HISTORY_MASK)];
    phase = phase - $floor(phase);
    line = $sformatf("%s: interpolator code %0d, pairs sample their pulse at", label, env.adc.phase_code());
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      position = phase + env.channel.arrival_ui[pair];
      position = position - $floor(position);
      env.channel.pulse_samples(pair, phase, first, second);
      line = {line, $sformatf(" %0d: +%0.2f UI (%0.3f/%0.3f)", pair, position, first, second)};
    end
    env.note(line);
  endfunction

  // Loop, gain and overload figures of a start
  task automatic report_start_figures(bgt_tb_env env, string label);
    int unsigned value;
    int unsigned slips[2];
    string line;
    env.read_reg(ADDR_TIMING_FREQ, value);
    env.read_reg(ADDR_CNT_SLIP_FWD, slips[0]);
    env.read_reg(ADDR_CNT_SLIP_BACK, slips[1]);
    line = $sformatf(
        "%s: I %0d (%0.4f code per cycle, the partner needs %0.4f), slips since reset %0d forward %0d back",
        label, int'(value), real'(int'(value)) / 16777216.0,
        2.0 * real'(PHASES) * env.partner.frequency_offset_ppm * 1.0e-6, slips[0], slips[1]);
    env.read_reg(ADDR_CNT_FREQ_CLAMP, value);
    line = {line, $sformatf(", %0d frequency clamps", value)};
    env.read_reg(ADDR_CNT_MAXWAIT, value);
    line = {line, $sformatf(", %0d maxwait expiries", value)};
    env.read_reg(REG_CNT_RAIL_STEP, value);
    line = {line, $sformatf(", %0d rail steps, CNT_OVERLOAD", value)};
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(REG_CNT_OVERLOAD + 4 * pair, value);
      line = {line, $sformatf(" %0d", value)};
    end
    env.note({line, $sformatf(", %0d ADC samples on a rail", env.adc.clip_count)});
  endtask

  // Status rises of this start, in symbols from training start
  function automatic void report_ok_rises(bgt_tb_env env, string label);
    string line;
    line = $sformatf("%s: status OK at", label);
    foreach (env.phy.ok_rises[index])
    if (env.phy.ok_rises[index] >= env.phy.link_start)
      line = {line, $sformatf(" %0d", 2 * (env.phy.ok_rises[index] - env.phy.training_start()))};
    env.note({line, " symbols from training start (none if empty)"});
  endfunction

  // Verdict on every pair's latest decisions, for the printout only
  function automatic void report_follow(bgt_tb_env env, string label);
    int delay;
    real phase;
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      if (env.follow_count[pair] >= FOLLOW_WINDOW) void'(env.follow_verdict(pair, label, delay, phase));
  endfunction

  // One start of a reported case. A leader stays SILENT first and its
  // partner starts 14,000 cycles after its TRAINING. A leader that starts
  // after a follower gets the partner's clock moved onto its own, so that it
  // samples each pair at the arrival phase of the channel file.
  task automatic run_reported_start(bgt_tb_env env, string tag, bit first, bit leader, real ppm);
    string label;
    longint ok;
    label = $sformatf("%s %s, partner %s ppm", role_name(leader), tag, signed_figure(leader ? 0.0 : ppm));
    env.note($sformatf("%s: start", label));
    env.phy.leader_silent_cycles = REPORT_LEADER_SILENT_CYCLES;
    env.phy.partner_ok_delay = leader ? REPORT_PARTNER_START_CYCLES : REPORT_PARTNER_OK_CYCLES;
    if (first) begin
      startup_setup(env, tag, leader, ppm, 1'b0);
      env.note($sformatf("%0.1f ADC LSB per level at gain code 32, AFE delay %0d cycles, %0.2f LSB noise at the ADC",
                         env.channel.level_lsb, env.adc.command_delay, env.channel.adc_noise_rms));
    end else begin
      env.note("link taken back through IDLE for the next start");
      env.phy.follower_ppm = ppm;
      env.phy.align_leader_clock = 1'b1;
      env.phy.request_role(leader);
      env.phy.go_idle(env.tb_cycle);
    end
    while (env.phy.dut_state == PHASE_IDLE) env.cycles(1);
    report_sampling(env, $sformatf("%s, leaving IDLE", label));

    wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
    report_sampling(env, $sformatf("%s, end of the start-up", label));
    report_start_figures(env, label);
    report_ok_rises(env, label);
    if (env.phy.data_entry < 0) begin
      report_follow(env, $sformatf("%s, end of the start-up", label));
      return;
    end
    ok = leader ? first_ok_after(env, env.phy.training_entry) : follower_second_ok(env, label);
    check_startup_time(env, label, ok);
    check_data_decisions(env, $sformatf("%s in DATA", label));
    report_progress(env, $sformatf("%s in DATA", label));
    report_follow(env, $sformatf("%s in DATA", label));
  endtask

  task automatic test_reported_start(bgt_tb_env env, string name);
    reported_setting_t setting;
    void'(reported_setting(name, setting));
    env.adc.set_command_delay(setting.afe_delay);
    env.watchdog_cycles = 200000 * setting.starts;
    run_reported_start(env, setting.tag, 1'b1, setting.first_leader, setting.first_ppm);
    if (setting.starts > 1 && env.phy.data_entry >= 0)
      run_reported_start(env, setting.tag, 1'b0, setting.second_leader, setting.second_ppm);
    report_afe(env, name);
  endtask
