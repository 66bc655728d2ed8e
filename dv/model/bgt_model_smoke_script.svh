// Scripted run of a correct block and its planted faults

// Script of a correct block: loads, counters in traffic and register rules
function automatic void make_script(ref scripted_transfer_t script[$]);
  scripted_transfer_t item;

  script.delete();
  item.strobe = 'hF;
  item.waits = 0;
  item.held_data = 0;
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
  item.held_data = 'h0007_FFDF;
  script.push_back(item);
  item.waits = 0;
  item.held_data = 0;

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

  // Adaptation registers with unused bits set, DFE of every pair adapting with step 0
  item.setup = 84;
  item.write = 1;
  item.address = 'h074;
  item.data = 'hFFF0_7FFF;
  script.push_back(item);
  item.setup = 86;
  item.address = 'h070;
  item.data = 'hFFFF_FE08;
  script.push_back(item);
  item.setup = 88;
  item.write = 0;
  item.data  = 'h8000_0608;
  script.push_back(item);
  item.setup = 90;
  item.address = 'h074;
  item.data = 'h01F0_7FFF;
  script.push_back(item);
  item.setup = 92;
  item.write = 1;
  item.address = 'h020;
  item.data = 'h0003_0000;
  script.push_back(item);
  item.setup = 94;
  item.write = 0;
  item.address = 'h078;
  item.data = 0;
  script.push_back(item);
  item.setup   = 96;
  item.address = 'h0AC;
  item.error   = 1;
  script.push_back(item);
  item.error   = 0;

  // Clamps of symbols 184 and 185 on pair 2, counted in cycle 102
  item.setup   = 98;
  item.address = 'h088;
  script.push_back(item);
  item.setup = 101;
  script.push_back(item);
  item.setup = 102;
  item.data  = 2;
  script.push_back(item);

  // Read d[1] of pair 0 in C1 = 106, between its updates of cycles 105 and 106
  item.setup = 104;
  item.write = 1;
  item.address = 'h02C;
  item.data = 1;
  script.push_back(item);
  item.setup = 106;
  item.address = 'h078;
  item.data = 'hFFFF_FFFF;
  script.push_back(item);
  item.setup = 108;
  item.write = 0;
  item.address = 'h028;
  item.data = 90112;
  script.push_back(item);
  item.setup = 110;
  item.address = 'h078;
  item.data = 'h8000_001F;
  script.push_back(item);
  item.setup = 112;
  item.write = 1;
  item.address = 'h088;
  item.data = 0;
  script.push_back(item);
  item.setup = 114;
  item.write = 0;
  script.push_back(item);
  item.setup   = 116;
  item.address = 'h080;
  script.push_back(item);

  // Frozen from cycle 108, d[1] keeps the result of the update of cycle 107
  item.setup = 118;
  item.write = 1;
  item.address = 'h02C;
  item.data = 1;
  script.push_back(item);
  item.setup = 122;
  item.write = 0;
  item.address = 'h028;
  item.data = 235520;
  script.push_back(item);

  // STICKY holds the overload of pair 2 and the slew limit after the AFE write
  item.setup = 124;
  item.address = 'h07C;
  item.data = 'h0000_0408;
  script.push_back(item);
  item.setup = 126;
  item.write = 1;
  item.data  = 'h0000_0400;
  script.push_back(item);
  item.setup = 128;
  item.write = 0;
  item.data  = 'h0000_0008;
  script.push_back(item);

  // STATUS with the phase command and gain code, MSE held at its reset value in IDLE
  item.setup = 130;
  item.address = 'h008;
  item.data = 'h1505_0000;
  script.push_back(item);
  item.setup = 132;
  item.address = 'h0C0;
  item.data = 'h7FFF_FFFF;
  script.push_back(item);

  // Reset values of the schedule, RETRAIN reads 0, read-only registers refuse writes
  item.setup = 134;
  item.address = 'h140;
  item.data = 'h0F8F_0F30;
  script.push_back(item);
  item.setup = 136;
  item.address = 'h238;
  item.data = 'h0000_641F;
  script.push_back(item);
  item.setup = 138;
  item.address = 'h03C;
  item.data = 0;
  script.push_back(item);
  item.setup   = 140;
  item.write   = 1;
  item.address = 'h0C4;
  item.error   = 1;
  script.push_back(item);
  item.setup   = 142;
  item.address = 'h10C;
  script.push_back(item);
  item.setup = 144;
  item.address = 'h03C;
  item.data = 0;
  item.error = 0;
  script.push_back(item);

  // Writes to 0x01C and to POLARITY are refused
  item.setup   = 146;
  item.write   = 1;
  item.address = 'h01C;
  item.data    = 'h0005_0000;
  item.error   = 1;
  script.push_back(item);
  item.setup   = 148;
  item.write   = 1;
  item.address = 'h0F0;
  item.data    = 0;
  item.error   = 1;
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

  // Sample 185 on pair 2, one below the rail, saturates y[183] to y[185]
  if (cycle == 92) s.adc[2][1] = 510;

  // Errors -62, 44, 44 and -62 on pair 0, symbols 192 to 195, with the reset gain trim of 3.0
  if (cycle == 96) begin
    s.adc[0][0] = 150;
    s.adc[0][1] = 100;
  end
  if (cycle == 97) begin
    s.adc[0][0] = 100;
    s.adc[0][1] = -106;
  end
endfunction

// Loads and settings of the script, as the correct block applies them
function automatic void schedule_shadow(bgt_ref_model shadow);
  shadow.load_coef(7, COEF_UNIT_GAIN, 2, 0, 0, 'h7F_FFFF);
  shadow.load_coef(15, COEF_UNIT_FFE, 2, 0, 2, 'h7F_FFFF);
  shadow.load_coef(19, COEF_UNIT_FFE, 2, 0, 3, 'h7F_FFFF);
  shadow.load_coef(23, COEF_UNIT_FFE, 2, 0, 4, 'h7F_FFFF);
  shadow.load_coef(59, COEF_UNIT_GAIN, 1, 0, 0, -8388608);
  shadow.set_slicer_mode(68, int'(SLICER_RESERVED));
  shadow.set_adapt_step(86, 'h01F0_7FFF);
  shadow.set_adapt_ctrl(88, 'h8000_0608);
  shadow.set_freeze(108, 'h8000_001F);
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
    int phase_step;

    // Outputs of a correct block
    script_inputs(cycle, s);
    s.dac = shadow.dac_port;
    s.soft_symbol = shadow.soft_port;
    s.dec = shadow.dec_port;
    s.valid = shadow.valid_port;
    phase_step = cycle - (fault.phase_cycle == NO_FAULT ? 69 : fault.phase_cycle) + 1;
    if (phase_step > 0 && fault.phase_jump) phase_step = 5;
    s.afe_phase = phase_step < 0 ? 0 : phase_step > 5 ? 5 : phase_step;
    s.afe_gain  = cycle >= (fault.gain_cycle == NO_FAULT ? 68 : fault.gain_cycle) ? 'h15 : 32;
    if (cycle == fault.soft_cycle) s.soft_symbol[2][0]++;
    s.loc_rcvr_status = cycle == fault.status_cycle;

    // APB bus
    s.psel = 0;
    s.penable = 0;
    s.pwrite = 0;
    s.paddr = 0;
    s.pwdata = 0;
    s.pstrb = 0;
    s.prdata = 0;
    s.pready = 1;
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
      s.pready = !s.penable || last;
      if (s.penable && !item.write && !last) s.prdata = item.held_data;
      if (s.penable && last) begin
        s.prdata  = item.write || item.error ? 0 : item.data;
        s.pslverr = item.error;
        if (active == fault.transfer) begin
          s.prdata  = fault.data;
          s.pslverr = fault.error;
        end
      end
    end
    if (cycle == fault.ready_cycle) s.pready = !s.pready;
    if (cycle == fault.data_cycle) s.prdata = fault.data_value;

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
  fault.data_cycle = NO_FAULT;
  fault.data_value = 0;
  fault.gain_cycle = NO_FAULT;
  fault.phase_cycle = NO_FAULT;
  fault.phase_jump = 0;
  fault.status_cycle = NO_FAULT;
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

  // Adaptation registers, clamp counter and reads of adapting taps
  faults.push_back(response_fault("ADAPT_CTRL read back unmasked", 42, 'hFFFF_FE08));
  faults.push_back(response_fault("ADAPT_STEP gain field lost", 43, 'h0000_7FFF));
  faults.push_back(response_fault("offset 0x0AC accepted", 46, 0, 0));
  faults.push_back(response_fault("clamps counted early", 48, 2));
  faults.push_back(response_fault("clamps counted late", 49, 0));
  faults.push_back(response_fault("two clamping symbols counted once", 49, 1));
  faults.push_back(response_fault("adapting tap captured in C0", 52, 0));
  faults.push_back(response_fault("adapting tap captured in C2", 52, 71680));
  faults.push_back(response_fault("FREEZE read back unmasked", 53, 'hFFFF_FFFF));
  faults.push_back(response_fault("clamp counter clear ignored", 55, 2));
  faults.push_back(response_fault("frozen tap still adapting", 58, 145408));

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
  fault = no_fault("PREADY low in an idle cycle");
  fault.errors = 1;
  fault.ready_cycle = 100;
  faults.push_back(fault);
  fault = no_fault("PREADY low in a setup phase");
  fault.errors = 1;
  fault.ready_cycle = 32;
  faults.push_back(fault);
  fault = no_fault("read data in the setup phase");
  fault.errors = 1;
  fault.data_cycle = 32;
  fault.data_value = 3;
  faults.push_back(fault);
  fault = no_fault("PRDATA not zero in an idle cycle");
  fault.errors = 1;
  fault.data_cycle = 100;
  fault.data_value = 'h4247_5402;
  faults.push_back(fault);
  fault = no_fault("PRDATA not zero in the access phase of a write");
  fault.errors = 1;
  fault.data_cycle = 39;
  fault.data_value = 1;
  faults.push_back(fault);
  fault = no_fault("new COEF_RDATA shown while the read waits in C2");
  fault.errors = 1;
  fault.data_cycle = 62;
  fault.data_value = 0;
  faults.push_back(fault);
  fault = no_fault("AFE gain from C2");
  fault.errors = 1;
  fault.gain_cycle = 67;
  faults.push_back(fault);
  fault = no_fault("AFE gain from C4");
  fault.errors = 1;
  fault.gain_cycle = 69;
  faults.push_back(fault);
  fault = no_fault("AFE phase moving from C3");
  fault.errors = 5;
  fault.phase_cycle = 68;
  faults.push_back(fault);
  fault = no_fault("AFE phase jumping to PHASE in C4");
  fault.errors = 4;
  fault.phase_jump = 1;
  faults.push_back(fault);

  // STICKY, STATUS and the averages
  faults.push_back(response_fault("STICKY without the slew limit", 59, 'h0000_0400));
  faults.push_back(response_fault("STICKY clear ignored", 61, 'h0000_0408));
  faults.push_back(response_fault("STATUS without the phase command", 62, 'h1500_0000));
  faults.push_back(response_fault("MSE read as zero", 63, 0));
  faults.push_back(response_fault("SCHED_START reset value lost", 64, 0));
  faults.push_back(response_fault("STEP_CTRL[7] read as its shifts", 65, 'h00A5_214A));
  faults.push_back(response_fault("RETRAIN reads 1", 66, 1));
  faults.push_back(response_fault("write to MSE[1] accepted", 67, 0, 0));
  faults.push_back(response_fault("write to TIMING_PHASE accepted", 68, 0, 0));
  faults.push_back(response_fault("PSLVERR on a RETRAIN write of 0", 69, 0, 1));
  faults.push_back(response_fault("write to 0x01C accepted", 70, 0, 0));
  faults.push_back(response_fault("write to POLARITY[0] accepted", 71, 0, 0));
  fault = no_fault("Loc_rcvr_status high in IDLE");
  fault.errors = 1;
  fault.status_cycle = 100;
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
