// Collapse restart test

  localparam int COLLAPSE_HOLD_CYCLES = 2048;
  localparam int COLLAPSE_SETTLE_STEP = 8;
  localparam int COLLAPSE_FIRST_STEP = 9;
  localparam int COLLAPSE_JUMP_STEP = 10;
  localparam int unsigned COLLAPSE_SETTLE_CTRL = 32'h0002_0000;
  localparam int unsigned COLLAPSE_FIRST_CTRL = 32'h0100_8000;
  localparam int unsigned COLLAPSE_JUMP_CTRL = 32'h0000_A000;
  localparam int COLLAPSE_MSE_SHIFT = 6;
  localparam int COLLAPSE_ALT_PRE = 180224;
  localparam int COLLAPSE_ALT_POST = -49152;
  localparam int COLLAPSE_MARKER = 20;
  localparam int COLLAPSE_GAIN_MARKER = GAIN_UNITY_STORED + 5;
  localparam int COLLAPSE_WAIT_LIMIT = 8000;
  localparam int COLLAPSE_QUIET_CYCLES = COLLAPSE_HOLD_CYCLES + 512;
  localparam int COLLAPSE_OK_HOLD = 256;

  // Collapse rule of the reference model, looked at after the model stepped through cycle q:
  // the cycle at whose end each step last started, and for every firing its cycle, the pairs,
  // the start bits and averages it left, and whether the schedule jumped
  class collapse_watch;
    bgt_tb_env env;
    longint step_started[SCHED_STEPS];
    longint fire_cycles[$];
    int fire_pairs[$];
    int fire_alt[$];
    bit fire_jump[$];
    int fire_step[$];
    bit fire_averages_bad;

    function new(bgt_tb_env environment);
      env = environment;
      foreach (step_started[step]) step_started[step] = -1;
      fire_averages_bad = 1'b0;
    endfunction

    task run();
      forever begin
        @(negedge env.vif.clk);
        #1ns;
        look();
      end
    endtask

    function void look();
      bgt_model_pkg::bgt_ref_model model;
      longint cycle;
      int pairs;
      int alt;
      cycle = env.dut_cycle;
      model = env.scoreboard.reference;
      if (cycle < 0 || model == null) return;

      // Step started at the end of cycle q
      if (model.seq.step_timer == 0 && model.seq.step_ctrl != 0)
        step_started[model.seq.step_index] = cycle;

      // Firing in cycle q, with the state it left for q + 1
      pairs = 0;
      alt = 0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if (model.seq.alt[pair]) alt |= 1 << pair;
        if (!model.seq.collapse_event[pair]) continue;
        pairs |= 1 << pair;
        if (model.seq.average_mse[pair] != AVERAGE_MAX_VALUE ||
            model.seq.average_signal[pair] != 0 || model.seq.average_polarity[pair] != 0)
          fire_averages_bad = 1'b1;
      end
      if (pairs == 0) return;
      fire_cycles.push_back(cycle);
      fire_pairs.push_back(pairs);
      fire_alt.push_back(alt);
      fire_jump.push_back(model.seq.collapse_jump);
      fire_step.push_back(model.seq.step_index);
    endfunction
  endclass

  function automatic int collapse_tap_word(int tap, bit alt);
    if (tap == FFE_CURSOR) return FFE_MAIN_STORED;
    if (alt && tap == FFE_CURSOR - 1) return COLLAPSE_ALT_PRE;
    if (alt && tap == FFE_CURSOR + 1) return COLLAPSE_ALT_POST;
    return 0;
  endfunction

  // Markers below the used LSB of each unit, so that they read back without moving the output
  task automatic load_collapse_markers(bgt_tb_env env, int pair);
    env.load_coef(2, pair, 0, 0, COLLAPSE_MARKER);
    env.load_coef(2, pair, 0, FFE_CURSOR - 1, COLLAPSE_MARKER);
    env.load_coef(2, pair, 0, FFE_CURSOR + 1, -COLLAPSE_MARKER);
    env.load_coef(3, pair, 0, 0, COLLAPSE_MARKER);
    env.load_coef(4, pair, 0, 0, COLLAPSE_GAIN_MARKER);
  endtask

  task automatic check_collapse_markers(bgt_tb_env env, string label, int skipped);
    int value;
    int wrong;
    wrong = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (pair == skipped) continue;
      env.read_coef(2, pair, 0, 0, value);
      if (value != COLLAPSE_MARKER) wrong++;
      env.read_coef(2, pair, 0, FFE_CURSOR - 1, value);
      if (value != COLLAPSE_MARKER) wrong++;
      env.read_coef(2, pair, 0, FFE_CURSOR + 1, value);
      if (value != -COLLAPSE_MARKER) wrong++;
      env.read_coef(3, pair, 0, 0, value);
      if (value != COLLAPSE_MARKER) wrong++;
      env.read_coef(4, pair, 0, 0, value);
      if (value != COLLAPSE_GAIN_MARKER) wrong++;
    end
    env.note($sformatf("%s: %0d of %0d marked coefficients of the other pairs changed", label, wrong,
                       5 * (NUM_PAIRS - 1)));
    env.check(wrong == 0, $sformatf("%s: another pair was reinitialized", label));
  endtask

  // Every FFE and DFE tap and the gain trim of the pair against its initial values
  task automatic check_collapse_start(bgt_tb_env env, string label, int pair, bit alt);
    int value;
    int wrong;
    string taps;
    string start;
    wrong = 0;
    taps = "";
    start = alt ? "second" : "first";
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      env.read_coef(2, pair, 0, tap, value);
      if (tap >= FFE_CURSOR - 1 && tap <= FFE_CURSOR + 1) taps = {taps, $sformatf(" %0d", value)};
      if (value != collapse_tap_word(tap, alt)) begin
        wrong++;
        env.fail($sformatf("%s: FFE tap %0d of pair %0d is %0d, expected %0d", label, tap, pair,
                           value, collapse_tap_word(tap, alt)));
      end
    end
    for (int tap = 0; tap < DFE_TAPS; tap++) begin
      env.read_coef(3, pair, 0, tap, value);
      if (value != 0) wrong++;
    end
    env.read_coef(4, pair, 0, 0, value);
    if (value != GAIN_UNITY_STORED) wrong++;
    env.note($sformatf(
             "%s: pair %0d FFE taps P-1, P, P+1%s (%s start), %0d of %0d coefficients off",
             label, pair, taps, start, wrong, FFE_TAPS + DFE_TAPS + 1));
    env.check(wrong == 0, $sformatf("%s: pair %0d did not take the %s start", label, pair, start));
  endtask

  // Wait until the transfer started next completes at the end of the given cycle
  task automatic collapse_align(bgt_tb_env env, longint completes);
    if (completes - 1 > env.current_dut_cycle())
      env.cycles(int'(completes - 1 - env.current_dut_cycle()));
  endtask

  task automatic check_start_bits(bgt_tb_env env, string label, int unsigned expected);
    int unsigned value;
    env.read_reg(ADDR_COLLAPSE_START, value);
    env.note($sformatf("%s: COLLAPSE_START 0x%0h", label, value));
    env.check(value == expected, $sformatf("%s: COLLAPSE_START 0x%0h, expected 0x%0h", label, value,
                                           expected));
  endtask

  // Check the watch's record of one firing
  function automatic void check_firing(bgt_tb_env env, collapse_watch watch, int index,
                                       string label, longint expected, int pair, bit alt,
                                       bit jump, int step);
    if (watch.fire_cycles.size() <= index) begin
      env.fail($sformatf("%s: the model did not fire", label));
      return;
    end
    env.note($sformatf(
             "%s: model fired in cycle %0d (expected %0d) for pairs 0x%0h, start bits 0x%0h after, jump %0d, step %0d",
             label, watch.fire_cycles[index], expected, watch.fire_pairs[index],
             watch.fire_alt[index], watch.fire_jump[index], watch.fire_step[index]));
    env.check(watch.fire_cycles[index] == expected, $sformatf("%s: fired in another cycle", label));
    env.check(watch.fire_pairs[index] == 1 << pair, $sformatf(
              "%s: fired for pairs 0x%0h, expected pair %0d only", label, watch.fire_pairs[index],
              pair));
    env.check(watch.fire_alt[index] == (alt ? 1 << pair : 0), $sformatf(
              "%s: start bits 0x%0h after the firing", label, watch.fire_alt[index]));
    env.check(watch.fire_jump[index] == jump && watch.fire_step[index] == step, $sformatf(
              "%s: schedule at step %0d, jump %0d, expected step %0d", label,
              watch.fire_step[index], watch.fire_jump[index], step));
  endfunction

  // A leader in TRAINING with one pair that carries no signal, so that it fails on A_sig
  // whatever its FFE start, and the others on the LEVELS signal, good from the first steps
  task automatic test_collapse_restart(bgt_tb_env env);
    adc_override adc;
    collapse_watch watch;
    int pair;
    int unsigned value;
    int unsigned earlier;
    longint first_fire;
    longint second_fire;
    longint third_fire;
    longint completed;
    longint released;
    int expected_step;
    int reads;
    int read_errors;
    int fires;
    int leader_first;
    int waited;
    adc = new(env);
    watch = new(env);
    fork
      adc.run();
      watch.run();
    join_none
    pair = env.rng.range(0, NUM_PAIRS - 1);
    leader_first = field(SCHED_START_RESET, 20, 4);

    // Reset the leader in IDLE with the LEVELS signal, pair silent
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.ctl_role = 1'b1;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    adc.set_all(OVERRIDE_LEVELS);
    adc.mode[pair] = OVERRIDE_ZERO;

    // Program the slicer, averages, schedule and collapse registers
    // The LEVELS signal is three-level, so the PAM5 slicer is forced through TRAINING.
    env.write_reg(REG_CTRL, int'(SLICER_PAM5));
    env.write_reg(ADDR_AVERAGE, (AVERAGE_RESET & ~32'hF) | COLLAPSE_MSE_SHIFT);
    unity_gain(env);
    env.write_reg(ADDR_STEP_CTRL + 8 * COLLAPSE_SETTLE_STEP, COLLAPSE_SETTLE_CTRL);
    env.write_reg(ADDR_STEP_CTRL + 8 * COLLAPSE_FIRST_STEP, COLLAPSE_FIRST_CTRL);
    env.write_reg(ADDR_STEP_CTRL + 8 * COLLAPSE_JUMP_STEP, COLLAPSE_JUMP_CTRL);
    env.write_reg(ADDR_COLLAPSE_STEP, COLLAPSE_JUMP_STEP);
    env.write_reg(ADDR_COLLAPSE_HOLD, 32'hFFFF_0000 | COLLAPSE_HOLD_CYCLES);
    env.write_reg(ADDR_FFE_ALT_PRE_INIT, COLLAPSE_ALT_PRE);
    env.write_reg(ADDR_FFE_ALT_POST_INIT, 32'(COLLAPSE_ALT_POST) & 32'h000F_FFFF);
    for (int marked = 0; marked < NUM_PAIRS; marked++) load_collapse_markers(env, marked);
    env.note($sformatf(
             "leader, pair %0d silent, steps %0d (512 cycles), %0d and %0d with COLLAPSE, COLLAPSE_STEP %0d, FAILING %0d, SLOW 65535, FFE_ALT_PRE_INIT %0d, FFE_ALT_POST_INIT %0d",
             pair, COLLAPSE_SETTLE_STEP, COLLAPSE_FIRST_STEP, COLLAPSE_JUMP_STEP,
             COLLAPSE_JUMP_STEP, COLLAPSE_HOLD_CYCLES, COLLAPSE_ALT_PRE, COLLAPSE_ALT_POST));
    env.ctl_phase = int'(PHASE_TRAINING);

    // Predict the first firing from the start of the first COLLAPSE step
    while (watch.step_started[COLLAPSE_FIRST_STEP] < 0 &&
           env.current_dut_cycle() < COLLAPSE_WAIT_LIMIT)
      env.cycles(1);
    if (watch.step_started[COLLAPSE_FIRST_STEP] < 0) begin
      env.fail($sformatf("step %0d did not start", COLLAPSE_FIRST_STEP));
      return;
    end
    first_fire = watch.step_started[COLLAPSE_FIRST_STEP] + COLLAPSE_HOLD_CYCLES;
    env.note($sformatf("step %0d from cycle %0d, so the rule fires in cycle %0d",
                       COLLAPSE_FIRST_STEP, watch.step_started[COLLAPSE_FIRST_STEP] + 1,
                       first_fire));
    env.check(watch.fire_cycles.size() == 0, "the rule fired before the step with COLLAPSE");

    // Read STATUS back to back across the first firing
    collapse_align(env, first_fire - 12);
    reads = 0;
    read_errors = 0;
    do begin
      env.read_reg(REG_STATUS, value);
      completed = completed_cycle(env);
      expected_step = (completed <= first_fire) ? COLLAPSE_FIRST_STEP : COLLAPSE_JUMP_STEP;
      reads++;
      if (field(value, STATUS_STEP_SHIFT, 4) != expected_step) begin
        read_errors++;
        env.fail($sformatf("STATUS.STEP read in cycle %0d is %0d, expected %0d", completed,
                           field(value, STATUS_STEP_SHIFT, 4), expected_step));
      end
    end while (completed < first_fire + 8);
    env.note($sformatf("%0d STATUS reads in cycles %0d to %0d, %0d wrong", reads,
                       first_fire - 12, completed, read_errors));
    check_firing(env, watch, 0, "first firing", first_fire, pair, 1'b1, 1'b1,
                 COLLAPSE_JUMP_STEP);

    // Second start on the pair, the other pairs kept
    check_start_bits(env, "after the first firing", 1 << pair);
    check_collapse_start(env, "after the first firing", pair, 1'b1);
    check_collapse_markers(env, "after the first firing", pair);

    // Let the slow run fire next, with the failing run held off
    env.write_reg(ADDR_COLLAPSE_HOLD, (COLLAPSE_HOLD_CYCLES << 16) | 32'h0000_FFFF);
    load_collapse_markers(env, pair);
    second_fire = first_fire + COLLAPSE_HOLD_CYCLES;
    env.note($sformatf("FAILING 65535 and SLOW %0d, pair %0d marked again, second firing due in cycle %0d",
                       COLLAPSE_HOLD_CYCLES, pair, second_fire));
    env.check(completed_cycle(env) < second_fire - 4, "the reads ran into the second firing");

    // Read MSE of the pair just before and just after the second firing
    collapse_align(env, second_fire - 1);
    env.read_reg(ADDR_MSE + 4 * pair, earlier);
    env.check(completed_cycle(env) == second_fire - 1, "the MSE read did not complete before the firing");
    env.read_reg(ADDR_MSE + 4 * pair, value);
    env.note($sformatf("MSE[%0d] 0x%08h in cycle %0d and 0x%08h in cycle %0d", pair, earlier,
                       second_fire - 1, value, completed_cycle(env)));
    env.check(completed_cycle(env) == second_fire + 1, "the MSE read did not complete right after the firing");
    env.check(value == AVERAGE_MAX_VALUE && earlier != AVERAGE_MAX_VALUE,
              "MSE of the pair did not restart at its maximum");
    check_firing(env, watch, 1, "second firing", second_fire, pair, 1'b0, 1'b1,
                 COLLAPSE_JUMP_STEP);
    env.read_reg(REG_STATUS, value);
    env.check(field(value, STATUS_STEP_SHIFT, 4) == COLLAPSE_JUMP_STEP, $sformatf(
              "STATUS.STEP %0d after the second firing", field(value, STATUS_STEP_SHIFT, 4)));

    // First start again on the pair
    check_start_bits(env, "after the second firing", 0);
    check_collapse_start(env, "after the second firing", pair, 1'b0);
    check_collapse_markers(env, "after the second firing", pair);

    // Software mode for longer than the hold
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE);
    env.check(completed_cycle(env) < second_fire + COLLAPSE_HOLD_CYCLES - 1,
              "software mode came after the third firing was due");
    load_collapse_markers(env, pair);
    fires = watch.fire_cycles.size();
    env.cycles(COLLAPSE_QUIET_CYCLES);
    env.read_reg(REG_STATUS, value);
    env.note($sformatf("software mode for %0d cycles: %0d firings, STATUS.STEP %0d",
                       COLLAPSE_QUIET_CYCLES, watch.fire_cycles.size() - fires,
                       field(value, STATUS_STEP_SHIFT, 4)));
    env.check(watch.fire_cycles.size() == fires, "the rule fired in software mode");
    env.check(field(value, STATUS_STEP_SHIFT, 4) == COLLAPSE_JUMP_STEP,
              "the schedule left the COLLAPSE step in software mode");
    check_collapse_markers(env, "software mode", -1);

    // The FFE frozen for longer than the hold
    env.write_reg(REG_FREEZE, 1 << ADAPT_FFE);
    env.write_reg(REG_ADAPT_CTRL, 0);
    fires = watch.fire_cycles.size();
    env.cycles(COLLAPSE_QUIET_CYCLES);
    env.note($sformatf("FREEZE.FFE for %0d cycles: %0d firings", COLLAPSE_QUIET_CYCLES,
                       watch.fire_cycles.size() - fires));
    env.check(watch.fire_cycles.size() == fires, "the rule fired with the FFE frozen");
    check_collapse_markers(env, "FFE frozen", -1);

    // Release the FFE and meet the next firing with a RETRAIN
    env.write_reg(REG_FREEZE, 0);
    released = completed_cycle(env);
    third_fire = released + COLLAPSE_HOLD_CYCLES;
    env.note($sformatf(
             "FFE released in cycle %0d, third firing due in cycle %0d, model's slow run %0d in cycle %0d",
             released, third_fire, env.scoreboard.reference.seq.collapse_slow_run[pair],
             env.current_dut_cycle()));
    collapse_align(env, third_fire - 1);
    env.write_reg(ADDR_RETRAIN, 1);
    env.note($sformatf("RETRAIN write completed in cycle %0d", completed_cycle(env)));
    env.check(completed_cycle(env) == third_fire - 1, "the RETRAIN write did not complete just before the firing");
    env.read_reg(REG_STATUS, value);
    env.note($sformatf("after the RETRAIN: STATUS 0x%08h", value));
    check_firing(env, watch, 2, "firing with a RETRAIN", third_fire, pair, 1'b0, 1'b0,
                 leader_first);
    env.check(field(value, STATUS_STEP_SHIFT, 4) == leader_first, $sformatf(
              "STATUS.STEP %0d after the RETRAIN, expected the first step %0d",
              field(value, STATUS_STEP_SHIFT, 4), leader_first));
    env.read_reg(ADDR_MSE + 4 * pair, value);
    env.note($sformatf("MSE[%0d] 0x%08h in cycle %0d", pair, value, completed_cycle(env)));
    check_start_bits(env, "after the firing with a RETRAIN", 0);
    check_collapse_start(env, "after the firing with a RETRAIN", pair, 1'b0);
    env.check(!watch.fire_averages_bad, "a firing left A_mse, A_sig or A_pol of its pair unrestarted");

    // Every pair good until the status is OK in step 9, then none good and none failing
    adc.mode[pair] = OVERRIDE_LEVELS;
    env.write_reg(ADDR_STATUS_HOLD, (STATUS_HOLD_RESET & 32'hFFFF_0000) | COLLAPSE_OK_HOLD);
    wait_status(env, 1'b1, COLLAPSE_WAIT_LIMIT, "every pair on the LEVELS signal", waited);
    env.write_reg(ADDR_MSE_OK_PAM5, 0);
    fires = watch.fire_cycles.size();
    env.cycles(COLLAPSE_QUIET_CYCLES);
    env.read_reg(REG_STATUS, value);
    env.note($sformatf("status OK and no pair good for %0d cycles: %0d firings, STATUS 0x%08h",
                       COLLAPSE_QUIET_CYCLES, watch.fire_cycles.size() - fires, value));
    env.check((value & STATUS_OK_MASK) != 0, "the status dropped with no pair failing");
    env.check(field(value, STATUS_STEP_SHIFT, 4) == COLLAPSE_FIRST_STEP,
              "the schedule left the COLLAPSE step with the status OK");
    env.check(watch.fire_cycles.size() == fires, "the rule fired while the status was OK");

    // Every pair failing with the status held OK by the longest FAIL_HOLD
    env.write_reg(ADDR_STATUS_HOLD, 32'hFFFF_0000 | COLLAPSE_OK_HOLD);
    env.write_reg(ADDR_MSE_FAIL_PAM5, 0);
    fires = watch.fire_cycles.size();
    env.cycles(COLLAPSE_QUIET_CYCLES);
    env.read_reg(REG_STATUS, value);
    env.note($sformatf("status OK and every pair failing for %0d cycles: %0d firings, STATUS 0x%08h",
                       COLLAPSE_QUIET_CYCLES, watch.fire_cycles.size() - fires, value));
    env.check((value & STATUS_OK_MASK) != 0, "the status dropped before FAIL_HOLD");
    env.check(watch.fire_cycles.size() == fires, "the rule fired on failing pairs while the status was OK");
    env.write_reg(ADDR_MSE_FAIL_PAM5, 32'h0010_3000);
    env.write_reg(ADDR_STATUS_HOLD, (STATUS_HOLD_RESET & 32'hFFFF_0000) | COLLAPSE_OK_HOLD);

    // The follower in a COLLAPSE step
    env.ctl_phase = int'(PHASE_IDLE);
    env.cycles(4);
    env.ctl_role = 1'b0;
    env.write_reg(ADDR_SCHED_START, (SCHED_START_RESET & ~32'h0000_00F0) | (COLLAPSE_FIRST_STEP << 4));
    fires = watch.fire_cycles.size();
    env.ctl_phase = int'(PHASE_TRAINING);
    env.cycles(COLLAPSE_QUIET_CYCLES);
    env.read_reg(REG_STATUS, value);
    env.note($sformatf("follower in TRAINING for %0d cycles: %0d firings, STATUS 0x%08h",
                       COLLAPSE_QUIET_CYCLES, watch.fire_cycles.size() - fires, value));
    env.check(field(value, 2, 1) == 0 && field(value, 0, 2) == int'(PHASE_TRAINING),
              "STATUS does not show the follower in TRAINING");
    env.check(field(value, STATUS_STEP_SHIFT, 4) == COLLAPSE_FIRST_STEP,
              "the follower's schedule left the COLLAPSE step");
    env.check(watch.fire_cycles.size() == fires, "the rule fired for the follower");
    env.note($sformatf("%0d collapse restarts in the whole run", watch.fire_cycles.size()));
  endtask
