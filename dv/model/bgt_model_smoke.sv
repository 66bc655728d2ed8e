// Reference model smoke test

module bgt_model_smoke;

  import bgt_pkg::*;
  import bgt_model_pkg::*;

  localparam int SCRIPT_CYCLES = 90;
  localparam int NO_FAULT = -1;

  // APB transfer of the script, with the response of a correct block
  typedef struct {
    int          setup;
    bit          write;
    int          address;
    int unsigned data;
    int          strobe;
    int          waits;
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
    int          afe_cycle;
    int          soft_cycle;
  } planted_fault_t;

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

  // Script of a correct block: loads, counters in traffic and register rules
  function automatic void make_script(ref scripted_transfer_t script[$]);
    scripted_transfer_t item;

    script.delete();
    item.strobe = 'hF;
    item.waits = 0;
    item.error = 0;

    // Gain trim of pair 2 and FFE taps 2 to 4 at the top of the range
    item.setup = 0;
    item.write = 1;
    item.address = 'h020;
    item.data = 'h0004_2000;
    script.push_back(item);
    item.setup = 2;
    item.address = 'h024;
    item.data = 'h007F_FFFF;
    script.push_back(item);
    item.setup = 4;
    item.address = 'h02C;
    item.data = 2;
    script.push_back(item);

    // BUSY in C2 and low in C3
    item.setup = 6;
    item.write = 0;
    item.data  = 1;
    script.push_back(item);
    item.setup = 8;
    item.data  = 0;
    script.push_back(item);

    item.setup = 10;
    item.write = 1;
    item.address = 'h020;
    item.data = 'h0002_2002;
    script.push_back(item);
    item.setup = 12;
    item.address = 'h02C;
    item.data = 2;
    script.push_back(item);

    // COEF_ADDR written while BUSY
    item.setup = 14;
    item.address = 'h020;
    item.data = 'h0002_2003;
    script.push_back(item);
    item.setup = 16;
    item.address = 'h02C;
    item.data = 2;
    script.push_back(item);
    item.setup = 18;
    item.address = 'h020;
    item.data = 'h0002_2004;
    script.push_back(item);
    item.setup = 20;
    item.address = 'h02C;
    item.data = 2;
    script.push_back(item);

    // READ held one cycle, then COEF_RDATA held one cycle
    item.setup = 22;
    item.data  = 1;
    item.waits = 1;
    script.push_back(item);
    item.setup = 25;
    item.write = 0;
    item.address = 'h028;
    item.data = 'h0007_FFDF;
    script.push_back(item);
    item.waits = 0;

    // Counters read and cleared next to their counting cycles
    item.setup = 28;
    item.address = 'h04C;
    item.data = 0;
    script.push_back(item);
    item.setup = 30;
    item.address = 'h030;
    item.data = 0;
    script.push_back(item);
    item.setup = 32;
    item.address = 'h04C;
    item.data = 3;
    script.push_back(item);
    item.setup = 34;
    item.address = 'h030;
    item.data = 2;
    script.push_back(item);
    item.setup = 36;
    item.address = 'h058;
    item.data = 0;
    script.push_back(item);
    item.setup = 38;
    item.write = 1;
    item.address = 'h068;
    item.data = 'hFFFF_FFFF;
    script.push_back(item);
    item.setup = 40;
    item.address = 'h058;
    item.data = 0;
    script.push_back(item);
    item.setup = 42;
    item.write = 0;
    item.address = 'h068;
    item.data = 5;
    script.push_back(item);
    item.setup = 44;
    item.address = 'h058;
    item.data = 0;
    script.push_back(item);
    item.setup = 46;
    item.address = 'h030;
    item.data = 3;
    script.push_back(item);
    item.setup = 48;
    item.write = 1;
    item.address = 'h04C;
    item.data = 0;
    script.push_back(item);
    item.setup = 50;
    item.write = 0;
    item.data  = 1;
    script.push_back(item);

    // Negative gain trim of pair 1, read back
    item.setup = 52;
    item.write = 1;
    item.address = 'h020;
    item.data = 'h0004_1000;
    script.push_back(item);
    item.setup = 54;
    item.address = 'h024;
    item.data = 'h0080_0000;
    script.push_back(item);
    item.setup = 56;
    item.address = 'h02C;
    item.data = 2;
    script.push_back(item);
    item.setup = 58;
    item.data  = 1;
    item.waits = 1;
    script.push_back(item);
    item.setup = 61;
    item.write = 0;
    item.address = 'h028;
    item.data = 0;
    script.push_back(item);
    item.waits = 0;

    // AFE, reserved slicer mode and refused transfers
    item.setup = 64;
    item.write = 1;
    item.address = 'h00C;
    item.data = 'h1505;
    script.push_back(item);
    item.setup = 66;
    item.address = 'h004;
    item.data = 3;
    script.push_back(item);
    item.setup = 68;
    item.write = 0;
    script.push_back(item);
    item.setup = 70;
    item.write = 1;
    item.address = 'h02C;
    item.data = 1;
    item.strobe = 'h7;
    item.error = 1;
    script.push_back(item);
    item.setup = 72;
    item.address = 'h020;
    item.data = 'h0005_0000;
    item.strobe = 'hF;
    item.error = 0;
    script.push_back(item);
    item.setup = 74;
    item.address = 'h02C;
    item.data = 2;
    item.error = 1;
    script.push_back(item);
    item.setup = 76;
    item.write = 0;
    item.data  = 0;
    item.error = 0;
    script.push_back(item);
    item.setup   = 78;
    item.write   = 1;
    item.address = 'h000;
    item.error   = 1;
    script.push_back(item);
    item.setup   = 80;
    item.write   = 0;
    item.address = 'h01C;
    script.push_back(item);
    item.setup = 82;
    item.address = 'h00C;
    item.data = 'h1505;
    item.error = 0;
    script.push_back(item);
  endfunction

  // Port inputs of one cycle of the script
  function automatic void script_inputs(int cycle, ref bgt_port_sample_t s);
    foreach (s.adc[pair, lane]) begin
      s.adc[pair][lane] = 0;
      s.tx[pair][lane]  = 0;
    end
    s.role  = 0;
    s.phase = int'(PHASE_IDLE);

    // Full-scale burst on pair 2, symbols 60 to 64
    if (cycle == 30 || cycle == 31) begin
      s.adc[2][0] = 511;
      s.adc[2][1] = 511;
    end
    if (cycle == 32) s.adc[2][0] = 511;

    // Illegal TX codes, counted in cycles 29, 32 and 49
    if (cycle == 28) begin
      s.tx[3][0] = 3;
      s.tx[3][1] = -4;
    end
    if (cycle == 31) s.tx[3][1] = -3;
    if (cycle == 48) s.tx[3][0] = 3;

    // Illegal phase codes, counted in cycles 31, 34, 35 and 47
    if (cycle == 30) s.phase = 6;
    if (cycle == 33) s.phase = 7;
    if (cycle == 34) s.phase = 5;
    if (cycle == 46) s.phase = 4;
  endfunction

  // Loads and settings of the script, as the correct block applies them
  function automatic void schedule_shadow(bgt_ref_model shadow);
    shadow.load_coef(7, COEF_UNIT_GAIN, 2, 0, 0, 'h7F_FFFF);
    shadow.load_coef(15, COEF_UNIT_FFE, 2, 0, 2, 'h7F_FFFF);
    shadow.load_coef(19, COEF_UNIT_FFE, 2, 0, 3, 'h7F_FFFF);
    shadow.load_coef(23, COEF_UNIT_FFE, 2, 0, 4, 'h7F_FFFF);
    shadow.load_coef(59, COEF_UNIT_GAIN, 1, 0, 0, -8388608);
    shadow.set_slicer_mode(68, int'(SLICER_RESERVED));
  endfunction

  // Feed one scripted run to a fresh scoreboard and return its error count
  function automatic int run_script(planted_fault_t fault, int verbose);
    bgt_scoreboard      scoreboard = new($sformatf("smoke_scoreboard %s", fault.name));
    bgt_ref_model       shadow = new();
    scripted_transfer_t script                                                         [$];
    bgt_port_sample_t   s;
    int                 active;

    make_script(script);
    schedule_shadow(shadow);
    scoreboard.set_verbose(verbose);

    // Reset and release
    s.rst_n = 0;
    script_inputs(-1, s);
    foreach (s.dac[pair, lane]) begin
      s.dac[pair][lane] = 0;
      s.soft_symbol[pair][lane] = 0;
      s.dec[pair][lane] = 0;
    end
    s.valid = 0;
    s.afe_phase = 0;
    s.afe_gain = 32;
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
    for (int index = 0; index < 5; index++) begin
      s.rst_n = index >= 3;
      scoreboard.sample(s);
    end

    active = 0;
    for (int cycle = 0; cycle < SCRIPT_CYCLES; cycle++) begin
      bit new_afe;

      // Outputs of a correct block
      script_inputs(cycle, s);
      s.dac = shadow.dac_port;
      s.soft_symbol = shadow.soft_port;
      s.dec = shadow.dec_port;
      s.valid = shadow.valid_port;
      new_afe = cycle >= (fault.afe_cycle == NO_FAULT ? 67 : fault.afe_cycle);
      s.afe_phase = new_afe ? 5 : 0;
      s.afe_gain = new_afe ? 'h15 : 32;
      if (cycle == fault.soft_cycle) s.soft_symbol[2][0]++;

      // APB bus
      s.psel = 0;
      s.penable = 0;
      s.pwrite = 0;
      s.paddr = 0;
      s.pwdata = 0;
      s.pstrb = 0;
      s.prdata = 0;
      s.pready = 0;
      s.pslverr = 0;
      while (active < script.size() && cycle > script[active].setup + 1 + script[active].waits) begin
        active++;
      end
      if (active < script.size() && cycle >= script[active].setup) begin
        scripted_transfer_t item = script[active];
        bit last = cycle == item.setup + 1 + item.waits;
        s.psel = 1;
        s.penable = cycle > item.setup;
        s.pwrite = item.write;
        s.paddr = item.address;
        s.pwdata = item.write ? item.data : 'hA5A5_5A5A;
        s.pstrb = item.write ? item.strobe : 0;
        s.pready = s.penable && last;
        if (s.pready) begin
          s.prdata  = item.write || item.error ? 0 : item.data;
          s.pslverr = item.error;
          if (active == fault.transfer) begin
            s.prdata  = fault.data;
            s.pslverr = fault.error;
          end
        end
      end
      if (cycle == fault.ready_cycle) s.pready = !s.pready;

      scoreboard.sample(s);
      shadow.step(s.adc, s.tx, s.phase, s.role);
    end
    scoreboard.report();
    return int'(scoreboard.error_count());
  endfunction

  function automatic planted_fault_t no_fault(string name);
    planted_fault_t fault;
    fault.name = name;
    fault.errors = 0;
    fault.transfer = NO_FAULT;
    fault.data = 0;
    fault.error = 0;
    fault.ready_cycle = NO_FAULT;
    fault.afe_cycle = NO_FAULT;
    fault.soft_cycle = NO_FAULT;
    return fault;
  endfunction

  function automatic planted_fault_t response_fault(string name, int transfer, int unsigned data,
                                                    bit error = 0);
    planted_fault_t fault = no_fault(name);
    fault.errors = 1;
    fault.transfer = transfer;
    fault.data = data;
    fault.error = error;
    return fault;
  endfunction

  // Drive the scoreboard with a correct scripted block, then with one planted fault at a time
  task automatic scoreboard_cases();
    planted_fault_t faults[$];
    planted_fault_t fault;

    $display("smoke: scoreboard cases");
    expect_value("scoreboard errors on the correct script", 0, run_script(no_fault("clean"), 1));

    // Counters one cycle early or late, and the clear rule
    faults.push_back(response_fault("illegal TX counted early", 13, 2));
    faults.push_back(response_fault("illegal TX counted late", 15, 2));
    faults.push_back(response_fault("illegal phase counted early", 14, 1));
    faults.push_back(response_fault("illegal phase counted late", 16, 1));
    faults.push_back(response_fault("FFE saturation counted early", 17, 2));
    faults.push_back(response_fault("sum saturation counted early", 20, 3));
    faults.push_back(response_fault("sum saturation counted late", 20, 7));
    faults.push_back(response_fault("illegal phase counted in its port cycle", 22, 4));
    faults.push_back(response_fault("clear loses the events of its cycle", 24, 0));
    faults.push_back(response_fault("clear keeps older events", 21, 3));

    // Coefficient commands and register rules
    faults.push_back(response_fault("BUSY low in C2", 3, 0));
    faults.push_back(response_fault("BUSY still high after C3", 4, 1));
    faults.push_back(response_fault("FFE load not clamped", 12, 'h007F_FFFF));
    faults.push_back(response_fault("negative gain trim loaded as the maximum", 29, 'h000F_FFF7));
    faults.push_back(response_fault("SLICER_MODE 3 read back as 0", 32, 0));
    faults.push_back(response_fault("partial strobe on COEF_CMD accepted", 33, 0, 0));
    faults.push_back(response_fault("COEF_CMD with no coefficient accepted", 35, 0, 0));
    faults.push_back(response_fault("PSLVERR on a legal write", 34, 0, 1));
    faults.push_back(response_fault("read outside the map accepted", 38, 0, 0));

    // Wait states, AFE outputs and the RX port
    fault = no_fault("no wait state on COEF_RDATA while BUSY");
    fault.errors = 1;
    fault.ready_cycle = 26;
    faults.push_back(fault);
    fault = no_fault("wait state on COEF_RDATA in C3");
    fault.errors = 1;
    fault.ready_cycle = 27;
    faults.push_back(fault);
    fault = no_fault("wait state on a read of AFE");
    fault.errors = 1;
    fault.ready_cycle = 83;
    faults.push_back(fault);
    fault = no_fault("AFE outputs from C1");
    fault.errors = 2;
    fault.afe_cycle = 66;
    faults.push_back(fault);
    fault = no_fault("AFE outputs from C3");
    fault.errors = 2;
    fault.afe_cycle = 68;
    faults.push_back(fault);
    fault = no_fault("soft symbol off by one");
    fault.errors = 1;
    fault.soft_cycle = 45;
    faults.push_back(fault);

    foreach (faults[index]) begin
      $display("smoke: planted fault: %s", faults[index].name);
      expect_value($sformatf("scoreboard errors, %s", faults[index].name), faults[index].errors,
                   run_script(faults[index], 0));
    end
  endtask

  initial begin
    model_cases();
    counter_cases();
    scoreboard_cases();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
