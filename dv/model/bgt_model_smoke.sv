// Reference model smoke test

module bgt_model_smoke;

  import bgt_pkg::*;
  import bgt_model_pkg::*;

  localparam int SCRIPT_CYCLES = 152;
  localparam int NO_FAULT = -1;
  localparam int unsigned SOFTWARE = 32'h8000_0000;

  // APB transfer of the script, with the response of a correct block
  typedef struct {
    int          setup;
    bit          write;
    int          address;
    int unsigned data;
    int          strobe;
    int          waits;
    int unsigned held_data;
    bit          error;
  } scripted_transfer_t;

  // Fault planted in the scripted block, and the errors it must cause
  typedef struct {
    string       name;
    int          errors;
    int          transfer;
    int unsigned data;
    bit          error;
    int          ready_cycle;
    int          data_cycle;
    int unsigned data_value;
    int          gain_cycle;
    int          phase_cycle;
    bit          phase_jump;
    int          status_cycle;
    int          soft_cycle;
  } planted_fault_t;

  // Port input of one pair and lane in one cycle
  typedef struct {
    int cycle;
    int pair;
    int lane;
    int adc;
    int tx;
  } port_event_t;

  int passed = 0;
  int failed = 0;

  function automatic void expect_value(string what, int expected, int seen);
    if (seen == expected) begin
      passed++;
      $display("smoke: pass  %s = %0d", what, seen);
    end else begin
      failed++;
      $display("smoke: FAIL  %s expected %0d, seen %0d", what, expected, seen);
    end
  endfunction

  // Round to nearest even on ties of both signs
  task automatic operator_cases();
    $display("smoke: operator cases");
    expect_value("rnde(5, 1)", 2, int'(rnde(5, 1)));
    expect_value("rnde(7, 1)", 4, int'(rnde(7, 1)));
    expect_value("rnde(-5, 1)", -2, int'(rnde(-5, 1)));
    expect_value("rnde(-7, 1)", -4, int'(rnde(-7, 1)));
    expect_value("rnde(10, 2)", 2, int'(rnde(10, 2)));
    expect_value("rnde(11, 2)", 3, int'(rnde(11, 2)));
    expect_value("rnde(-9, 2)", -2, int'(rnde(-9, 2)));
    expect_value("rnde(-56320, 11)", -28, int'(rnde(-56320, 11)));
    expect_value("rnde(-3, 0)", -3, int'(rnde(-3, 0)));
  endtask

  // Load a gain trim of 1.0 on every pair, so that one ADC LSB is one soft LSB
  function automatic void unity_gain(bgt_ref_model model);
    for (int pair = 0; pair < NUM_PAIRS; pair++)
    model.load_coef(0, COEF_UNIT_GAIN, pair, 0, 0, 65536);
  endfunction

  // Run the model with hand-computed stimulus and compare chosen nodes
  task automatic model_cases();
    bgt_ref_model model = new();
    int           adc           [ 4] [2];
    int           tx            [ 4] [2];
    int           dac_seen      [40] [4] [2];
    int           soft_seen     [40] [4] [2];
    int           dec_seen      [40] [4] [2];
    bit           valid_seen    [40];
    int unsigned  tx_read       [40];
    int unsigned  phase_read    [40];
    int unsigned  ffe_read      [40];
    int unsigned  sum_read      [40];

    $display("smoke: model cases");

    // Schedule loads and settings
    unity_gain(model);
    model.set_slicer_mode(0, int'(SLICER_PAM5));
    model.set_slicer_mode(9, int'(SLICER_TRAINING));
    model.load_coef(0, COEF_UNIT_DFE, 0, 0, 0, 32768);
    model.load_coef(0, COEF_UNIT_ECHO, 0, 0, 0, 102400);
    model.set_cancel_shift(8, 0, 2, 0);
    model.load_coef(0, COEF_UNIT_NEXT, 1, 2, 0, 51200);
    model.set_deskew(0, 1, 3);
    model.load_coef(6, COEF_UNIT_GAIN, 1, 0, 0, 98304);
    model.load_coef(9, COEF_UNIT_DFE, 2, 0, 2, 65536);
    model.load_coef(10, COEF_UNIT_DFE, 2, 0, 2, 0);
    for (int tap = 0; tap <= FFE_CURSOR; tap++) begin
      model.load_coef(0, COEF_UNIT_FFE, 3, 0, tap, 'h7F_FFFF);
    end
    model.load_coef(0, COEF_UNIT_GAIN, 3, 0, 0, 'h7F_FFFF);

    // Drive 38 cycles
    for (int cycle = 0; cycle < 38; cycle++) begin
      int phase = cycle == 1 ? 5 : 2;
      foreach (adc[pair, lane]) begin
        adc[pair][lane] = 0;
        tx[pair][lane]  = 0;
      end
      if (cycle == 0) begin
        adc[0][0] = 256;
        tx[0][0]  = 1;
        tx[0][1]  = -2;
        tx[1][0]  = 3;
        adc[2][0] = 511;
        adc[2][1] = 256;
      end
      if (cycle == 1) adc[1][0] = 100;
      if (cycle <= 2) adc[3][0] = 511;
      if (cycle <= 1) adc[3][1] = 511;

      // Clear in the counting cycle of one FFE saturation
      if (cycle == 8) model.clear_counter(COUNT_FFE_SAT, 3, cycle);

      model.step(adc, tx, phase, cycle == 0);
      dac_seen[cycle+1] = model.dac_port;
      soft_seen[cycle+1] = model.soft_port;
      dec_seen[cycle+1] = model.dec_port;
      valid_seen[cycle+1] = model.valid_port;
      tx_read[cycle+1] = model.counter_value(COUNT_ILLEGAL_TX, 1, cycle + 1);
      phase_read[cycle+1] = model.counter_value(COUNT_ILLEGAL_PHASE, 0, cycle + 1);
      ffe_read[cycle+1] = model.counter_value(COUNT_FFE_SAT, 3, cycle + 1);
      sum_read[cycle+1] = model.counter_value(COUNT_SUM_SAT, 3, cycle + 1);
    end

    // Shaper and TX check
    expect_value("u0[0] on cycle 2 lane 0", 96, dac_seen[2][0][0]);
    expect_value("u0[1] on cycle 2 lane 1", -160, dac_seen[2][0][1]);
    expect_value("u0[2] on cycle 3 lane 0", -64, dac_seen[3][0][0]);
    expect_value("u1[0] of the illegal code", 0, dac_seen[2][1][0]);
    expect_value("u0[0] not before cycle 2", 0, dac_seen[1][0][0]);

    // FFE, gain trim and its read cycle
    expect_value("f0[0]", 256, model.ffe_output(0, 0));
    expect_value("f1[2] with gain 1.5 read in cycle 6", 150, model.ffe_output(1, 2));
    expect_value("f3[0] saturated", 32767, model.ffe_output(3, 0));
    expect_value("f3[3]", 32700, model.ffe_output(3, 3));
    expect_value("f3[4]", 16350, model.ffe_output(3, 4));

    // Echo and its shift read cycle
    expect_value("E0[4] with shift 2", 400, int'(model.echo_estimate(0, 4)));
    expect_value("E0[5] with shift 2", -800, int'(model.echo_estimate(0, 5)));
    expect_value("E0[3] before the window", 0, int'(model.echo_estimate(0, 3)));
    expect_value("N1[4] from pair 0 on filter 2", 50, int'(model.next_estimate(1, 4)));
    expect_value("N1[5] from pair 0 on filter 2", -100, int'(model.next_estimate(1, 5)));
    expect_value("N2[4] without taps", 0, int'(model.next_estimate(2, 4)));

    // DFE, slicer and error
    expect_value("y0[0]", 256, model.soft_symbol(0, 0));
    expect_value("a0[0]", 1, model.decision(0, 0));
    expect_value("y0[1] after d1", -64, model.soft_symbol(0, 1));
    expect_value("e0[1]", -64, model.slicer_error(0, 1));
    expect_value("y0[4]", -50, model.soft_symbol(0, 4));
    expect_value("r0[4]", -50, model.residual(0, 4));
    expect_value("y0[5]", 100, model.soft_symbol(0, 5));
    expect_value("y2[0]", 511, model.soft_symbol(2, 0));
    expect_value("a2[0]", 2, model.decision(2, 0));
    expect_value("a2[1]", 1, model.decision(2, 1));
    expect_value("y2[3] odd d3 read in cycle 9", -256, model.soft_symbol(2, 3));
    expect_value("a2[3] training tie", 0, model.decision(2, 3));
    expect_value("y2[4] even d3 read in cycle 9", -128, model.soft_symbol(2, 4));
    expect_value("y2[5] odd d3 read in cycle 10", 0, model.soft_symbol(2, 5));
    expect_value("y3[0] saturated", 2047, model.soft_symbol(3, 0));
    expect_value("e3[0]", 1535, model.slicer_error(3, 0));
    expect_value("r3[0] saturated", 2047, model.residual(3, 0));
    expect_value("a1[2] training set", 0, model.decision(1, 2));
    expect_value("e1[2]", 150, model.slicer_error(1, 2));

    // RX port latency and deskew
    expect_value("soft0 lane 0 cycle 9", 0, soft_seen[9][0][0]);
    expect_value("valid cycle 9", 0, int'(valid_seen[9]));
    expect_value("valid cycle 10", 1, int'(valid_seen[10]));
    expect_value("soft0 lane 0 cycle 10", 256, soft_seen[10][0][0]);
    expect_value("dec0 lane 0 cycle 10", 1, dec_seen[10][0][0]);
    expect_value("soft0 lane 1 cycle 10", -64, soft_seen[10][0][1]);
    expect_value("soft0 lane 1 cycle 12", 100, soft_seen[12][0][1]);
    expect_value("soft1 lane 1 cycle 12, deskew 3", 150, soft_seen[12][1][1]);
    expect_value("soft1 lane 0 cycle 12, deskew 3", 0, soft_seen[12][1][0]);

    // Held phase and role
    expect_value("held phase", int'(PHASE_TRAINING), model.phase_held);
    expect_value("held role", 1, model.role_held);

    // Illegal codes of cycle 0 (TX) and cycle 1 (phase)
    expect_value("illegal TX pair 1 read in cycle 1", 0, int'(tx_read[1]));
    expect_value("illegal TX pair 1 read in cycle 2", 1, int'(tx_read[2]));
    expect_value("illegal phase read in cycle 2", 0, int'(phase_read[2]));
    expect_value("illegal phase read in cycle 3", 1, int'(phase_read[3]));

    // FFE saturations of symbols 0 and 1 (cycle 7) and 2 (cycle 8), cleared in cycle 8
    expect_value("FFE saturations pair 3 read in cycle 7", 0, int'(ffe_read[7]));
    expect_value("FFE saturations pair 3 read in cycle 9", 1, int'(ffe_read[9]));
    expect_value("FFE saturations pair 3 since reset", 3, int'(model.event_total(COUNT_FFE_SAT, 3
                 )));

    // Sum saturations of symbols 0 to 4, counted in cycles 9, 10 and 11
    expect_value("sum saturations pair 3 read in cycle 9", 0, int'(sum_read[9]));
    expect_value("sum saturations pair 3 read in cycle 10", 2, int'(sum_read[10]));
    expect_value("sum saturations pair 3 read in cycle 11", 4, int'(sum_read[11]));
    expect_value("sum saturations pair 3 read in cycle 12", 5, int'(sum_read[12]));
    expect_value("sum saturations pair 0", 0, int'(model.event_total(COUNT_SUM_SAT, 0)));

    // Clamped loads
    expect_value("clamped FFE tap", 524255, model.coef_value(COEF_UNIT_FFE, 3, 0, 0));
    expect_value("clamped gain trim", 1048567, model.coef_value(COEF_UNIT_GAIN, 3, 0, 0));
  endtask

  function automatic port_event_t port_event(int cycle, int pair, int lane, int adc, int tx = 0);
    port_event_t item;
    item.cycle = cycle;
    item.pair = pair;
    item.lane = lane;
    item.adc = adc;
    item.tx = tx;
    return item;
  endfunction

  // Step the model through last_cycle with zero inputs except the listed ones
  function automatic void step_model(bgt_ref_model model, port_event_t events[$], int last_cycle);
    int adc[4][2];
    int tx [4][2];
    while (model.cycle <= last_cycle) begin
      foreach (adc[pair, lane]) begin
        adc[pair][lane] = 0;
        tx[pair][lane]  = 0;
      end
      foreach (events[index]) begin
        if (events[index].cycle == model.cycle) begin
          adc[events[index].pair][events[index].lane] = events[index].adc;
          tx[events[index].pair][events[index].lane]  = events[index].tx;
        end
      end
      model.step(adc, tx, int'(PHASE_IDLE), 0);
    end
  endfunction

  // Negative canceller shifts, with a tie of each sign on the echo
  task automatic cancel_shift_cases();
    bgt_ref_model model = new();
    port_event_t  events[$];

    $display("smoke: negative canceller shifts");
    unity_gain(model);
    model.set_slicer_mode(0, int'(SLICER_PAM5));
    model.load_coef(0, COEF_UNIT_ECHO, 0, 0, 0, 102400);
    model.load_coef(0, COEF_UNIT_ECHO, 2, 0, 0, 104448);
    model.load_coef(0, COEF_UNIT_NEXT, 1, 2, 0, 51200);
    model.set_cancel_shift(0, 0, -4, 0);
    model.set_cancel_shift(0, 1, 0, -3);
    model.set_cancel_shift(0, 2, -3, 3);
    events = '{
        port_event(0, 0, 0, 0, 1),
        port_event(0, 0, 1, 0, -2),
        port_event(0, 2, 0, 0, 2),
        port_event(0, 2, 1, 0, -1)
    };
    step_model(model, events, 9);
    expect_value("CANCEL_SHIFT word", 'h0035_5004, int'(model.regs.word(ADDR_CANCEL_SHIFT)));
    expect_value("E0[4] = rnd(100, 4)", 6, int'(model.echo_estimate(0, 4)));
    expect_value("E0[5] = rnd(-200, 4), tie", -12, int'(model.echo_estimate(0, 5)));
    expect_value("N1[4] = rnd(50 * 2, 4)", 6, int'(model.next_estimate(1, 4)));
    expect_value("N1[5] = rnd(-100 * 2, 4), tie", -12, int'(model.next_estimate(1, 5)));
    expect_value("E2[4] = rnd(204 * 2, 4), tie", 26, int'(model.echo_estimate(2, 4)));
    expect_value("E2[5] = rnd(-102 * 2, 4)", -13, int'(model.echo_estimate(2, 5)));
  endtask

  function automatic int clamp_reads(bgt_ref_model model, int pair, int read_cycle);
    return int'(model.counter_value(COUNT_CLAMP, pair, read_cycle));
  endfunction

  function automatic int unsigned step_field(adapt_unit_e unit, int step);
    return unsigned'(step) << (STEP_W * int'(unit));
  endfunction

  // LMS updates worked out by hand, one model per group of units
  task automatic adapt_cases();
    bgt_ref_model ffe_model = new();
    bgt_ref_model cancel_model = new();
    bgt_ref_model dfe_model = new();
    port_event_t events[$];

    $display("smoke: adaptation cases");

    // FFE step 4 and gain trim step 11 on pairs 0 and 1, errors 44 and -55
    unity_gain(ffe_model);
    ffe_model.set_slicer_mode(0, int'(SLICER_PAM5));
    ffe_model.set_adapt_ctrl(0, SOFTWARE | (1 << ADAPT_FFE) | (1 << ADAPT_GAIN));
    ffe_model.set_adapt_step(0, step_field(ADAPT_FFE, 4) | step_field(ADAPT_GAIN, 11));
    ffe_model.load_coef(9, COEF_UNIT_FFE, 1, 0, 3, -524000);
    ffe_model.load_coef(10, COEF_UNIT_FFE, 1, 0, 5, 1000);
    ffe_model.load_coef(10, COEF_UNIT_GAIN, 1, 0, 0, 70000);
    events = '{
        port_event(0, 0, 0, 300),
        port_event(0, 0, 1, 201),
        port_event(0, 1, 0, 300),
        port_event(0, 1, 1, 201),
        port_event(7, 0, 0, 500)
    };
    step_model(ffe_model, events, 8);
    expect_value("e0[0]", 44, ffe_model.slicer_error(0, 0));
    expect_value("e0[1]", -55, ffe_model.slicer_error(0, 1));
    expect_value("C0[3] held in its update cycle", 0, ffe_model.coef_value(COEF_UNIT_FFE, 0, 0, 3));
    expect_value("clamps pair 1 read in cycle 10", 0, clamp_reads(ffe_model, 1, 10));
    step_model(ffe_model, events, 9);
    expect_value("C0[3] from the even symbol", -553, ffe_model.coef_value(COEF_UNIT_FFE, 0, 0, 3));
    expect_value("C0[5] from the odd symbol", 1031, ffe_model.coef_value(COEF_UNIT_FFE, 0, 0, 5));
    expect_value("C0[4] main tap kept", 262144, ffe_model.coef_value(COEF_UNIT_FFE, 0, 0, 4));
    expect_value("G0 with a tie to even", 65542, ffe_model.coef_value(COEF_UNIT_GAIN, 0, 0, 0));
    expect_value("C1[3] at the lower limit", -524255, ffe_model.coef_value(COEF_UNIT_FFE, 1, 0, 3));
    expect_value("C1[5] load wins", 1000, ffe_model.coef_value(COEF_UNIT_FFE, 1, 0, 5));
    expect_value("G1 load wins", 70000, ffe_model.coef_value(COEF_UNIT_GAIN, 1, 0, 0));
    expect_value("clamp units of pair 1 symbol 0", 1 << ADAPT_FFE, ffe_model.clamp_mask(1, 0));
    expect_value("clamp units of pair 1 symbol 1", 0, ffe_model.clamp_mask(1, 1));
    expect_value("clamps pair 1 read in cycle 11", 1, clamp_reads(ffe_model, 1, 11));
    expect_value("clamps pair 0", 0, int'(ffe_model.event_total(COUNT_CLAMP, 0)));
    step_model(ffe_model, events, 14);
    expect_value("f0[13] with the taps of cycle 9", 0, ffe_model.ffe_output(0, 13));
    expect_value("f0[14]", 500, ffe_model.ffe_output(0, 14));
    expect_value("f0[15] with the taps of cycle 10", 2, ffe_model.ffe_output(0, 15));

    // Echo step 12 and NEXT step 5 from the residual, echo frozen from cycle 12
    unity_gain(cancel_model);
    cancel_model.set_slicer_mode(0, int'(SLICER_PAM5));
    cancel_model.set_adapt_ctrl(0, SOFTWARE | (1 << ADAPT_ECHO) | (1 << ADAPT_NEXT) | (1 << 8));
    cancel_model.set_adapt_step(0, step_field(ADAPT_ECHO, 12) | step_field(ADAPT_NEXT, 5));
    cancel_model.set_freeze(12, 1 << ADAPT_ECHO);
    events = '{
        port_event(0, 2, 0, 0, 2),
        port_event(2, 2, 0, 300),
        port_event(2, 2, 1, -301),
        port_event(3, 2, 0, 300),
        port_event(2, 3, 0, 300),
        port_event(3, 3, 0, -200)
    };
    step_model(cancel_model, events, 11);
    expect_value("e2[4]", 44, cancel_model.slicer_error(2, 4));
    expect_value("r2[4]", 300, cancel_model.residual(2, 4));
    expect_value("W2[0] from r2[4]", 150, cancel_model.coef_value(COEF_UNIT_ECHO, 2, 0, 0));
    expect_value("W2[1] with a tie", -150, cancel_model.coef_value(COEF_UNIT_ECHO, 2, 0, 1));
    expect_value("V3[2][0] from pair 2", 19200, cancel_model.coef_value(COEF_UNIT_NEXT, 3, 2, 0));
    expect_value("V3[2][2] held in cycle 12", 0, cancel_model.coef_value(COEF_UNIT_NEXT, 3, 2, 2));
    step_model(cancel_model, events, 12);
    expect_value("V3[2][2] from r3[6]", -12800, cancel_model.coef_value(COEF_UNIT_NEXT, 3, 2, 2));
    expect_value("W2[2] frozen", 0, cancel_model.coef_value(COEF_UNIT_ECHO, 2, 0, 2));
    expect_value("V3[0][0] without a TX code", 0, cancel_model.coef_value(COEF_UNIT_NEXT, 3, 0, 0));

    // DFE step 1 on pair 0, loads of d[1] and d[2] meeting the updates of symbols 0 and 1
    unity_gain(dfe_model);
    dfe_model.set_slicer_mode(0, int'(SLICER_PAM5));
    dfe_model.set_adapt_ctrl(0, SOFTWARE | (1 << ADAPT_DFE));
    dfe_model.set_adapt_step(0, step_field(ADAPT_DFE, 1));
    dfe_model.load_coef(10, COEF_UNIT_DFE, 0, 0, 0, 1000);
    dfe_model.load_coef(10, COEF_UNIT_DFE, 0, 0, 1, 480000);
    events = '{
        port_event(0, 0, 0, 450),
        port_event(0, 0, 1, 300),
        port_event(1, 0, 0, 300),
        port_event(1, 0, 1, -320)
    };
    step_model(dfe_model, events, 9);
    expect_value("e0[3]", -64, dfe_model.slicer_error(0, 3));
    expect_value("D0[1] load wins", 1000, dfe_model.coef_value(COEF_UNIT_DFE, 0, 0, 0));
    expect_value("clamps pair 0 read in cycle 11", 0, clamp_reads(dfe_model, 0, 11));
    step_model(dfe_model, events, 10);
    expect_value("D0[1] after both symbols", -9240, dfe_model.coef_value(COEF_UNIT_DFE, 0, 0, 0));
    expect_value("D0[2] clamped, then odd", 491487, dfe_model.coef_value(COEF_UNIT_DFE, 0, 0, 1));
    expect_value("D0[3] from the odd symbol", -65536, dfe_model.coef_value(COEF_UNIT_DFE, 0, 0, 2));
    expect_value("clamp units of pair 0 symbol 2", 1 << ADAPT_DFE, dfe_model.clamp_mask(0, 2));
    expect_value("clamps pair 0 read in cycle 12", 1, clamp_reads(dfe_model, 0, 12));
  endtask

  // Counter boundaries, clear and saturation
  task automatic counter_cases();
    bgt_event_counter counter = new();

    $display("smoke: counter cases");

    counter.add(5);
    counter.add(5);
    counter.add(6);
    expect_value("events of cycle 5 read in cycle 5", 0, int'(counter.value(5)));
    expect_value("events of cycle 5 read in cycle 6", 2, int'(counter.value(6)));
    counter.settle(5);
    expect_value("events settled, read in cycle 7", 3, int'(counter.value(7)));

    // Clear in cycle 6 keeps the event of cycle 6
    counter.clear(6);
    expect_value("clear with an event in its cycle", 1, int'(counter.value(7)));

    // Stop at 65535
    for (int index = 0; index < 70000; index++) counter.add(10);
    counter.settle(10);
    expect_value("counter stops at 65535", 65535, int'(counter.value(11)));
    counter.clear(11);
    counter.add(11);
    counter.add(11);
    expect_value("clear of a full counter with two events", 2, int'(counter.value(12)));
    expect_value("events since reset", 70005, int'(counter.total));
  endtask

  `include "bgt_model_smoke_script.svh"
  `include "bgt_model_smoke_units.svh"

  initial begin
    operator_cases();
    model_cases();
    cancel_shift_cases();
    adapt_cases();
    counter_cases();
    schedule_cases();
    status_cases();
    maxwait_cases();
    restart_units_cases();
    timing_cases();
    first_tap_cases();
    freq_limit_cases();
    tap_term_cases();
    coast_rounding_cases();
    overload_coast_cases();
    pipeline_cases();
    failing_coast_cases();
    agc_cases();
    far_end_cases();
    gate_cases();
    gate_register_cases();
    pre_tap_cases();
    polarity_cases();
    polarity_status_cases();
    holdoff_pause_cases();
    negated_pair_cases();
    windup_cases();
    collapse_cases();
    event_count_cases();
    scoreboard_cases();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
