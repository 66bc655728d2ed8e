// Polarity and hold-off pause tests

  localparam int POLARITY_PAIR = 2;
  localparam int POLARITY_OK_LIMIT = 4000;
  localparam int POLARITY_FAIL_LIMIT = 4000;
  localparam int POLARITY_WINDOW_CYCLES = 600;
  localparam int POLARITY_OK_HOLD = 64;
  localparam int unsigned SIGNAL_PAM5_RESET = 32'h0080_0000;
  localparam int PAUSE_OK_HOLD = 1024;
  localparam int PAUSE_RAILS = 4;
  localparam int PAUSE_FIRST_RAIL = 200;
  localparam int PAUSE_RAIL_SPACING = 150;
  localparam int PAUSE_LIMIT = 4000;
  localparam int NEGATED_FAIL_HOLD = 64;
  localparam int NEGATED_LIMIT = 400;
  localparam int unsigned STEP_ADAPT_NOTHING = 32'h0000_2000;

  function automatic bit rail_word(logic [ADC_W-1:0] word);
    return word == 10'h1FF || word == 10'h200;
  endfunction

  // Status rules as the reference model holds them after each of its steps. A look in the
  // second half of cycle q sees the model stepped through q, so its averages and runs are those
  // held in q + 1, and the ports still carry the values of q.
  class polarity_watch;
    bgt_tb_env env;
    int pair;
    bit armed;

    // Good run of the model, the rail samples of every pair and of the watched one, and the
    // status on the port
    longint run_start;
    int run_breaks;
    longint rail_cycles[$];
    int pair_rails;
    longint status_rise;
    longint model_rise;
    bit last_status;

    // Cycles in which every rule but the polarity of the pair would let the status go OK
    int blocked_run;
    int longest_blocked;
    int high_cycles;

    // Negated-pair rule of the model: start of the current negative A_pol run of the pair, and
    // the cycles in which the rule fired with the run start and the averages it left
    longint negative_start;
    longint fire_cycles[$];
    longint fire_starts[$];
    bit fire_restarts_bad;

    function new(bgt_tb_env environment, int watched_pair);
      env = environment;
      pair = watched_pair;
      armed = 1'b0;
      clear();
    endfunction

    function void clear();
      run_start = -1;
      run_breaks = 0;
      rail_cycles.delete();
      pair_rails = 0;
      status_rise = -1;
      model_rise = -1;
      last_status = 1'b0;
      blocked_run = 0;
      longest_blocked = 0;
      high_cycles = 0;
      negative_start = -1;
      fire_cycles.delete();
      fire_starts.delete();
      fire_restarts_bad = 1'b0;
    endfunction

    task run();
      forever begin
        @(negedge env.vif.clk);
        #1ns;
        look();
      end
    endtask

    function bit blocked_by_polarity(bgt_model_pkg::bgt_ref_model model);
      longint mse_ok;
      longint signal_min;
      mse_ok = longint'(model.regs.word(ADDR_MSE_OK_PAM5));
      signal_min = longint'(model.regs.word(ADDR_SIGNAL_PAM5));
      for (int other = 0; other < NUM_PAIRS; other++) begin
        if (model.seq.average_mse[other] >= mse_ok || model.seq.average_signal[other] < signal_min)
          return 1'b0;
        if (other == pair ? model.seq.average_polarity[other] >= 0 :
            model.seq.average_polarity[other] <= 0)
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function void look();
      bgt_model_pkg::bgt_ref_model model;
      longint cycle;
      bit status;
      cycle = env.dut_cycle;
      model = env.scoreboard.reference;
      if (!armed || cycle < 0 || model == null) return;

      // Rail samples on the port, each of which holds off the good run of every counted pair
      for (int other = 0; other < NUM_PAIRS; other++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (!rail_word(env.vif.adc_dsp_sample[other][lane])) continue;
          if (rail_cycles.size() == 0 || rail_cycles[$] != cycle) rail_cycles.push_back(cycle);
          if (other == pair) pair_rails++;
        end
      end

      // Port status and its first rise
      status = env.vif.dsp_ctl_loc_rcvr_status === 1'b1;
      if (status) high_cycles++;
      if (status && !last_status && status_rise < 0) status_rise = cycle;
      last_status = status;
      if (model.seq.status && model_rise < 0) model_rise = cycle + 1;

      // Good run of the model: one good cycle held in q + 1 means that q was the first
      if (run_start < 0 && model.seq.good_run == 1) run_start = cycle;
      else if (run_start >= 0 && status_rise < 0 && model.seq.good_run == 0) run_breaks++;

      // Firings of the negated-pair rule. The event is that of cycle q, the averages those held
      // in q + 1, so the pair must show A_pol 0 and A_mse at its top.
      if (model.seq.negated_event[pair]) begin
        fire_cycles.push_back(cycle);
        fire_starts.push_back(negative_start);
        if (model.seq.average_polarity[pair] != 0 || model.seq.average_mse[pair] != AVERAGE_MAX_VALUE)
          fire_restarts_bad = 1'b1;
      end
      if (model.seq.average_polarity[pair] >= 0) negative_start = -1;
      else if (negative_start < 0) negative_start = cycle + 1;

      // Longest stretch that only the negative A_pol of the pair keeps from OK
      if (blocked_by_polarity(model)) begin
        blocked_run++;
        if (blocked_run > longest_blocked) longest_blocked = blocked_run;
      end else blocked_run = 0;
    endfunction

    // Cycle in which the status goes OK, from the run start and the hold-offs of the rails
    function longint expected_ok(int ok_hold);
      longint cycle;
      int counted;
      bit paused;
      if (run_start < 0) return -1;
      counted = 0;
      for (cycle = run_start; counted < ok_hold; cycle++) begin
        paused = 1'b0;
        foreach (rail_cycles[index]) begin
          if (cycle >= rail_cycles[index] + HOLDOFF_START && cycle <= rail_cycles[index] + HOLDOFF_END)
            paused = 1'b1;
        end
        if (!paused) counted++;
      end
      return cycle;
    endfunction
  endclass

  function automatic int signed_word(int unsigned word);
    return int'(word);
  endfunction

  // POLARITY, MSE and SIGNAL of every pair, with the pair that should be negative
  task automatic read_polarity(bgt_tb_env env, string label, int negative_pair,
                               output bit as_expected);
    int unsigned polarity;
    int unsigned mse;
    int unsigned signal;
    string line;
    as_expected = 1'b1;
    line = "";
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(ADDR_POLARITY + 4 * pair, polarity);
      env.read_reg(ADDR_MSE + 4 * pair, mse);
      env.read_reg(ADDR_SIGNAL + 4 * pair, signal);
      line = {line, $sformatf(" %0d/%0.1f/%0d", signed_word(polarity), mse_db(mse), signal)};
      if ((pair == negative_pair) ? signed_word(polarity) >= 0 : signed_word(polarity) <= 0)
        as_expected = 1'b0;
      if (mse >= MSE_OK_PAM5_RESET || signal < SIGNAL_PAM5_RESET) as_expected = 1'b0;
    end
    env.note($sformatf("%s: POLARITY/MSE dB/SIGNAL of pairs 0 to 3:%s", label, line));
  endtask

  // Echo, NEXT and FFE of one pair negated, the DFE kept, so that the pair decides -a
  task automatic load_negated_pair(bgt_tb_env env, int pair);
    for (int tap = 0; tap < FFE_TAPS; tap++) env.load_coef(2, pair, 0, tap, -env.coefs.ffe[pair][tap]);
    for (int tap = 0; tap < EC_TAPS; tap++) env.load_coef(0, pair, 0, tap, -env.coefs.echo[pair][tap]);
    for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
      for (int tap = 0; tap < NEXT_TAPS; tap++)
        env.load_coef(1, pair, filter, tap, -env.coefs.next[pair][filter][tap]);
    end
  endtask

  // Ideal coefficients with one pair negated: A_pol of that pair goes negative, the pair fails,
  // and the status stays NOT_OK although MSE and SIGNAL of every pair would let it go OK
  task automatic test_polarity_negated(bgt_tb_env env, polarity_watch watch);
    int waited;
    bit as_expected;
    int unsigned value;
    start_link(env, "0m", "0m", PARTNER_PAM5);
    fast_status(env);
    wait_status(env, 1'b1, POLARITY_OK_LIMIT, "ideal coefficients", waited);
    read_polarity(env, "ideal coefficients", -1, as_expected);
    env.check(as_expected, "with the ideal coefficients a pair is not good on POLARITY, MSE or SIGNAL");

    // Only the polarity can fail a pair from here on
    env.write_reg(ADDR_MSE_FAIL_PAM5, AVERAGE_MAX_VALUE);
    env.write_reg(ADDR_CNT_RETRAIN, 0);
    env.note($sformatf("pair %0d: FFE, echo and NEXT negated, DFE kept, MSE_FAIL_PAM5 at its top",
                       POLARITY_PAIR));
    load_negated_pair(env, POLARITY_PAIR);
    wait_status(env, 1'b0, POLARITY_FAIL_LIMIT, "pair negated", waited);
    env.cycles(4);
    env.read_reg(ADDR_CNT_RETRAIN, value);
    env.check(value == 1, $sformatf("CNT_RETRAIN is %0d after the polarity drop in DATA", value));

    // Hold the negated pair for several OK_HOLD spans with every other rule met
    watch.clear();
    watch.armed = 1'b1;
    env.cycles(POLARITY_WINDOW_CYCLES);
    watch.armed = 1'b0;
    read_polarity(env, "pair negated", POLARITY_PAIR, as_expected);
    env.check(as_expected, $sformatf(
              "after the negation only pair %0d should have a negative POLARITY, every MSE and SIGNAL good",
              POLARITY_PAIR));
    env.note($sformatf(
             "%0d cycles watched: %0d in a row held only by the polarity of pair %0d, status high in %0d",
             POLARITY_WINDOW_CYCLES, watch.longest_blocked, POLARITY_PAIR, watch.high_cycles));
    env.check(watch.longest_blocked > POLARITY_OK_HOLD,
              "the other rules did not allow OK for an OK_HOLD span");
    env.check(watch.high_cycles == 0, "the status went OK with a pair of negative A_pol counted");
    env.check(watch.fire_cycles.size() == 0, "the negated-pair rule fired in software mode");
    test_negated_restart(env, watch);
  endtask

  // The schedule in control with nothing adapting: after a RETRAIN the negated pair goes below 0
  // on A_pol again, and FAIL_HOLD cycles later its FFE, DFE and gain trim start again
  task automatic test_negated_restart(bgt_tb_env env, polarity_watch watch);
    longint retrain_cycle;
    longint fired;
    longint started;
    int mismatches;
    int value;
    env.note("schedule in control, step 15 adapting nothing, RETRAIN with every unit frozen");
    env.write_reg(ADDR_STEP_CTRL + 8 * 15, STEP_ADAPT_NOTHING);
    env.write_reg(REG_FREEZE, FREEZE_GLOBAL);
    env.write_reg(REG_ADAPT_CTRL, 0);
    watch.clear();
    watch.armed = 1'b1;
    env.write_reg(ADDR_RETRAIN, 1);
    retrain_cycle = completed_cycle(env);
    env.write_reg(REG_FREEZE, 0);
    while (watch.fire_cycles.size() == 0 && completed_cycle(env) < retrain_cycle + NEGATED_LIMIT)
      env.cycles(1);
    watch.armed = 1'b0;
    if (watch.fire_cycles.size() == 0) begin
      env.fail($sformatf("the negated-pair rule did not fire within %0d cycles of the RETRAIN",
                         NEGATED_LIMIT));
      return;
    end
    fired = watch.fire_cycles[0];
    started = watch.fire_starts[0];
    env.note($sformatf("RETRAIN in cycle %0d, A_pol of pair %0d below 0 from cycle %0d, rule fired in cycle %0d",
                       retrain_cycle, POLARITY_PAIR, started, fired));
    env.check(started >= 0 && fired == started + NEGATED_FAIL_HOLD - 1, $sformatf(
              "the rule fired %0d cycles after A_pol went below 0, expected %0d",
              fired - started + 1, NEGATED_FAIL_HOLD));
    env.check(!watch.fire_restarts_bad, "the rule left A_pol or A_mse of the pair unrestarted");

    // FFE, DFE and gain trim of the pair at their initial values
    mismatches = 0;
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      env.read_coef(2, POLARITY_PAIR, 0, tap, value);
      if (value != reset_word(2, tap)) mismatches++;
    end
    for (int tap = 0; tap < DFE_TAPS; tap++) begin
      env.read_coef(3, POLARITY_PAIR, 0, tap, value);
      if (value != 0) mismatches++;
    end
    env.read_coef(4, POLARITY_PAIR, 0, 0, value);
    if (value != GAIN_RESET_STORED) mismatches++;
    env.note($sformatf("pair %0d after the rule: %0d of %0d coefficients off their expected values",
                       POLARITY_PAIR, mismatches, FFE_TAPS + DFE_TAPS + 1));
    env.check(mismatches == 0, "the FFE, DFE and gain trim of the negated pair did not start again");
  endtask

  // Isolated rail samples on one pair during the OK hold pause the good run instead of restarting it
  task automatic test_holdoff_pause(bgt_tb_env env, polarity_watch watch);
    longint expected;
    longint last_end;
    longint started;
    start_link(env, "0m", "0m", PARTNER_PAM5);
    fast_status(env);
    env.write_reg(ADDR_STATUS_HOLD, (64 << 16) | PAUSE_OK_HOLD);
    env.write_reg(REG_FREEZE, FREEZE_GLOBAL);

    // RETRAIN with every unit frozen restarts the averages and the runs and keeps the coefficients.
    // The watch starts after the restart, so that it sees the good run from 0.
    env.write_reg(ADDR_RETRAIN, 1);
    started = completed_cycle(env);
    env.note($sformatf("RETRAIN in cycle %0d with FREEZE.GLOBAL, OK_HOLD %0d", started, PAUSE_OK_HOLD));
    env.cycles(2);
    watch.clear();
    watch.armed = 1'b1;
    while (watch.run_start < 0 && completed_cycle(env) < started + PAUSE_LIMIT) env.cycles(1);
    env.check(watch.run_start >= 0, "the model's good run did not start after the RETRAIN");
    env.note($sformatf("good run from cycle %0d", watch.run_start));

    // One rail sample on the pair at a time, each held off for 15 cycles
    env.adc.burst_pairs = 1 << POLARITY_PAIR;
    for (int rail = 0; rail < PAUSE_RAILS; rail++) begin
      while (env.current_dut_cycle() < watch.run_start + PAUSE_FIRST_RAIL + rail * PAUSE_RAIL_SPACING)
        env.cycles(1);
      env.adc.burst_symbols = 1;
      env.cycles(1);
    end
    while (watch.status_rise < 0 && completed_cycle(env) < started + PAUSE_LIMIT) env.cycles(1);
    watch.armed = 1'b0;
    env.adc.burst_pairs = 'hF;

    // OK after OK_HOLD good cycles that are not held off
    expected = watch.expected_ok(PAUSE_OK_HOLD);
    last_end = watch.rail_cycles.size() > 0 ? watch.rail_cycles[$] + HOLDOFF_END : -1;
    env.note($sformatf("%0d rail samples on pair %0d, rail samples in cycles%s", watch.pair_rails,
                       POLARITY_PAIR, cycle_list(watch.rail_cycles)));
    env.note($sformatf(
             "status OK from cycle %0d, expected %0d (run start + OK_HOLD + %0d paused cycles); a run restarted by each hold-off would give %0d",
             watch.status_rise, expected, expected - watch.run_start - PAUSE_OK_HOLD,
             last_end + 1 + PAUSE_OK_HOLD));
    env.check(watch.pair_rails == PAUSE_RAILS, "the rail samples did not reach the port");
    env.check(watch.run_breaks == 0, "the model's good run restarted during the hold");
    env.note($sformatf("the reference model holds OK from cycle %0d", watch.model_rise));
    env.check(watch.model_rise == expected, $sformatf(
              "the reference model went OK in cycle %0d, expected %0d", watch.model_rise, expected));
    env.check(watch.status_rise == expected, $sformatf(
              "Loc_rcvr_status went OK in cycle %0d, expected %0d", watch.status_rise, expected));
    env.write_reg(REG_FREEZE, 0);
  endtask

  function automatic string cycle_list(longint cycles[$]);
    string text;
    text = "";
    foreach (cycles[index]) text = {text, $sformatf(" %0d", cycles[index])};
    return text;
  endfunction

  // Both tests share one call, because Verilator copies a test task into the test coroutine at
  // every call
  task automatic test_polarity(bgt_tb_env env, string name);
    polarity_watch watch;
    watch = new(env, POLARITY_PAIR);
    fork
      watch.run();
    join_none
    if (name == "polarity_negated") test_polarity_negated(env, watch);
    else test_holdoff_pause(env, watch);
  endtask
