// Reference model smoke test

module bgt_model_smoke;

  import bgt_pkg::*;
  import bgt_model_pkg::*;

  localparam int unsigned ID_WORD = 'h4247_5401;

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

  // Run the model with hand-computed stimulus and compare chosen nodes
  task automatic model_cases();
    bgt_ref_model model = new();
    int           adc[4][2];
    int           tx[4][2];
    int           dac_seen[40][4][2];
    int           soft_seen[40][4][2];
    int           dec_seen[40][4][2];
    bit           valid_seen[40];
    int unsigned  low;
    int unsigned  high;

    $display("smoke: model cases");

    // Schedule loads and settings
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
        tx[pair][lane] = 0;
      end
      if (cycle == 0) begin
        adc[0][0] = 256;
        tx[0][0] = 1;
        tx[0][1] = -2;
        tx[1][0] = 3;
        adc[2][0] = 511;
        adc[2][1] = 256;
      end
      if (cycle == 1) adc[1][0] = 100;
      if (cycle <= 2) adc[3][0] = 511;
      if (cycle <= 1) adc[3][1] = 511;
      model.step(adc, tx, phase, cycle == 0);
      dac_seen[cycle+1] = model.dac_port;
      soft_seen[cycle+1] = model.soft_port;
      dec_seen[cycle+1] = model.dec_port;
      valid_seen[cycle+1] = model.valid_port;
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

    // Held phase, role and events
    expect_value("held phase", int'(PHASE_TRAINING), model.phase_held);
    expect_value("held role", 1, model.role_held);
    model.counter_bounds(COUNT_ILLEGAL_TX, 1, 30, low, high);
    expect_value("illegal TX pair 1 low", 1, int'(low));
    expect_value("illegal TX pair 1 high", 1, int'(high));
    model.counter_bounds(COUNT_ILLEGAL_PHASE, 0, 30, low, high);
    expect_value("illegal phase high", 1, int'(high));
    expect_value("FFE saturations pair 3", 3, int'(model.event_total(COUNT_FFE_SAT, 3)));
    expect_value("sum saturations pair 3", 5, int'(model.event_total(COUNT_SUM_SAT, 3)));
    expect_value("sum saturations pair 0", 0, int'(model.event_total(COUNT_SUM_SAT, 0)));
    expect_value("clamped FFE tap", 524255, model.coef_value(COEF_UNIT_FFE, 3, 0, 0));
    expect_value("clamped gain trim", 1048567, model.coef_value(COEF_UNIT_GAIN, 3, 0, 0));
  endtask

  // Port sample of a quiet DUT
  function automatic bgt_port_sample_t quiet_sample(bit rst_n, int afe_phase, int afe_gain);
    bgt_port_sample_t s;
    s.rst_n = rst_n;
    foreach (s.adc[pair, lane]) begin
      s.adc[pair][lane] = 0;
      s.tx[pair][lane] = 0;
      s.dac[pair][lane] = 0;
      s.soft_symbol[pair][lane] = 0;
      s.dec[pair][lane] = 0;
    end
    s.valid = 0;
    s.afe_phase = afe_phase;
    s.afe_gain = afe_gain;
    s.role = 0;
    s.phase = 0;
    s.loc_rcvr_status = 0;
    s.psel = 0;
    s.penable = 0;
    s.pwrite = 0;
    s.paddr = 0;
    s.pwdata = 0;
    s.pstrb = 0;
    s.prdata = 0;
    s.pready = 0;
    s.pslverr = 0;
    return s;
  endfunction

  // Drive the scoreboard with a scripted quiet DUT and two planted faults
  task automatic scoreboard_cases();
    bgt_scoreboard    scoreboard = new("smoke_scoreboard");
    bgt_port_sample_t s;
    int unsigned      low;
    int unsigned      high;

    $display("smoke: scoreboard cases");
    scoreboard.set_verbose(1);

    // Expect two errors from the faults planted in cycles 25 and 33
    $display("smoke: the scoreboard must report exactly two planted errors");

    // Reset and release
    for (int index = 0; index < 3; index++) scoreboard.sample(quiet_sample(0, 0, 32));
    for (int index = 0; index < 2; index++) scoreboard.sample(quiet_sample(1, 0, 32));

    for (int cycle = 0; cycle < 40; cycle++) begin
      bit afe_new = cycle >= 7;
      s = quiet_sample(1, afe_new ? 5 : 0, afe_new ? 'h15 : 32);
      s.valid = cycle >= RX_LATENCY;
      s.psel = 1;
      s.pready = 1;
      s.pstrb = 'hF;
      case (cycle)
        2, 3: s.paddr = 'h000;
        4, 5: begin
          s.pwrite = 1;
          s.paddr = 'h00C;
          s.pwdata = 'h1505;
        end
        8, 9: begin
          s.pwrite = 1;
          s.paddr = 'h020;
          s.pwdata = 'h3_0000;
        end
        10, 11: begin
          s.pwrite = 1;
          s.paddr = 'h024;
          s.pwdata = 32768;
        end
        12, 13: begin
          s.pwrite = 1;
          s.paddr = 'h02C;
          s.pwdata = 2;
        end
        14, 15: begin
          s.paddr = 'h02C;
          s.prdata = {31'b0, cycle == 15};
        end
        16, 17: begin
          s.pwrite = 1;
          s.paddr = 'h02C;
          s.pwdata = 1;
        end
        18, 19, 20: begin
          s.paddr = 'h028;
          s.pready = cycle != 19;
          s.prdata = cycle == 20 ? 32768 : 0;
        end
        24, 25: begin
          s.paddr = 'h000;
          s.prdata = cycle == 25 ? 'h1234 : 0;
        end
        26, 27: begin
          s.pwrite = 1;
          s.paddr = 'h008;
          s.pslverr = cycle == 27;
        end
        30, 31: begin
          s.paddr = 'h044;
          s.prdata = {31'b0, cycle == 31};
        end
        default: begin
          s.psel = 0;
          s.pready = 0;
          s.pstrb = 0;
        end
      endcase
      s.penable = s.psel && cycle % 2 == 1;
      if (s.paddr == 'h028 && cycle >= 19) s.penable = 1;
      if (cycle == 3) s.prdata = ID_WORD;
      if (cycle == 20) s.tx[1][1] = 3;
      if (cycle == 33) s.soft_symbol[0][0] = 1;
      scoreboard.sample(s);
    end
    scoreboard.report();

    expect_value("scoreboard planted errors", 2, int'(scoreboard.error_count()));
    expect_value("loaded DFE tap", 32768, scoreboard.model().coef_value(COEF_UNIT_DFE, 0, 0, 0));
    scoreboard.model().counter_bounds(COUNT_ILLEGAL_TX, 1, 40, low, high);
    expect_value("illegal TX pair 1 low", 1, int'(low));
    expect_value("illegal TX pair 1 high", 1, int'(high));
    expect_value("scoreboard checks made", 1, int'(scoreboard.check_count() > 500));
  endtask

  initial begin
    model_cases();
    scoreboard_cases();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
