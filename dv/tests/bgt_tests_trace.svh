// Start-up traces

  function automatic real power_db(real value);
    if (value <= 0.0) return -99.0;
    return decibel(value);
  endfunction

  // Print the reference model's state every interval cycles
  // The state is read from the model, not over APB, because every APB transfer draws from the
  // shared random source and would change the stimulus of the traced run. The failing count is
  // taken against MSE_FAIL for training.
  task automatic model_trace(bgt_tb_env env, int interval);
    bgt_model_pkg::bgt_ref_model model;
    int mode_count[4];
    longint detector_sum;
    longint tap_sum[NUM_PAIRS];
    int failing_count[NUM_PAIRS];
    int samples;
    string line;
    forever begin
      foreach (mode_count[index]) mode_count[index] = 0;
      foreach (tap_sum[pair]) tap_sum[pair] = 0;
      foreach (failing_count[pair]) failing_count[pair] = 0;
      detector_sum = 0;
      samples = 0;
      repeat (interval) begin
        env.cycles(1);
        model = env.scoreboard.reference;
        if (model == null) continue;
        mode_count[model.seq.timing_mode & 3]++;
        detector_sum += model.timing.detector;
        foreach (tap_sum[pair]) tap_sum[pair] += model.timing.tap_term[pair];
        foreach (failing_count[pair])
          if (model.seq.average_mse[pair] > longint'(model.regs.word(ADDR_MSE_FAIL_TRAINING)))
            failing_count[pair]++;
        samples++;
      end
      model = env.scoreboard.reference;
      if (model == null || samples == 0) continue;
      line = $sformatf("M %0d ph%0d st%0d ok%0d modes h%0d a%0d t%0d c%0d I=%0.5f PHI=%0.2f cmd%0d g%0d D=%0.1f |",
                       env.tb_cycle, model.phase_held, model.seq.step_index, model.seq.status,
                       mode_count[0], mode_count[1], mode_count[2], mode_count[3],
                       real'(model.timing.freq) / 16777216.0, real'(model.timing.phase_acc) / 65536.0,
                       model.timing.command, model.agc.code, real'(detector_sum) / real'(samples));
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0.1f", real'(tap_sum[pair]) / real'(samples))};
      line = {line, " | mse"};
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0.1f", mse_db(int'(model.seq.average_mse[pair])))};
      line = {line, " fail"};
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0d", failing_count[pair])};
      line = {line, " | res"};
      foreach (tap_sum[pair])
        line = {line, $sformatf(" %0.1f", power_db(real'(model.seq.average_residual[pair]) / 16777216.0))};
      line = {line, " | g"};
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0.3f", real'(model.gain_coef[pair]) / 65536.0)};
      line = {line, " | c3,c5,d1,d2"};
      foreach (tap_sum[pair])
        line = {line, $sformatf(" %0.3f,%0.3f,%0.3f,%0.3f", real'(model.ffe_coef[pair][3]) / 262144.0,
                                real'(model.ffe_coef[pair][5]) / 262144.0,
                                real'(model.dfe_coef[pair][0]) / 131072.0,
                                real'(model.dfe_coef[pair][1]) / 131072.0)};
      line = {line, " | e0 e1"};
      foreach (tap_sum[pair])
        line = {line, $sformatf(" %0d,%0d", model.echo_coef[pair][0] >>> 10, model.echo_coef[pair][1] >>> 10)};
      line = {line, " | sat/cl"};
      foreach (tap_sum[pair])
        line = {line, $sformatf(" %0d/%0d/%0d", model.event_total(bgt_model_pkg::COUNT_FFE_SAT, pair),
                                model.event_total(bgt_model_pkg::COUNT_SUM_SAT, pair), model.event_total(bgt_model_pkg::COUNT_CLAMP, pair))};
      line = {line, $sformatf(" | slip %0d/%0d lim %0d fcl %0d", model.event_total(bgt_model_pkg::COUNT_SLIP_FWD, 0),
                              model.event_total(bgt_model_pkg::COUNT_SLIP_BACK, 0), model.event_total(bgt_model_pkg::COUNT_TIMING_LIMIT, 0),
                              model.event_total(bgt_model_pkg::COUNT_FREQ_CLAMP, 0))};
      env.note(line);
    end
  endtask

  // Write registers from a side thread at cycle SIDE_AT
  // The writes use a private random source, so the test draws the same stimulus as without them.
  // SIDE_AT must fall where the test itself makes no APB transfer.
  task automatic side_writes(bgt_tb_env env);
    string spec;
    string item;
    int unsigned address;
    int unsigned data;
    int start;
    int at_cycle;
    bgt_tb_rng shared;
    bgt_tb_rng private_rng;
    if (!$value$plusargs("SIDE_REGS=%s", spec)) return;
    if (!$value$plusargs("SIDE_AT=%d", at_cycle)) at_cycle = 40;
    while (env.tb_cycle < at_cycle) env.cycles(1);
    private_rng = new(12345);
    shared = env.apb.rng;
    env.apb.rng = private_rng;
    start = 0;
    for (int index = 0; index <= spec.len(); index++) begin
      if (index == spec.len() || spec[index] == ",") begin
        item = spec.substr(start, index - 1);
        if ($sscanf(item, "%h:%h", address, data) == 2) begin
          env.write_reg(address, data);
          env.note($sformatf("side write 0x%03h <= 0x%08h at cycle %0d", address, data, env.tb_cycle));
        end else begin
          env.fail($sformatf("SIDE_REGS entry '%s' is not ADDRESS:DATA in hex", item));
        end
        start = index + 1;
      end
    end
    env.apb.rng = shared;
  endtask

  // Print the partner's clock, the loop and the decisions every interval cycles while they are checked
  // The line holds the partner phase at the samples as the testbench sets it, so the loop's lag is
  // seen without the design. The decision figures are per pair: wrong decisions, and the RMS and
  // largest distance of the soft symbol from the level that the partner sent, in 1/256 level.
  task automatic clock_trace(bgt_tb_env env, int interval);
    bgt_model_pkg::bgt_ref_model model;
    longint detector_sum;
    longint tap_sum[NUM_PAIRS];
    int samples;
    int errors_before[NUM_PAIRS];
    real square_before[NUM_PAIRS];
    longint checks_before;
    string line;
    forever begin
      while (!env.align_on) env.cycles(1);
      detector_sum = 0;
      samples = 0;
      foreach (tap_sum[pair]) tap_sum[pair] = 0;
      foreach (errors_before[pair]) begin
        errors_before[pair] = env.align_pair_errors[pair];
        square_before[pair] = env.align_pair_square[pair];
      end
      env.align_pair_worst = '{default: 0};
      checks_before = env.align_checks;
      repeat (interval) begin
        env.cycles(1);
        model = env.scoreboard.reference;
        if (model == null) continue;
        detector_sum += model.timing.detector;
        foreach (tap_sum[pair]) tap_sum[pair] += model.timing.tap_term[pair];
        samples++;
      end
      if (model == null || samples == 0 || !env.align_on) continue;
      line = $sformatf("T %0d ppm %0.2f pos %0d cmd %0d lag %0.2f I %0.5f PHI %0.2f D %0.1f | T",
                       env.tb_cycle, env.partner.frequency_offset_ppm, env.adc.position,
                       int'(env.vif.dsp_afe_phase), partner_phase_codes(env),
                       real'(model.timing.freq) / 16777216.0, real'(model.timing.phase_acc) / 65536.0,
                       real'(detector_sum) / real'(samples));
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0.1f", real'(tap_sum[pair]) / real'(samples))};
      line = {line, " | wrong"};
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0d", env.align_pair_errors[pair] - errors_before[pair])};
      line = {line, " | rms"};
      foreach (tap_sum[pair])
        line = {line, $sformatf(" %0.1f", $sqrt((env.align_pair_square[pair] - square_before[pair]) /
                                               real'(((env.align_checks - checks_before) / NUM_PAIRS) + 1)))};
      line = {line, " | worst"};
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0d", env.align_pair_worst[pair])};
      line = {line, " | mse"};
      foreach (tap_sum[pair]) line = {line, $sformatf(" %0.1f", mse_db(int'(model.seq.average_mse[pair])))};
      line = {line, " | c3,c5,d1"};
      foreach (tap_sum[pair])
        line = {line, $sformatf(" %0.3f,%0.3f,%0.3f", real'(model.ffe_coef[pair][3]) / 262144.0,
                                real'(model.ffe_coef[pair][5]) / 262144.0,
                                real'(model.dfe_coef[pair][0]) / 131072.0)};
      env.note(line);
    end
  endtask
