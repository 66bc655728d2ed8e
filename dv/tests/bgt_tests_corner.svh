// Corner tests of start-up and overload

  localparam int REPLUG_ECHO_DELAY = 3;
  localparam longint REPLUG_DROP_LIMIT = 40000;
  localparam int DATA_SETTLE_CYCLES = 4096;
  localparam int unsigned MSE_FAIL_PAM5_RESET = 32'h0010_3000;
  localparam int CORNER_IDLE_CYCLES = 512;

  localparam real OVERLOAD_PARTNER_SCALE = 32.0;
  localparam int EPISODES = 30;
  localparam int EPISODE_ON_CYCLES = 200;
  localparam int EPISODE_OFF_CYCLES = 400;
  localparam int RAIL_RUN_WINDOWS = 3;
  localparam int RAIL_COUNT_TOP = 255;
  localparam int RUN_TOP = (1 << 16) - 1;
  localparam int AGC_COMP_DELAY = 9;
  localparam int GAIN_COMP_DOWN = 68438;
  localparam int CAPTURE_FIRST = 300;
  localparam int CAPTURE_SPACING = 1500;

  localparam real FULL_SCALE_ECHO_SCALE = 0.25;
  localparam int FULL_SCALE_BAND_LOW = 384;
  localparam int FULL_SCALE_BAND_HIGH = 480;

  // Hold-off, overloaded rule, rail steps and status, predicted from the ADC port
  class overload_monitor;
    bgt_tb_env env;
    int overload_fail;
    int fail_hold;
    int window_bits;
    int rail_limit;

    bit rail_ring[NUM_PAIRS][32];
    bit holdoff[NUM_PAIRS];
    int holdoff_run[NUM_PAIRS];
    int fail_run[NUM_PAIRS];
    longint holdoff_start[NUM_PAIRS];
    int window_rails;
    int rail_windows;

    // Records since the last arm
    bit armed;
    int overload_events[NUM_PAIRS];
    int longest_holdoff[NUM_PAIRS];
    longint holdoff_cycles;
    bit overloaded_seen;
    longint predicted_drop;
    int rail_steps;
    int gain_code;
    longint compensation_cycles[$];
    longint samples;
    longint rail_samples;
    longint status_low_cycles;
    longint first_low;

    function new(bgt_tb_env environment);
      env = environment;
      overload_fail = 256;
      fail_hold = 2048;
      window_bits = 8;
      rail_limit = 16;
      clear_state();
      arm(0);
      armed = 1'b0;
    endfunction

    function void clear_state();
      foreach (rail_ring[pair, index]) rail_ring[pair][index] = 1'b0;
      foreach (holdoff[pair]) begin
        holdoff[pair] = 1'b0;
        holdoff_run[pair] = 0;
        fail_run[pair] = 0;
        holdoff_start[pair] = -1;
      end
      window_rails = 0;
      rail_windows = 0;
    endfunction

    function void arm(int code);
      armed = 1'b1;
      foreach (overload_events[pair]) begin
        overload_events[pair] = 0;
        longest_holdoff[pair] = 0;
      end
      holdoff_cycles = 0;
      overloaded_seen = 1'b0;
      predicted_drop = -1;
      rail_steps = 0;
      gain_code = code;
      compensation_cycles.delete();
      samples = 0;
      rail_samples = 0;
      status_low_cycles = 0;
      first_low = -1;
    endfunction

    task run();
      forever begin
        @(negedge env.vif.clk);
        sample();
      end
    endtask

    function void sample();
      longint cycle;
      int rails;
      int value;
      bit rail;
      bit active;
      bit any_active;
      bit overloaded;
      bit fire;
      cycle = env.current_dut_cycle();
      if (cycle < 0) begin
        clear_state();
        return;
      end

      // Rail samples and hold-off of every pair
      rails = 0;
      any_active = 1'b0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        rail = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          value = int'(env.vif.adc_dsp_sample[pair][lane]);
          if (value == 511 || value == 512) begin
            rail = 1'b1;
            rails++;
          end
        end
        rail_ring[pair][int'(cycle%32)] = rail;
        active = 1'b0;
        for (int back = HOLDOFF_START; back <= HOLDOFF_END; back++)
        if (cycle >= back && rail_ring[pair][int'((cycle-back)%32)]) active = 1'b1;

        // Overloaded rule and the failing run that it alone drives
        overloaded = 1'b0;
        if (active) begin
          if (!holdoff[pair]) begin
            holdoff_start[pair] = cycle;
            if (armed) overload_events[pair]++;
          end
          overloaded = holdoff_run[pair] + 1 >= ((overload_fail > 1) ? overload_fail : 1);
          if (holdoff_run[pair] < RUN_TOP) holdoff_run[pair]++;
          any_active = 1'b1;
          if (armed && int'(cycle - holdoff_start[pair]) + 1 > longest_holdoff[pair])
            longest_holdoff[pair] = int'(cycle - holdoff_start[pair]) + 1;
        end else begin
          holdoff_run[pair] = 0;
        end
        holdoff[pair] = active;
        fire = overloaded && fail_run[pair] + 1 >= ((fail_hold > 1) ? fail_hold : 1);
        if (!overloaded) fail_run[pair] = 0;
        else if (fail_run[pair] < RUN_TOP) fail_run[pair]++;
        if (armed && overloaded) overloaded_seen = 1'b1;
        if (armed && fire && predicted_drop < 0) predicted_drop = cycle;
      end
      if (armed) begin
        samples += NUM_PAIRS * LANES;
        rail_samples += rails;
        if (any_active) holdoff_cycles++;
        if (env.vif.dsp_ctl_loc_rcvr_status !== 1'b1) begin
          status_low_cycles++;
          if (first_low < 0) first_low = cycle;
        end
      end

      // Rail steps of the gain loop, one decision per window
      window_rails = (window_rails + rails > RAIL_COUNT_TOP) ? RAIL_COUNT_TOP : window_rails + rails;
      if ((cycle & ((longint'(1) << window_bits) - 1)) == (longint'(1) << window_bits) - 1) begin
        if (rail_limit != 0 && window_rails >= rail_limit) rail_windows++;
        else rail_windows = 0;
        if (rail_windows >= RAIL_RUN_WINDOWS) begin
          rail_windows = 0;
          if (armed) begin
            rail_steps++;
            if (gain_code > 0) begin
              gain_code--;
              compensation_cycles.push_back(cycle + AGC_COMP_DELAY);
            end
          end
        end
        window_rails = 0;
      end
    endfunction

    function int compensations_between(longint first, longint last);
      int count = 0;
      foreach (compensation_cycles[index])
      if (compensation_cycles[index] > first && compensation_cycles[index] <= last) count++;
      return count;
    endfunction
  endclass

  function automatic real partner_to_local_db(bgt_tb_env env, int pair);
    int position;
    real partner;
    real local_power;
    position = env.coefs.afe_phase & (PHASES - 1);
    partner = 0.0;
    local_power = 0.0;
    for (int tap = 0; tap < env.channel.il_taps; tap++)
    partner += env.channel.il_table[pair][position*env.channel.il_taps+tap] ** 2;
    for (int tap = 0; tap < env.channel.echo_taps; tap++)
    local_power += env.channel.echo_table[pair][position*env.channel.echo_taps+tap] ** 2;
    for (int source = 0; source < NUM_PAIRS; source++) begin
      if (source == pair) continue;
      for (int tap = 0; tap < env.channel.next_taps; tap++)
      local_power += env.channel.next_table[pair][source][position*env.channel.next_taps+tap] ** 2;
    end
    partner *= env.channel.partner_scale ** 2;
    local_power *= env.channel.echo_scale ** 2;
    return decibel(partner / local_power);
  endfunction

  task automatic read_mse_db(bgt_tb_env env, output real values[NUM_PAIRS],
                             output int unsigned largest);
    int unsigned average;
    largest = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(ADDR_MSE + 4 * pair, average);
      values[pair] = mse_db(average);
      if (average > largest) largest = average;
    end
  endtask

  function automatic string db_list(real values[NUM_PAIRS]);
    string line = "";
    foreach (values[pair]) line = {line, $sformatf(" %0.1f", values[pair])};
    return {line, " dB"};
  endfunction

  // Leader in DATA at 0 m; the echo path changes as in a replug and the link trains again
  task automatic test_replug_retrain(bgt_tb_env env);
    string label;
    longint step_cycle;
    longint drop;
    int drops_before;
    int starts_before;
    int unsigned value;
    int unsigned largest;
    real snr_before[NUM_PAIRS];
    real snr_at_drop[NUM_PAIRS];

    label = "leader 0m, first start";
    env.phy.partner_ok_delay = 2000;
    env.phy.idle_cycles = CORNER_IDLE_CYCLES;
    startup_setup(env, "0m", 1'b1, 0.0, 1'b0);
    wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
    if (env.phy.data_entry < 0) return;
    check_startup_time(env, label, first_ok_after(env, env.phy.training_entry));

    // Traffic in DATA with the status OK
    env.write_reg(ADDR_CNT_MAXWAIT, 0);
    env.write_reg(ADDR_CNT_RETRAIN, 0);
    env.write_reg(ADDR_STICKY, 32'hFFFF_FFFF);
    env.cycles(DATA_SETTLE_CYCLES);
    report_progress(env, "in DATA before the replug");
    read_mse_db(env, snr_before, largest);
    env.check(env.phy.dut_state == PHASE_DATA && env.last_status,
              "the DUT is not in DATA with the status OK before the replug");
    if (env.phy.dut_state != PHASE_DATA) return;

    // Replug: the echo and NEXT arrive later by a few symbols
    drops_before = env.phy.drops_in_data;
    starts_before = env.phy.starts;
    env.channel.echo_delay = REPLUG_ECHO_DELAY;
    step_cycle = env.tb_cycle;
    env.note($sformatf("replug at cycle %0d: echo and NEXT %0d symbols later", step_cycle,
                       REPLUG_ECHO_DELAY));
    while (env.phy.drops_in_data == drops_before && env.tb_cycle - step_cycle < REPLUG_DROP_LIMIT)
      env.cycles(1);
    if (env.phy.drops_in_data == drops_before) begin
      report_progress(env, "after the replug");
      env.fail($sformatf("the status did not drop within %0d cycles of the replug",
                         REPLUG_DROP_LIMIT));
      return;
    end
    drop = env.phy.ok_drops[$];

    // The averages hold in IDLE, so they still show the failing pair
    read_mse_db(env, snr_at_drop, largest);
    env.note($sformatf("status dropped %0d cycles after the replug", drop - step_cycle));
    env.note({"SNR from MSE before the replug:", db_list(snr_before)});
    env.note({"SNR from MSE at the drop:      ", db_list(snr_at_drop)});
    env.check(largest > MSE_FAIL_PAM5_RESET, $sformatf(
              "no pair has A_mse above MSE_FAIL at the drop (largest 0x%08h)", largest));
    env.expect_reg(ADDR_CNT_RETRAIN, 1);
    env.read_reg(ADDR_STICKY, value);
    env.check((value & STICKY_RETRAIN) != 0, "STICKY.RETRAIN not set by the drop in DATA");
    env.read_reg(ADDR_CNT_MAXWAIT, value);
    env.note($sformatf("maxwait expiries counted in DATA before the drop: %0d", value));
    env.check(value == 0, "a maxwait expiry was counted in DATA");
    env.check(env.phy.dut_state == PHASE_IDLE, "PHY control did not take the port to IDLE");

    // Second start from IDLE with the new echo
    label = "leader 0m, after the replug";
    wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
    if (env.phy.data_entry < 0) return;
    env.note($sformatf("link restarted %0d times since the replug, training again at cycle %0d",
                       env.phy.starts - starts_before, env.phy.training_entry));
    env.check(env.phy.starts == starts_before + 1, "the port did not go through IDLE exactly once");
    check_startup_time(env, label, first_ok_after(env, env.phy.training_entry));
    env.write_reg(ADDR_CNT_MAXWAIT, 0);
    env.cycles(DATA_SETTLE_CYCLES);
    report_progress(env, "in DATA after the replug");
    env.read_reg(ADDR_CNT_MAXWAIT, value);
    env.note($sformatf("maxwait expiries counted in %0d cycles of DATA after the retrain: %0d",
                       DATA_SETTLE_CYCLES, value));
    env.check(value == 0, "a maxwait expiry was counted in DATA");
    env.check(env.phy.drops_in_data == drops_before + 1, "the status dropped again in DATA");
    env.expect_reg(ADDR_CNT_RETRAIN, 1);
    report_afe(env, "replug");
    check_data_decisions(env, "leader 0m in DATA after the replug");
  endtask

  // Coefficient as held in cycle C1 of its READ
  task automatic capture_coef(bgt_tb_env env, int unit, int pair, int tap, output int value,
                              output longint cycle);
    int unsigned word;
    env.write_reg(REG_COEF_ADDR, coef_address(unit, pair, 0, tap));
    env.write_reg(REG_COEF_CMD, 1);
    cycle = completed_cycle(env) + 1;
    env.read_reg(REG_COEF_RDATA, word);
    value = int'(word);
  endtask

  // Wait for the middle of a gain-loop window, away from any decision and compensation
  task automatic wait_mid_window(bgt_tb_env env, overload_monitor monitor);
    longint position;
    do begin
      env.cycles(1);
      position = env.current_dut_cycle() & ((longint'(1) << monitor.window_bits) - 1);
    end while (position < 40 || position > 120);
  endtask

  task automatic clear_overload_counters(bgt_tb_env env);
    env.write_reg(REG_CNT_RAIL_STEP, 0);
    env.write_reg(REG_CNT_RETRAIN, 0);
    for (int pair = 0; pair < NUM_PAIRS; pair++) env.write_reg(REG_CNT_OVERLOAD + 4 * pair, 0);
    env.write_reg(REG_STICKY, 32'hFFFF_FFFF);
  endtask

  task automatic read_gain_code(bgt_tb_env env, output int code);
    int unsigned status;
    env.read_reg(REG_STATUS, status);
    code = int'(field(status, STATUS_GAIN_CODE_SHIFT, 6));
  endtask

  // Counters against the prediction from the ADC port
  task automatic check_overload_counters(bgt_tb_env env, overload_monitor monitor, string label,
                                         int retrains);
    int unsigned value;
    int code;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(REG_CNT_OVERLOAD + 4 * pair, value);
      env.note($sformatf(
               "%s: pair %0d CNT_OVERLOAD %0d, hold-offs seen at the port %0d, longest %0d cycles",
               label, pair, value, monitor.overload_events[pair], monitor.longest_holdoff[pair]));
      env.check(int'(value) == monitor.overload_events[pair], $sformatf(
                "%s: pair %0d counted %0d overloads, expected %0d", label, pair, value,
                monitor.overload_events[pair]));
    end
    env.read_reg(REG_CNT_RAIL_STEP, value);
    read_gain_code(env, code);
    env.note($sformatf(
             "%s: CNT_RAIL_STEP %0d, expected %0d; gain code %0d, expected %0d", label, value,
             monitor.rail_steps, code, monitor.gain_code));
    env.check(int'(value) == monitor.rail_steps, $sformatf(
              "%s: CNT_RAIL_STEP %0d differs from %0d", label, value, monitor.rail_steps));
    env.check(code == monitor.gain_code, $sformatf(
              "%s: gain code %0d differs from %0d", label, code, monitor.gain_code));
    env.expect_reg(REG_CNT_RETRAIN, retrains);
  endtask

  // Leader in DATA at 0 m; the partner's signal far above full scale, first in episodes
  // shorter than OVERLOAD_FAIL and then without a break
  task automatic test_sustained_overload(bgt_tb_env env);
    overload_monitor monitor;
    int waited;
    int unsigned value;
    int code;
    int first_values[4];
    int second_values[4];
    longint first_cycles[4];
    longint second_cycles[4];
    int units[4] = '{3, 2, 2, 4};
    int taps[4] = '{0, FFE_CURSOR - 1, FFE_CURSOR, 0};
    string names[4] = '{"DFE tap 1", "FFE tap 3", "FFE main tap", "gain trim"};
    int expected_gain;
    int steps;
    longint limit;
    longint overload_start;
    real mse[NUM_PAIRS];
    int unsigned largest;

    monitor = new(env);
    fork
      monitor.run();
    join_none
    env.ctl_role = 1'b1;
    env.open_channel("0m", "0m");
    env.adc_mode = ADC_CHANNEL;
    env.tx_mode = TX_PAM5;
    env.partner.mode = PARTNER_PAM5;
    env.ctl_phase = int'(PHASE_DATA);
    env.reset_dut(8);
    software_control(env);
    env.program_design(env.coefs);
    env.write_reg(REG_ADAPT_CTRL, 0);
    env.write_reg(ADDR_AGC_CTRL, AGC_CTRL_RESET);
    env.note("leader in DATA at 0 m with ideal coefficients, schedule step 15");
    wait_status(env, 1'b1, 40000, "partner at its nominal level", waited);

    // Rule settings as the block holds them
    env.read_reg(ADDR_HOLD_TIMES, value);
    monitor.overload_fail = int'(field(value, 16, 16));
    env.read_reg(ADDR_STATUS_HOLD, value);
    monitor.fail_hold = int'(field(value, 16, 16));
    env.read_reg(ADDR_AGC_CTRL, value);
    monitor.window_bits = (field(value, 0, 4) < 4) ? 4 : int'(field(value, 0, 4));
    monitor.rail_limit = int'(field(value, 8, 8));
    env.note($sformatf(
             "OVERLOAD_FAIL %0d cycles, FAIL_HOLD %0d cycles, gain-loop window %0d cycles, RAIL_LIMIT %0d",
             monitor.overload_fail, monitor.fail_hold, 1 << monitor.window_bits,
             monitor.rail_limit));
    env.cycles(1000);

    // Episodes shorter than OVERLOAD_FAIL: hold-offs but no overloaded pair
    clear_overload_counters(env);
    read_gain_code(env, code);
    monitor.arm(code);
    env.note($sformatf(
             "%0d episodes of %0d cycles with the partner signal at %0.0f times its level, %0d cycles apart",
             EPISODES, EPISODE_ON_CYCLES, OVERLOAD_PARTNER_SCALE, EPISODE_ON_CYCLES + EPISODE_OFF_CYCLES));
    for (int episode = 0; episode < EPISODES; episode++) begin
      env.channel.partner_scale = OVERLOAD_PARTNER_SCALE;
      env.cycles(EPISODE_ON_CYCLES);
      env.channel.partner_scale = 1.0;
      env.cycles(EPISODE_OFF_CYCLES);
      if (episode % 10 == 9) report_progress(env, $sformatf("after episode %0d", episode));
    end
    env.cycles(2 << monitor.window_bits);
    env.note($sformatf("episodes: %0.1f %% of the samples on a rail, a hold-off active in %0d cycles",
                       100.0 * real'(monitor.rail_samples) / real'(monitor.samples),
                       monitor.holdoff_cycles));
    check_overload_counters(env, monitor, "episodes", 0);
    env.check(monitor.rail_steps > 0, "episodes: no rail step was expected; the stimulus is too weak");
    env.check(!monitor.overloaded_seen, "episodes: a hold-off reached OVERLOAD_FAIL cycles");
    env.note($sformatf("episodes: overloaded rule fired %0d, status low in %0d cycles",
                       monitor.overloaded_seen, monitor.status_low_cycles));
    env.check(monitor.status_low_cycles == 0,
              "episodes: the status dropped although no pair was overloaded");
    read_mse_db(env, mse, largest);
    env.note({"episodes: SNR from MSE", db_list(mse)});

    // Overload without a break: the status must drop by the overloaded rule
    clear_overload_counters(env);
    read_gain_code(env, code);
    env.check(env.last_status, "the status is not OK before the sustained overload");
    monitor.arm(code);
    env.channel.partner_scale = OVERLOAD_PARTNER_SCALE;
    overload_start = env.current_dut_cycle();
    env.note($sformatf("sustained overload from cycle %0d, partner signal at %0.0f times its level",
                       overload_start, OVERLOAD_PARTNER_SCALE));

    // Coefficients of pair 0 captured twice inside one hold-off
    while (monitor.holdoff_run[0] < CAPTURE_FIRST &&
           env.current_dut_cycle() - overload_start < 4 * CAPTURE_FIRST)
      env.cycles(16);
    wait_mid_window(env, monitor);
    foreach (units[index])
    capture_coef(env, units[index], 0, taps[index], first_values[index], first_cycles[index]);
    env.cycles(CAPTURE_SPACING);
    wait_mid_window(env, monitor);
    foreach (units[index])
    capture_coef(env, units[index], 0, taps[index], second_values[index], second_cycles[index]);
    env.check(monitor.holdoff[0] && monitor.holdoff_start[0] < first_cycles[0],
              "pair 0 hold-off was not active without a break between the captures");
    steps = monitor.compensations_between(first_cycles[3], second_cycles[3]);
    expected_gain = first_values[3];
    repeat (steps) begin
      expected_gain = int'(round_even(longint'(expected_gain) * GAIN_COMP_DOWN, 16));
      if (expected_gain > GAIN_LIMIT) expected_gain = GAIN_LIMIT;
    end
    foreach (units[index]) begin
      env.note($sformatf("pair 0 %s in the hold-off: %0d in cycle %0d, %0d in cycle %0d", names[index],
                         first_values[index], first_cycles[index], second_values[index],
                         second_cycles[index]));
    end
    for (int index = 0; index < 3; index++)
    env.check(first_values[index] == second_values[index], $sformatf(
              "pair 0 %s changed during the hold-off", names[index]));
    env.note($sformatf("gain trim: %0d rail-step compensations between the captures, expected %0d",
                       steps, expected_gain));
    env.check(second_values[3] == expected_gain, $sformatf(
              "pair 0 gain trim %0d after %0d compensations, expected %0d", second_values[3], steps,
              expected_gain));

    // Drop of the status
    limit = monitor.overload_fail + monitor.fail_hold + 4096;
    while (monitor.first_low < 0 && env.current_dut_cycle() - first_cycles[0] < limit)
      env.cycles(16);
    env.note($sformatf(
             "overloaded rule predicts the drop at the end of cycle %0d; status first low in cycle %0d",
             monitor.predicted_drop, monitor.first_low));
    env.check(monitor.predicted_drop >= 0, "the sustained overload never made a pair overloaded");
    env.check(monitor.first_low >= 0 && monitor.first_low == monitor.predicted_drop + 1,
              "the status did not drop in the cycle that the overloaded rule gives");
    env.cycles(2048);
    env.channel.partner_scale = 1.0;
    env.cycles(2 << monitor.window_bits);
    env.note($sformatf("sustained: %0.1f %% of the samples on a rail, a hold-off active in %0d cycles",
                       100.0 * real'(monitor.rail_samples) / real'(monitor.samples),
                       monitor.holdoff_cycles));
    check_overload_counters(env, monitor, "sustained", 1);
    env.read_reg(REG_STICKY, value);
    env.check((value & STICKY_RETRAIN) != 0, "STICKY.RETRAIN not set");
    env.check((value & STICKY_RAIL_STEP) != 0, "STICKY.RAIL_STEP not set");
    env.check(field(value, STICKY_OVERLOAD_SHIFT, NUM_PAIRS) == (1 << NUM_PAIRS) - 1,
              $sformatf("STICKY 0x%08h: OVERLOAD not set for every pair", value));
    env.note("the bound checkers ran on every cycle with assertions on, among them the rule that no");
    env.note("adaptation is enabled for a pair in its hold-off; a firing assertion stops the run");
  endtask

  task automatic write_full_scale_band(bgt_tb_env env);
    env.write_reg(ADDR_AGC_BAND, (FULL_SCALE_BAND_HIGH << 16) | FULL_SCALE_BAND_LOW);
  endtask

  // Start-up at 0 m with the echo 12 dB down and the gain loop aiming near full scale
  task automatic full_scale_setup(bgt_tb_env env, bit leader, real ppm);
    env.channel.echo_scale = FULL_SCALE_ECHO_SCALE;
    env.phy.idle_cycles = CORNER_IDLE_CYCLES;
    startup_setup(env, "0m", leader, ppm, 1'b0);
    write_full_scale_band(env);
    env.note($sformatf("echo and NEXT scaled by %0.2f; gain-loop band %0d to %0d of 512",
                       FULL_SCALE_ECHO_SCALE, FULL_SCALE_BAND_LOW, FULL_SCALE_BAND_HIGH));
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      env.note($sformatf("pair %0d: partner %0.1f dB above echo plus NEXT at the ADC", pair,
                         partner_to_local_db(env, pair)));
    env.adc.peak = 0;
    env.adc.clip_count = 0;
  endtask

  task automatic report_levels(bgt_tb_env env, string label);
    int unsigned rail_step_count;
    int unsigned overloads;
    int unsigned value;
    overloads = 0;
    env.read_reg(REG_CNT_RAIL_STEP, rail_step_count);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(REG_CNT_OVERLOAD + 4 * pair, value);
      overloads += value;
    end
    env.note($sformatf(
             "%s: ADC peak %0d of 512, %0d samples on a rail, %0d rail steps, %0d overloads",
             label, env.adc.peak, env.adc.clip_count, rail_step_count, overloads));
  endtask

  task automatic test_full_scale_startup(bgt_tb_env env, bit leader);
    string  label;
    longint ok;
    label = $sformatf("%s 0m near full scale", role_name(leader));
    if (leader) env.phy.partner_ok_delay = 2000;
    full_scale_setup(env, leader, leader ? 0.0 : FOLLOWER_PPM);
    wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
    report_levels(env, $sformatf("%s, start-up", label));
    if (env.phy.data_entry < 0) return;

    // The follower's target is measured at its second OK
    if (leader) begin
      ok = first_ok_after(env, env.phy.training_entry);
    end else begin
      ok = follower_second_ok(env, label);
    end
    check_startup_time(env, label, ok);

    // Level in DATA
    env.adc.peak = 0;
    env.adc.clip_count = 0;
    env.cycles(DATA_SETTLE_CYCLES);
    report_progress(env, $sformatf("%s in DATA", label));
    report_levels(env, $sformatf("%s, %0d cycles of DATA", label, DATA_SETTLE_CYCLES));
    env.check(env.adc.peak >= FULL_SCALE_BAND_LOW, $sformatf(
              "the ADC peak in DATA is below %0d, so the ADC is not near full scale",
              FULL_SCALE_BAND_LOW));
    env.check(env.phy.dut_state == PHASE_DATA, "the link left DATA");
    report_afe(env, label);
    check_data_decisions(env, $sformatf("%s in DATA", label));
  endtask

  // Leader start-up at 0 m with the gain trim starting at half of GAIN_INIT's reset value
  task automatic test_startup_half_gain(bgt_tb_env env);
    string label;
    int value;
    int gain;
    label = "leader 0m, half gain trim";
    gain = int'(GAIN_INIT_RESET / 2);
    env.phy.partner_ok_delay = 2000;
    env.phy.idle_cycles = CORNER_IDLE_CYCLES;
    startup_setup(env, "0m", 1'b1, 0.0, 1'b0);

    // IDLE after reset is no restart, so the gain trims are loaded as well
    env.write_reg(ADDR_GAIN_INIT, gain);
    for (int pair = 0; pair < NUM_PAIRS; pair++) env.load_coef(4, pair, 0, 0, gain);
    env.expect_reg(ADDR_GAIN_INIT, gain);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_coef(4, pair, 0, 0, value);
      env.check(value == gain, $sformatf("pair %0d gain trim reads %0d, expected %0d", pair, value,
                                         gain));
    end
    env.check(env.phy.dut_state == PHASE_IDLE, "the link left IDLE before the gain trims were set");
    env.note($sformatf("GAIN_INIT and every gain trim at %0d (%0.2f)", gain, real'(gain) / 65536.0));

    wait_for_data(env, label, STARTUP_LIMIT_CYCLES);
    if (env.phy.data_entry < 0) return;
    check_startup_time(env, label, first_ok_after(env, env.phy.training_entry));
    env.cycles(DATA_SETTLE_CYCLES);
    report_progress(env, $sformatf("%s in DATA", label));
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_coef(4, pair, 0, 0, value);
      env.note($sformatf("pair %0d gain trim in DATA %0.3f", pair, real'(value) / 65536.0));
    end
    env.check(env.phy.dut_state == PHASE_DATA, "the link left DATA");
    report_afe(env, label);
    check_data_decisions(env, $sformatf("%s in DATA", label));
  endtask
