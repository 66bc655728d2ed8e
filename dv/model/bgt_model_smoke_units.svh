// Directed cases of the sequencer, timing loop and gain loop

typedef struct {
  int cycle;
  int phase;
  bit role;
} phase_change_t;

function automatic phase_change_t phase_from(int cycle, phase_e phase, bit role = 0);
  phase_change_t change;
  change.cycle = cycle;
  change.phase = int'(phase);
  change.role  = role;
  return change;
endfunction

// Step the model through last_cycle with the listed phases and port inputs
function automatic void drive(bgt_ref_model model, phase_change_t phases[$], port_event_t events[$],
                              int last_cycle);
  int adc[4][2];
  int tx [4][2];
  while (model.cycle <= last_cycle) begin
    int phase = int'(PHASE_IDLE);
    bit role = 0;
    foreach (phases[index]) begin
      if (phases[index].cycle <= model.cycle) begin
        phase = phases[index].phase;
        role  = phases[index].role;
      end
    end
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
    model.step(adc, tx, phase, role);
  end
endfunction

// Register read that completes in read_cycle
function automatic int unsigned read_at(bgt_ref_model model, phase_change_t phases[$],
                                        port_event_t events[$], int read_cycle, int offset);
  drive(model, phases, events, read_cycle - 1);
  model.begin_cycle();
  return model.read_register(offset, read_cycle);
endfunction

function automatic int status_step(int unsigned status);
  return int'((status >> 4) & 'hF);
endfunction

// Schedule stepping from SILENT, gain-loop step and its compensation 9 cycles later
task automatic schedule_cases();
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: schedule cases");
  model.set_register(0, ADDR_STEP_CTRL, 'h0001_0020);
  phases = '{phase_from(0, PHASE_IDLE), phase_from(5, PHASE_SILENT)};
  events = '{};

  expect_value("STATUS in the first SILENT cycle", 'h2000_0001, int'(read_at(
               model, phases, events, 6, ADDR_STATUS)));
  expect_value("MSE[0] after the restart", 'h7FFF_FFFF, int'(read_at(
               model, phases, events, 7, ADDR_MSE)));
  expect_value("MSE[0] after one cycle of zero errors", 2143291391, int'(read_at(
               model, phases, events, 8, ADDR_MSE)));
  drive(model, phases, events, 255);
  expect_value("gain code on the port in cycle 256", 32, model.afe_gain_port);
  drive(model, phases, events, 256);
  expect_value("gain code on the port in cycle 257 after a step up", 33, model.afe_gain_port);
  expect_value("STATUS in the last cycle of step 0", 'h2100_0001, int'(read_at(
               model, phases, events, 263, ADDR_STATUS)));
  expect_value("gain trim before the compensation", 196608, model.coef_value(COEF_UNIT_GAIN, 2, 0, 0
               ));
  expect_value("STATUS in the first cycle of step 1", 'h2100_0011, int'(read_at(
               model, phases, events, 264, ADDR_STATUS)));
  drive(model, phases, events, 264);
  expect_value("gain trim compensated in cycle 264", 188271, model.coef_value(
               COEF_UNIT_GAIN, 2, 0, 0));
endtask

// Loc_rcvr_status, retrain command, overload and cold and warm restarts in DATA
task automatic status_cases();
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int unsigned mse_early;

  $display("smoke: status cases");
  model.set_register(0, ADDR_STEP_CTRL + 8 * 15, 'h0000_2000);
  model.set_register(0, ADDR_SIGNAL_PAM5, 0);
  model.set_register(0, ADDR_MSE_OK_PAM5, 'h7FFF_FFFF);
  model.set_register(0, ADDR_MSE_FAIL_PAM5, 'h7FFF_FFFF);
  model.set_register(0, ADDR_STATUS_HOLD, 'h0001_0004);
  model.set_register(0, ADDR_TIMERS, 'h0400_0001);
  model.set_register(0, ADDR_HOLD_TIMES, 'h000A_0100);
  model.set_register(0, ADDR_FFE_MAIN_INIT, 'h3_0000);
  model.set_register(0, ADDR_GAIN_INIT, 'h8000);
  model.load_coef(10, COEF_UNIT_ECHO, 1, 0, 5, 1000);
  phases = '{
      phase_from(0, PHASE_IDLE),
      phase_from(2, PHASE_DATA),
      phase_from(580, PHASE_IDLE),
      phase_from(600, PHASE_DATA),
      phase_from(620, PHASE_IDLE)
  };

  // Drive 400 on every pair so that A_pol is positive, with step 15 adapting nothing
  // The decisions are constant, so the detector sums stay 0 and the timing checks hold.
  constant_input(events, '{default: '{default: 400}}, 625);
  events.push_back(port_event(540, 1, 0, 511));
  events.push_back(port_event(550, 1, 1, -512));

  // OK once minwait has elapsed in cycle 259
  drive(model, phases, events, 258);
  expect_value("status held in cycle 259", 0, int'(model.loc_rcvr_status()));
  drive(model, phases, events, 259);
  expect_value("status held in cycle 260", 1, int'(model.loc_rcvr_status()));

  // Retrain written in cycle 270 acts at the end of 271
  model.write_register(270, ADDR_RETRAIN, 1);
  drive(model, phases, events, 270);
  expect_value("status before the retrain", 1, int'(model.loc_rcvr_status()));
  expect_value("echo tap before the retrain", 1000, model.coef_value(COEF_UNIT_ECHO, 1, 0, 5));
  expect_value("CNT_RETRAIN read in cycle 271", 0, int'(read_at(
               model, phases, events, 271, ADDR_CNT_RETRAIN)));
  drive(model, phases, events, 271);
  expect_value("status after the retrain", 0, int'(model.loc_rcvr_status()));
  expect_value("echo tap reinitialized", 0, model.coef_value(COEF_UNIT_ECHO, 1, 0, 5));
  expect_value("FFE main tap from FFE_MAIN_INIT", 196608, model.coef_value(
               COEF_UNIT_FFE, 0, 0, FFE_CURSOR));
  expect_value("gain trim from GAIN_INIT", 32768, model.coef_value(COEF_UNIT_GAIN, 3, 0, 0));
  expect_value("CNT_RETRAIN read in cycle 272", 1, int'(read_at(
               model, phases, events, 272, ADDR_CNT_RETRAIN)));

  // AFE write in cycle 300: code from C3, command moving from C4
  model.write_register(300, ADDR_AFE, 'h0000_2803);
  drive(model, phases, events, 301);
  expect_value("gain code on the port in C2", 32, model.afe_gain_port);
  expect_value("TIMING_PHASE in C2", 196608, int'(read_at(
               model, phases, events, 302, ADDR_TIMING_PHASE)));
  drive(model, phases, events, 302);
  expect_value("gain code on the port in C3", 40, model.afe_gain_port);
  expect_value("phase command on the port in C3", 0, model.afe_phase_port);
  drive(model, phases, events, 303);
  expect_value("phase command on the port in C4", 1, model.afe_phase_port);
  expect_value("CNT_TIMING_LIMIT read in cycle 304", 1, int'(read_at(
               model, phases, events, 304, ADDR_CNT_TIMING_LIMIT)));
  expect_value("CNT_TIMING_LIMIT read in cycle 305", 2, int'(read_at(
               model, phases, events, 305, ADDR_CNT_TIMING_LIMIT)));
  drive(model, phases, events, 305);
  expect_value("phase command on the port in cycle 306", 3, model.afe_phase_port);
  expect_value("STICKY with RETRAIN and TIMING_LIMIT", 'h0A, int'(read_at(
               model, phases, events, 306, ADDR_STICKY)));

  // OK again 256 cycles after the retrain
  drive(model, phases, events, 527);
  expect_value("status held in cycle 528", 0, int'(model.loc_rcvr_status()));
  drive(model, phases, events, 528);
  expect_value("status held in cycle 529", 1, int'(model.loc_rcvr_status()));

  // Rail samples of pair 1 in cycles 540 and 550 hold it off in cycles 547 to 571
  expect_value("HOLDOFF read in cycle 546", 0, int'(read_at(model, phases, events, 546, ADDR_STATUS
               ) >> 12) & 'hF);
  expect_value("HOLDOFF read in cycle 547", 2, int'(read_at(model, phases, events, 547, ADDR_STATUS
               ) >> 12) & 'hF);
  expect_value("CNT_OVERLOAD[1] read in cycle 547", 0, int'(read_at(
               model, phases, events, 547, ADDR_CNT_OVERLOAD + 4)));
  expect_value("CNT_OVERLOAD[1] read in cycle 548", 1, int'(read_at(
               model, phases, events, 548, ADDR_CNT_OVERLOAD + 4)));
  mse_early = read_at(model, phases, events, 549, ADDR_MSE + 4);

  // Overloaded for 10 cycles in cycle 556, a drop in DATA
  drive(model, phases, events, 555);
  expect_value("status held in cycle 556", 1, int'(model.loc_rcvr_status()));
  expect_value("CNT_RETRAIN read in cycle 556", 1, int'(read_at(
               model, phases, events, 556, ADDR_CNT_RETRAIN)));
  drive(model, phases, events, 556);
  expect_value("status dropped by the overload", 0, int'(model.loc_rcvr_status()));
  expect_value("CNT_RETRAIN read in cycle 557", 2, int'(read_at(
               model, phases, events, 557, ADDR_CNT_RETRAIN)));
  expect_value("MSE[1] held during the hold-off", int'(mse_early), int'(read_at(
               model, phases, events, 560, ADDR_MSE + 4)));
  expect_value("HOLDOFF read in cycle 571", 2, int'(read_at(model, phases, events, 571, ADDR_STATUS
               ) >> 12) & 'hF);
  expect_value("HOLDOFF read in cycle 572", 0, int'(read_at(model, phases, events, 572, ADDR_STATUS
               ) >> 12) & 'hF);

  // Cold restart at the end of the first IDLE cycle 581
  model.load_coef(576, COEF_UNIT_DFE, 2, 0, 7, 2000);
  drive(model, phases, events, 580);
  expect_value("DFE tap before IDLE", 2000, model.coef_value(COEF_UNIT_DFE, 2, 0, 7));
  drive(model, phases, events, 581);
  expect_value("DFE tap after the cold restart", 0, model.coef_value(COEF_UNIT_DFE, 2, 0, 7));
  expect_value("status forced in IDLE", 0, int'(model.loc_rcvr_status()));
  expect_value("CNT_RETRAIN after IDLE", 2, int'(read_at(
               model, phases, events, 590, ADDR_CNT_RETRAIN)));

  // Warm restart keeps the coefficients and the gain code
  model.set_register(591, ADDR_CTRL, 'h10);
  model.load_coef(610, COEF_UNIT_DFE, 2, 0, 7, 3000);
  drive(model, phases, events, 625);
  expect_value("DFE tap after a warm restart", 3000, model.coef_value(COEF_UNIT_DFE, 2, 0, 7));
endtask

// Maxwait expiries in SILENT and TRAINING
task automatic maxwait_cases();
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: maxwait cases");
  model.set_register(0, ADDR_TIMERS, 'h0001_0000);
  model.set_register(0, ADDR_STEP_CTRL, 0);
  model.set_register(0, ADDR_FREEZE, 1 << ADAPT_NEXT);
  model.load_coef(10, COEF_UNIT_ECHO, 2, 0, 3, 5000);
  model.load_coef(10, COEF_UNIT_NEXT, 2, 1, 4, 6000);
  phases = '{
      phase_from(0, PHASE_IDLE),
      phase_from(2, PHASE_SILENT),
      phase_from(600, PHASE_TRAINING)
  };
  events = '{};

  expect_value("STEP after the zero-length step 0", 1, status_step(
               read_at(model, phases, events, 5, ADDR_STATUS)));
  expect_value("CNT_MAXWAIT read in cycle 260", 0, int'(read_at(
               model, phases, events, 260, ADDR_CNT_MAXWAIT)));
  expect_value("STEP restarted by the expiry", 0, status_step(
               read_at(model, phases, events, 261, ADDR_STATUS)));
  expect_value("MSE[0] restarted by the expiry", 'h7FFF_FFFF, int'(read_at(
               model, phases, events, 261, ADDR_MSE)));
  expect_value("CNT_MAXWAIT read in cycle 261", 1, int'(read_at(
               model, phases, events, 261, ADDR_CNT_MAXWAIT)));
  expect_value("STEP after the restart", 1, status_step(
               read_at(model, phases, events, 262, ADDR_STATUS)));
  expect_value("STICKY.MAXWAIT", 1, int'(read_at(model, phases, events, 263, ADDR_STICKY)));
  expect_value("echo tap kept in SILENT", 5000, model.coef_value(COEF_UNIT_ECHO, 2, 0, 3));
  expect_value("CNT_MAXWAIT read in cycle 517", 1, int'(read_at(
               model, phases, events, 517, ADDR_CNT_MAXWAIT)));
  expect_value("CNT_MAXWAIT read in cycle 518", 2, int'(read_at(
               model, phases, events, 518, ADDR_CNT_MAXWAIT)));

  // TRAINING from cycle 601 expires in cycle 858 and reinitializes the unfrozen units
  drive(model, phases, events, 857);
  expect_value("echo tap before the TRAINING expiry", 5000, model.coef_value(COEF_UNIT_ECHO, 2, 0, 3
               ));
  drive(model, phases, events, 858);
  expect_value("echo tap after the TRAINING expiry", 0, model.coef_value(COEF_UNIT_ECHO, 2, 0, 3));
  expect_value("frozen NEXT tap kept", 6000, model.coef_value(COEF_UNIT_NEXT, 2, 1, 4));
  expect_value("CNT_MAXWAIT read in cycle 860", 3, int'(read_at(
               model, phases, events, 860, ADDR_CNT_MAXWAIT)));
endtask

// Nonzero taps of every unit of pair 2, loaded in cycle 10
function automatic void load_every_unit(bgt_ref_model model);
  model.load_coef(10, COEF_UNIT_ECHO, 2, 0, 3, 5000);
  model.load_coef(10, COEF_UNIT_NEXT, 2, 1, 4, 6000);
  model.load_coef(10, COEF_UNIT_FFE, 2, 0, FFE_CURSOR + 1, 640);
  model.load_coef(10, COEF_UNIT_FFE, 2, 0, FFE_CURSOR - 1, 700);
  model.load_coef(10, COEF_UNIT_DFE, 2, 0, 7, 2000);
  model.load_coef(10, COEF_UNIT_GAIN, 2, 0, 0, 65536);
endfunction

// Units of pair 2 that still hold their loaded tap, one bit per adapt_unit_e
function automatic int loaded_units(bgt_ref_model model);
  return int'(model.coef_value(COEF_UNIT_ECHO, 2, 0, 3) == 5000) << ADAPT_ECHO |
      int'(model.coef_value(COEF_UNIT_NEXT, 2, 1, 4) == 6000) << ADAPT_NEXT |
      int'(model.coef_value(COEF_UNIT_FFE, 2, 0, FFE_CURSOR + 1) == 640 &&
           model.coef_value(COEF_UNIT_FFE, 2, 0, FFE_CURSOR - 1) == 700) << ADAPT_FFE |
      int'(model.coef_value(COEF_UNIT_DFE, 2, 0, 7) == 2000) << ADAPT_DFE |
      int'(model.coef_value(COEF_UNIT_GAIN, 2, 0, 0) == 65536) << ADAPT_GAIN;
endfunction

// Units of pair 2 back at their initial values
function automatic int initial_units(bgt_ref_model model);
  return int'(model.coef_value(COEF_UNIT_ECHO, 2, 0, 3) == 0) << ADAPT_ECHO |
      int'(model.coef_value(COEF_UNIT_NEXT, 2, 1, 4) == 0) << ADAPT_NEXT |
      int'(model.coef_value(COEF_UNIT_FFE, 2, 0, FFE_CURSOR + 1) == 0 &&
           model.coef_value(COEF_UNIT_FFE, 2, 0, FFE_CURSOR - 1) == 0) << ADAPT_FFE |
      int'(model.coef_value(COEF_UNIT_DFE, 2, 0, 7) == 0) << ADAPT_DFE |
      int'(model.coef_value(COEF_UNIT_GAIN, 2, 0, 0) == 196608) << ADAPT_GAIN;
endfunction

// Restart by a maxwait expiry or a RETRAIN write, with nothing adapting
task automatic restart_units_case(string what, phase_e phase, bit role, bit expiry, int kept);
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int restart_cycle = expiry ? 260 : 21;

  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0000);
  if (expiry) model.set_register(0, ADDR_TIMERS, 'h0001_0000);
  else model.write_register(20, ADDR_RETRAIN, 1);
  load_every_unit(model);
  phases = '{phase_from(0, PHASE_IDLE, role), phase_from(2, phase, role)};
  events = '{};

  drive(model, phases, events, restart_cycle - 1);
  expect_value({what, ", units loaded before"}, 'h1F, loaded_units(model));
  drive(model, phases, events, restart_cycle);
  expect_value({what, ", units kept"}, kept, loaded_units(model));
  expect_value({what, ", units reinitialized"}, 'h1F & ~kept, initial_units(model));
  expect_value({what, ", CNT_MAXWAIT"}, int'(expiry), int'(read_at(
               model, phases, events, restart_cycle + 2, ADDR_CNT_MAXWAIT)));
endtask

// The follower keeps its FFE, DFE and gain trim over TRAINING restarts
task automatic restart_units_cases();
  int equalizer = 1 << ADAPT_FFE | 1 << ADAPT_DFE | 1 << ADAPT_GAIN;

  $display("smoke: restart unit cases");
  restart_units_case("follower expiry in TRAINING", PHASE_TRAINING, 0, 1, equalizer);
  restart_units_case("leader expiry in TRAINING", PHASE_TRAINING, 1, 1, 0);
  restart_units_case("follower RETRAIN in TRAINING", PHASE_TRAINING, 0, 0, equalizer);
  restart_units_case("leader RETRAIN in TRAINING", PHASE_TRAINING, 1, 0, 0);
  restart_units_case("follower RETRAIN in SILENT", PHASE_SILENT, 0, 0, 0);
  restart_units_case("follower RETRAIN in DATA", PHASE_DATA, 0, 0, 0);
endtask

// Timing loop under software control, leader hold, slips and the frequency clamp
task automatic timing_cases();
  bgt_ref_model acquire = new();
  bgt_ref_model slips = new();
  bgt_ref_model clamped = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: timing cases");
  events = '{};

  // D = 1000 in ACQUIRE: after two updates with the cleared D = 0, I += 8000 and
  // PHI += rnde(I, 8) + 16000 in every cycle
  acquire.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  acquire.set_register(0, ADDR_TIMING_TARGET, 'h0000_FC18);
  phases = '{phase_from(0, PHASE_IDLE), phase_from(10, PHASE_IDLE, 1)};
  expect_value("TIMING_FREQ read in cycle 2", 0, int'(read_at(
               acquire, phases, events, 2, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE read in cycle 2", 0, int'(read_at(
               acquire, phases, events, 2, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ read in cycle 3", 8000, int'(read_at(
               acquire, phases, events, 3, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE read in cycle 3", 16000, int'(read_at(
               acquire, phases, events, 3, ADDR_TIMING_PHASE)));
  expect_value("TIMING_PHASE read in cycle 7", 80312, int'(read_at(
               acquire, phases, events, 7, ADDR_TIMING_PHASE)));
  drive(acquire, phases, events, 7);
  expect_value("phase command on the port in cycle 8", 0, acquire.afe_phase_port);
  drive(acquire, phases, events, 8);
  expect_value("phase command on the port in cycle 9", 1, acquire.afe_phase_port);
  expect_value("TIMING_PHASE held by the leader", 145125, int'(read_at(
               acquire, phases, events, 20, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ held by the leader", 72000, int'(read_at(
               acquire, phases, events, 20, ADDR_TIMING_FREQ)));

  // AFE PHASE 126 then 2: a backward slip, then a forward slip
  phases = '{phase_from(0, PHASE_IDLE)};
  slips.write_register(0, ADDR_AFE, 'h0000_207E);
  slips.write_register(10, ADDR_AFE, 'h0000_2002);
  drive(slips, phases, events, 3);
  expect_value("phase command on the port in cycle 4", 127, slips.afe_phase_port);
  expect_value("CNT_SLIP_BACK read in cycle 4", 1, int'(read_at(
               slips, phases, events, 4, ADDR_CNT_SLIP_BACK)));
  expect_value("CNT_SLIP_FWD read in cycle 14", 0, int'(read_at(
               slips, phases, events, 14, ADDR_CNT_SLIP_FWD)));
  expect_value("CNT_SLIP_FWD read in cycle 15", 1, int'(read_at(
               slips, phases, events, 15, ADDR_CNT_SLIP_FWD)));
  expect_value("CNT_TIMING_LIMIT read in cycle 20", 4, int'(read_at(
               slips, phases, events, 20, ADDR_CNT_TIMING_LIMIT)));
  expect_value("STATUS.PHASE_CMD read in cycle 20", 2, int'(read_at(
               slips, phases, events, 20, ADDR_STATUS) >> 16) & 'h7F);

  // D = 32768 with KI 0 and the widest limit: I clamps in cycle 257 and in every cycle after
  clamped.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  clamped.set_register(0, ADDR_TIMING_LIMIT, 'h007F_FFFF);
  clamped.set_register(0, ADDR_TIMING_TARGET, 'h0000_8000);
  clamped.set_register(0, ADDR_TIMING_GAIN, 'h0005_9C1F);
  expect_value("CNT_FREQ_CLAMP read in cycle 258", 0, int'(read_at(
               clamped, phases, events, 258, ADDR_CNT_FREQ_CLAMP)));
  expect_value("CNT_FREQ_CLAMP read in cycle 260", 2, int'(read_at(
               clamped, phases, events, 260, ADDR_CNT_FREQ_CLAMP)));
  expect_value("TIMING_FREQ at its limit", 2147483392, int'(read_at(
               clamped, phases, events, 260, ADDR_TIMING_FREQ)));
  expect_value("STICKY.FREQ_CLAMP", 'h10, int'(read_at(clamped, phases, events, 260, ADDR_STICKY
               )) & 'h10);
endtask

// Acquire under software control with d[1] = 1000 on pair 0 and -300 on pair 2
function automatic void load_first_taps(bgt_ref_model model, int timing_pairs);
  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  model.set_register(0, ADDR_AVERAGE, (timing_pairs << 20) | 'h000F_088A);
  model.load_coef(0, COEF_UNIT_DFE, 0, 0, 0, 1000 * 64);
  model.load_coef(0, COEF_UNIT_DFE, 2, 0, 0, -300 * 64);
endfunction

// First DFE taps with zero ADC input, so that every decision is 0 and Q and Z are 0
task automatic first_tap_cases();
  bgt_ref_model all_pairs = new();
  bgt_ref_model one_pair = new();
  bgt_ref_model no_pair = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: first DFE tap cases");
  events = '{};
  phases = '{phase_from(0, PHASE_IDLE)};

  // Taps of 1000 and -300 weighted by zero decisions: D = 0, also across a reload in cycle 3
  load_first_taps(all_pairs, 'hF);
  all_pairs.load_coef(3, COEF_UNIT_DFE, 0, 0, 0, 0);
  expect_value("TIMING_FREQ with zero decisions, read in cycle 1", 0, int'(read_at(
               all_pairs, phases, events, 1, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE with zero decisions, read in cycle 1", 0, int'(read_at(
               all_pairs, phases, events, 1, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ read in cycle 3", 0, int'(read_at(
               all_pairs, phases, events, 3, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ after the reload, read in cycle 5", 0, int'(read_at(
               all_pairs, phases, events, 5, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE after the reload, read in cycle 5", 0, int'(read_at(
               all_pairs, phases, events, 5, ADDR_TIMING_PHASE)));

  // Pair 2 alone in TIMING_PAIRS
  load_first_taps(one_pair, 'h4);
  expect_value("TIMING_FREQ with pair 2 alone, read in cycle 2", 0, int'(read_at(
               one_pair, phases, events, 2, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE with pair 2 alone, read in cycle 2", 0, int'(read_at(
               one_pair, phases, events, 2, ADDR_TIMING_PHASE)));

  // Pairs 1 and 3 only: both taps are outside the mask
  load_first_taps(no_pair, 'hA);
  expect_value("TIMING_FREQ with both taps outside the mask", 0, int'(read_at(
               no_pair, phases, events, 4, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE with both taps outside the mask", 0, int'(read_at(
               no_pair, phases, events, 4, ADDR_TIMING_PHASE)));
endtask

// TIMING_LIMIT: reset value, access, and I clamped at a lowered limit
task automatic freq_limit_cases();
  bgt_ref_model fresh = new();
  bgt_ref_model lowered = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: frequency limit cases");
  events = '{};
  phases = '{phase_from(0, PHASE_IDLE)};

  // Register map entry
  expect_value("TIMING_LIMIT in the map", 1, int'(register_in_map(ADDR_TIMING_LIMIT)));
  expect_value("TIMING_LIMIT writable", 0, int'(register_read_only(ADDR_TIMING_LIMIT)));
  expect_value("TIMING_LIMIT reset value", 'h1000, int'(read_at(
               fresh, phases, events, 0, ADDR_TIMING_LIMIT)));
  fresh.write_register(2, ADDR_TIMING_LIMIT, 'hFFFF_FFFF);
  expect_value("TIMING_LIMIT in the cycle of the write", 'h1000, int'(read_at(
               fresh, phases, events, 2, ADDR_TIMING_LIMIT)));
  expect_value("TIMING_LIMIT after all ones", 'h7F_FFFF, int'(read_at(
               fresh, phases, events, 3, ADDR_TIMING_LIMIT)));
  fresh.write_register(4, ADDR_TIMING_LIMIT, 'h8000_0123);
  expect_value("TIMING_LIMIT after 0x80000123", 'h123, int'(read_at(
               fresh, phases, events, 6, ADDR_TIMING_LIMIT)));

  // D = 1000 with limit 100: I is 0 until cycle 2, then 8000, 16000, 24000, and clamps to 25600
  // from cycle 6 on
  lowered.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  lowered.set_register(0, ADDR_TIMING_TARGET, 'h0000_FC18);
  lowered.set_register(0, ADDR_TIMING_LIMIT, 100);
  expect_value("TIMING_FREQ below the limit, read in cycle 5", 24000, int'(read_at(
               lowered, phases, events, 5, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ at limit 100, read in cycle 6", 25600, int'(read_at(
               lowered, phases, events, 6, ADDR_TIMING_FREQ)));

  // Hold from cycle 6, limit 40 and D = -1000 from cycle 8: I stays at 25600 while nothing updates
  lowered.set_register(6, ADDR_ADAPT_CTRL, 'h8000_0000);
  lowered.set_register(8, ADDR_TIMING_LIMIT, 40);
  lowered.set_register(8, ADDR_TIMING_TARGET, 'h0000_03E8);
  lowered.set_register(10, ADDR_ADAPT_CTRL, 'h8000_0200);
  expect_value("TIMING_FREQ above a lowered limit in HOLD", 25600, int'(read_at(
               lowered, phases, events, 10, ADDR_TIMING_FREQ)));
  expect_value("CNT_FREQ_CLAMP read in cycle 10", 1, int'(read_at(
               lowered, phases, events, 10, ADDR_CNT_FREQ_CLAMP)));

  // Acquire from cycle 10 with D = -1000, formed in cycle 9: 17600 clamps to 10240, then 2240,
  // -5760, and -13760 clamps to -10240
  expect_value("TIMING_FREQ clamped to the lowered limit", 10240, int'(read_at(
               lowered, phases, events, 11, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ inside the lowered limit", 2240, int'(read_at(
               lowered, phases, events, 12, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ at the low limit", -10240, int'(read_at(
               lowered, phases, events, 14, ADDR_TIMING_FREQ)));
  expect_value("CNT_FREQ_CLAMP read in cycle 16", 4, int'(read_at(
               lowered, phases, events, 16, ADDR_CNT_FREQ_CLAMP)));

  // Limit 0 from cycle 20: every update clamps I to 0
  lowered.set_register(20, ADDR_TIMING_LIMIT, 0);
  expect_value("TIMING_FREQ at limit 0", 0, int'(read_at(
               lowered, phases, events, 22, ADDR_TIMING_FREQ)));
  expect_value("CNT_FREQ_CLAMP read in cycle 23", 11, int'(read_at(
               lowered, phases, events, 23, ADDR_CNT_FREQ_CLAMP)));
endtask

// Constant ADC words per pair and lane for cycles 0 to last_cycle
function automatic void constant_input(ref port_event_t events[$],
                                       input int words[NUM_PAIRS][LANES], input int last_cycle);
  for (int cycle = 0; cycle <= last_cycle; cycle++) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (words[pair][lane] != 0)
          events.push_back(port_event(cycle, pair, lane, words[pair][lane]));
      end
    end
  end
endfunction

// Used FFE taps 3 and 5 of one pair, equal and opposite so that a constant input passes unchanged
function automatic void load_side_taps(bgt_ref_model model, int cycle, int pair, int side);
  model.load_coef(cycle, COEF_UNIT_FFE, pair, 0, FFE_CURSOR - 1, -longint'(side) * 64);
  model.load_coef(cycle, COEF_UNIT_FFE, pair, 0, FFE_CURSOR + 1, longint'(side) * 64);
endfunction

// Acquire with decisions 2, 1 then 0, 0, and -1 on pairs 0 to 3
function automatic void load_tap_terms(bgt_ref_model model, int timing_pairs,
                                       int unsigned scale = 'h1010, int unsigned target = 0);
  unity_gain(model);
  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  model.set_register(0, ADDR_AVERAGE, (timing_pairs << 20) | 'h000F_088A);
  model.set_register(0, ADDR_TIMING_SCALE, scale);
  model.set_register(0, ADDR_TIMING_TARGET, target);
  load_side_taps(model, 0, 0, 200);
  model.load_coef(0, COEF_UNIT_DFE, 1, 0, 0, 300 * 64);
  model.load_coef(0, COEF_UNIT_DFE, 2, 0, 0, 1000 * 64);
  load_side_taps(model, 0, 2, 500);
  model.load_coef(0, COEF_UNIT_DFE, 3, 0, 0, -100 * 64);
  load_side_taps(model, 0, 3, -100);
endfunction

function automatic int freq_step(bgt_ref_model model, phase_change_t phases[$],
                                 port_event_t events[$], int read_cycle);
  int earlier = int'(read_at(model, phases, events, read_cycle, ADDR_TIMING_FREQ));
  return int'(read_at(model, phases, events, read_cycle + 1, ADDR_TIMING_FREQ)) - earlier;
endfunction

function automatic int phase_wrap(longint value);
  return int'(((value % (1 << TIMING_PHASE_W)) + (1 << TIMING_PHASE_W)) % (1 << TIMING_PHASE_W));
endfunction

function automatic int phase_step(bgt_ref_model model, phase_change_t phases[$],
                                  port_event_t events[$], int read_cycle);
  int earlier = int'(read_at(model, phases, events, read_cycle, ADDR_TIMING_PHASE));
  int later = int'(read_at(model, phases, events, read_cycle + 1, ADDR_TIMING_PHASE));
  return phase_wrap(longint'(later) - longint'(earlier));
endfunction

// Tap term d[1] - c[3] + c[5] weighted by a[2n-1]**2 + a[2n]**2, with loads seen in their cycle
task automatic tap_term_cases();
  bgt_ref_model weighted = new();
  bgt_ref_model masked = new();
  bgt_ref_model silent = new();
  bgt_ref_model unscaled = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int words[NUM_PAIRS][LANES] = '{'{510, 510}, '{256, 0}, '{0, 0}, '{-256, -256}};
  int held_freq;

  $display("smoke: tap term cases");
  phases = '{phase_from(0, PHASE_IDLE)};
  constant_input(events, words, 40);

  // Terms 400 * 8, 300 * 1, 2000 * 0 and -300 * 2: Q = 2900, D = -363
  load_tap_terms(weighted, 'hF);
  load_side_taps(weighted, 30, 1, 400);
  weighted.load_coef(34, COEF_UNIT_DFE, 1, 0, 0, 600 * 64);
  expect_value("TIMING_FREQ step with Q = 2900", -2904, freq_step(weighted, phases, events, 29));

  // Taps 3 and 5 of pair 1 loaded for cycle 30: Q = 3700, D = -463, used by the update of 32
  expect_value("TIMING_FREQ step with Q = 2900 of cycle 29", -2904, freq_step(
               weighted, phases, events, 31));
  expect_value("TIMING_FREQ step with Q = 3700 of the load cycle", -3704, freq_step(
               weighted, phases, events, 32));
  held_freq = int'(read_at(weighted, phases, events, 33, ADDR_TIMING_FREQ));
  expect_value("TIMING_PHASE step with Q = 3700", phase_wrap(rnde(longint'(held_freq), 8) - 7408),
               phase_step(weighted, phases, events, 33));

  // d[1] of pair 1 loaded with 600 for cycle 34: Q = 4000, D = -500
  expect_value("TIMING_FREQ step before the d[1] load", -3704, freq_step(
               weighted, phases, events, 35));
  expect_value("TIMING_FREQ step with Q = 4000", -4000, freq_step(weighted, phases, events, 36));

  // Pairs 1 and 2: Q = 300, D = -38
  load_tap_terms(masked, 'h6);
  expect_value("TIMING_FREQ step with pairs 1 and 2", -304, freq_step(masked, phases, events, 29));

  // Pair 2 alone has zero decisions, so D = -TARGET whatever its tap term of 2000
  load_tap_terms(silent, 'h4, 'h1010, 'h0000_FC18);
  expect_value("TIMING_FREQ step with zero decisions", 8000, freq_step(silent, phases, events, 29));

  // SCALE 0 leaves D = -TARGET
  load_tap_terms(unscaled, 'hF, 0, 'h0000_FC18);
  expect_value("TIMING_FREQ step at SCALE 0", 8000, freq_step(unscaled, phases, events, 29));
endtask

// COAST adds rnde(I, 8): I of 1.5 and -2.5 phase LSB
task automatic coast_rounding_cases();
  bgt_ref_model rising = new();
  bgt_ref_model falling = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: coast rounding cases");
  events = '{};
  phases = '{phase_from(0, PHASE_IDLE)};

  // D = 48 for one ACQUIRE update in cycle 2: I = 384, PHI = 768, then PHI += 2 in COAST
  rising.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0000);
  rising.set_register(0, ADDR_TIMING_TARGET, 'h0000_FFD0);
  rising.set_register(2, ADDR_ADAPT_CTRL, 'h8000_0200);
  rising.set_register(3, ADDR_ADAPT_CTRL, 'h8000_0600);
  expect_value("TIMING_PHASE after the ACQUIRE update", 768, int'(read_at(
               rising, phases, events, 3, ADDR_TIMING_PHASE)));
  expect_value("TIMING_PHASE in COAST with I = 384", 770, int'(read_at(
               rising, phases, events, 4, ADDR_TIMING_PHASE)));
  expect_value("TIMING_PHASE after two COAST cycles", 772, int'(read_at(
               rising, phases, events, 5, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ kept in COAST", 384, int'(read_at(
               rising, phases, events, 5, ADDR_TIMING_FREQ)));

  // D = -80: I = -640, a tie at -2.5 that rounds to -2
  falling.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0000);
  falling.set_register(0, ADDR_TIMING_TARGET, 'h0000_0050);
  falling.set_register(2, ADDR_ADAPT_CTRL, 'h8000_0200);
  falling.set_register(3, ADDR_ADAPT_CTRL, 'h8000_0600);
  expect_value("TIMING_PHASE after a negative update", 8387328, int'(read_at(
               falling, phases, events, 3, ADDR_TIMING_PHASE)));
  expect_value("TIMING_PHASE in COAST with I = -640", 8387324, int'(read_at(
               falling, phases, events, 5, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ read as a negative word", -640, int'(read_at(
               falling, phases, events, 5, ADDR_TIMING_FREQ)));
endtask

// Software ACQUIRE with SCALE 0, so that D = 1000 whatever the rail samples do to the detector
function automatic void load_overload_coast(bgt_ref_model model, int timing_pairs);
  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  model.set_register(0, ADDR_TIMING_SCALE, 0);
  model.set_register(0, ADDR_TIMING_TARGET, 'h0000_FC18);
  model.set_register(0, ADDR_AVERAGE, (timing_pairs << 20) | 'h000F_088A);
endfunction

// Hold-off coasts reach the updates that use D of the held-off cycles
task automatic overload_coast_cases();
  bgt_ref_model burst = new();
  bgt_ref_model cut = new();
  bgt_ref_model added = new();
  bgt_ref_model outside = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: overload coast cases");
  phases = '{phase_from(0, PHASE_IDLE)};
  events = '{port_event(20, 1, 0, 511)};

  // Rail sample of pair 1 in cycle 20: hold-off in cycles 27 to 41, COAST in cycles 29 to 43
  load_overload_coast(burst, 'h2);
  expect_value("HOLDOFF read in cycle 27", 2, int'(read_at(burst, phases, events, 27, ADDR_STATUS
               ) >> 12) & 'hF);
  expect_value("ACQUIRE step in the first held-off cycle", 8000, freq_step(burst, phases, events, 27
               ));
  expect_value("ACQUIRE step in the second held-off cycle", 8000, freq_step(
               burst, phases, events, 28));
  expect_value("TIMING_FREQ step two cycles into the hold-off", 0, freq_step(
               burst, phases, events, 29));
  expect_value("HOLDOFF read in cycle 42", 0, int'(read_at(burst, phases, events, 42, ADDR_STATUS
               ) >> 12) & 'hF);
  expect_value("TIMING_FREQ step in the first cycle after the hold-off", 0, freq_step(
               burst, phases, events, 42));
  expect_value("TIMING_FREQ step in the second cycle after the hold-off", 0, freq_step(
               burst, phases, events, 43));
  expect_value("ACQUIRE step three cycles after the hold-off", 8000, freq_step(
               burst, phases, events, 44));

  // Pair 1 leaves TIMING_PAIRS from cycle 36: the last COAST is in cycle 37
  load_overload_coast(cut, 'h2);
  cut.set_register(36, ADDR_AVERAGE, 'h000F_088A);
  expect_value("TIMING_FREQ step with the mask of cycle 35", 0, freq_step(cut, phases, events, 37));
  expect_value("ACQUIRE step with the mask of cycle 36", 8000, freq_step(cut, phases, events, 38));

  // Pair 1 joins TIMING_PAIRS from cycle 33: the first COAST is in cycle 35
  load_overload_coast(added, 0);
  added.set_register(33, ADDR_AVERAGE, ('h2 << 20) | 'h000F_088A);
  expect_value("ACQUIRE step with the mask of cycle 32", 8000, freq_step(added, phases, events, 34
               ));
  expect_value("TIMING_FREQ step with the mask of cycle 33", 0, freq_step(added, phases, events, 35
               ));
  expect_value("TIMING_FREQ step with the mask of cycle 41", 0, freq_step(added, phases, events, 43
               ));
  expect_value("ACQUIRE step after the mask of cycle 41", 8000, freq_step(added, phases, events, 44
               ));

  // Pair 1 outside TIMING_PAIRS never coasts
  load_overload_coast(outside, 'hD);
  expect_value("ACQUIRE step with the held-off pair outside the mask", 8000, freq_step(
               outside, phases, events, 35));
endtask

// Detector registers: D formed with the settings of its own cycle and used one cycle later
task automatic pipeline_cases();
  bgt_ref_model settings = new();
  bgt_ref_model mask = new();
  bgt_ref_model restart = new();
  bgt_ref_model afe_write = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int words[NUM_PAIRS][LANES] = '{'{510, 510}, '{256, 0}, '{0, 0}, '{-256, -256}};

  $display("smoke: detector pipeline cases");
  events = '{};
  phases = '{phase_from(0, PHASE_IDLE)};

  // TARGET -1000 in PAM5 and -2000 in training, the training set from cycle 10, -3000 from 20
  settings.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  settings.set_register(0, ADDR_TIMING_TARGET, 'hF830_FC18);
  settings.set_slicer_mode(10, int'(SLICER_TRAINING));
  settings.set_register(20, ADDR_TIMING_TARGET, 'hF448_FC18);
  expect_value("TIMING_FREQ step with D of the PAM5 set", 8000, freq_step(
               settings, phases, events, 10));
  expect_value("TIMING_FREQ step with D formed in the first training cycle", 16000, freq_step(
               settings, phases, events, 11));
  expect_value("TIMING_FREQ step in the cycle of the TARGET write", 16000, freq_step(
               settings, phases, events, 20));
  expect_value("TIMING_FREQ step with the new TARGET", 24000, freq_step(settings, phases, events, 21
               ));

  // TIMING_PAIRS cut to pairs 1 and 2 from cycle 30: Q is 2900 in cycle 29 and 300 in cycle 30
  constant_input(events, words, 40);
  load_tap_terms(mask, 'hF);
  mask.set_register(30, ADDR_AVERAGE, ('h6 << 20) | 'h000F_088A);
  expect_value("TIMING_FREQ step with the mask of cycle 29", -2904, freq_step(
               mask, phases, events, 31));
  expect_value("TIMING_FREQ step with the mask of cycle 30", -304, freq_step(
               mask, phases, events, 32));

  // Cold restart at the end of cycle 21 under software ACQUIRE: two updates with D = 0 follow,
  // although TARGET is -1000 in both sets, then D = 1000 again
  events = '{};
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_SILENT), phase_from(20, PHASE_IDLE)};
  restart.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  restart.set_register(0, ADDR_TIMING_TARGET, 'hFC18_FC18);
  expect_value("TIMING_FREQ before the restart", 152000, int'(read_at(
               restart, phases, events, 21, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ after the restart", 0, int'(read_at(
               restart, phases, events, 22, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ after two updates with D = 0", 0, int'(read_at(
               restart, phases, events, 24, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE after two updates with D = 0", 0, int'(read_at(
               restart, phases, events, 24, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ after the first update with D = 1000", 8000, int'(read_at(
               restart, phases, events, 25, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE after the first update with D = 1000", 16000, int'(read_at(
               restart, phases, events, 25, ADDR_TIMING_PHASE)));

  // AFE PHASE 40 written in cycle 10 replaces the phase update of cycle 11 and keeps the pipeline
  phases = '{phase_from(0, PHASE_IDLE)};
  afe_write.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  afe_write.set_register(0, ADDR_TIMING_TARGET, 'h0000_FC18);
  afe_write.write_register(10, ADDR_AFE, 'h0000_2028);
  expect_value("TIMING_FREQ in the load cycle", 72000, int'(read_at(
               afe_write, phases, events, 11, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE after the load", 2621440, int'(read_at(
               afe_write, phases, events, 12, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ updated in the load cycle", 80000, int'(read_at(
               afe_write, phases, events, 12, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE one update after the load", 2637752, int'(read_at(
               afe_write, phases, events, 13, ADDR_TIMING_PHASE)));
endtask

// Follower in SILENT with pair 2 failing on MSE: ACQUIRE until cycle 29, then TRACK
function automatic void load_failing_pair(bgt_ref_model model, int timing_pairs, int status_pairs);
  unity_gain(model);
  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  model.set_register(30, ADDR_ADAPT_CTRL, 'h8000_0400);
  model.set_register(0, ADDR_AVERAGE, (timing_pairs << 20) | (status_pairs << 16));
  model.set_register(0, ADDR_SIGNAL_PAM5, 0);
  model.set_register(0, ADDR_SIGNAL_TRAINING, 0);
  model.set_register(0, ADDR_TIMING_TARGET, 'hFC18_FC18);
endfunction

// No pair fails in training, with D = 1000
function automatic void relax_status(bgt_ref_model model);
  model.set_register(0, ADDR_TIMING_TARGET, 'hFC18_FC18);
  model.set_register(0, ADDR_MSE_FAIL_TRAINING, 'h7FFF_FFFF);
  model.set_register(0, ADDR_SIGNAL_TRAINING, 0);
endfunction

// Software TRACK from cycle 3 after one ACQUIRE update with D = 1000, so that I = 8000
function automatic void load_early_track(bgt_ref_model model);
  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  model.set_register(3, ADDR_ADAPT_CTRL, 'h8000_0400);
  model.set_register(0, ADDR_TIMING_TARGET, 'hFC18_FC18);
endfunction

// TRACK coasts while every pair in TIMING_PAIRS and STATUS_PAIRS is failing outside IDLE
task automatic failing_coast_cases();
  bgt_ref_model one_failing = new();
  bgt_ref_model both_failing = new();
  bgt_ref_model out_of_mask = new();
  bgt_ref_model not_counted = new();
  bgt_ref_model none_counted = new();
  bgt_ref_model idle_track = new();
  bgt_ref_model silent_track = new();
  bgt_ref_model relaxed = new();
  bgt_ref_model tracking = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int words[NUM_PAIRS][LANES] = '{'{0, 0}, '{0, 0}, '{128, 128}, '{0, 0}};
  int both_words[NUM_PAIRS][LANES] = '{'{128, 128}, '{0, 0}, '{128, 128}, '{0, 0}};

  $display("smoke: failing pair cases");
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_SILENT)};

  // Drive pairs 0 and 2 so that both fail with A_mse = 128**2 * 256, the tap terms staying 0
  constant_input(events, both_words, 40);
  load_failing_pair(both_failing, 'hF, 'h5);
  expect_value("ACQUIRE step with both counted pairs failing", 8000, freq_step(
               both_failing, phases, events, 28));
  expect_value("TIMING_FREQ kept with both counted pairs failing", 224000, int'(read_at(
               both_failing, phases, events, 33, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE step with both counted pairs failing", 875, phase_step(
               both_failing, phases, events, 33));

  // Fail pair 2 alone beside a healthy pair 0: TRACK runs with I += 125, PHI += 876 + 2000
  events = '{};
  constant_input(events, words, 40);
  load_failing_pair(one_failing, 'hF, 'h5);
  expect_value("TRACK step with one of two counted pairs failing", 125, freq_step(
               one_failing, phases, events, 31));
  expect_value("TRACK phase step with one of two counted pairs failing", 2876, phase_step(
               one_failing, phases, events, 32));

  // Pair 2 outside TIMING_PAIRS: TRACK runs with I += 125, and PHI += 876 + 2000 from I = 224250
  load_failing_pair(out_of_mask, 'hB, 'h1);
  expect_value("TRACK step with the failing pair outside the mask", 125, freq_step(
               out_of_mask, phases, events, 31));
  expect_value("TRACK phase step with the failing pair outside the mask", 2876, phase_step(
               out_of_mask, phases, events, 32));

  // Pair 2 in TIMING_PAIRS but not in STATUS_PAIRS: its tap term is 0, so the same steps
  load_failing_pair(not_counted, 'hF, 'h1);
  expect_value("TRACK step with the failing pair outside STATUS_PAIRS", 125, freq_step(
               not_counted, phases, events, 31));
  expect_value("TRACK phase step with the failing pair outside STATUS_PAIRS", 2876, phase_step(
               not_counted, phases, events, 32));

  // Count pair 2 alone for the status and leave it out of TIMING_PAIRS: no pair is in both masks
  load_failing_pair(none_counted, 'hB, 'h4);
  expect_value("TRACK step with no pair in both masks", 125, freq_step(
               none_counted, phases, events, 31));
  expect_value("TRACK phase step with no pair in both masks", 2876, phase_step(
               none_counted, phases, events, 32));

  // Every pair fails on its reset averages, which IDLE ignores: I += 125, PHI += 32 + 2000
  phases = '{phase_from(0, PHASE_IDLE)};
  events = '{};
  load_early_track(idle_track);
  expect_value("TRACK step in IDLE after reset", 125, freq_step(idle_track, phases, events, 3));
  expect_value("TRACK phase step in IDLE after reset", 2032, phase_step(
               idle_track, phases, events, 4));

  // SILENT on the port from cycle 0 is held from cycle 1 and coasts: I stays 8000, PHI += 31
  phases = '{phase_from(0, PHASE_SILENT)};
  load_early_track(silent_track);
  expect_value("TIMING_FREQ step of TRACK in SILENT after reset", 0, freq_step(
               silent_track, phases, events, 3));
  expect_value("TIMING_FREQ kept in SILENT after reset", 8000, int'(read_at(
               silent_track, phases, events, 5, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE step of TRACK in SILENT after reset", 31, phase_step(
               silent_track, phases, events, 5));

  // Step 3 of the follower coasts at its reset value, and tracks with TIMING at TRACK
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_TRAINING)};
  events = '{};
  expect_value("STEP_CTRL[3] reset value", 'h0008_0E60, int'(read_at(
               relaxed, phases, events, 0, ADDR_STEP_CTRL + 24)));
  relax_status(relaxed);
  relax_status(tracking);
  tracking.set_register(0, ADDR_STEP_CTRL + 24, 'h0008_0C60);
  expect_value("TIMING_PHASE in the follower's step 3", 0, int'(read_at(
               relaxed, phases, events, 40, ADDR_TIMING_PHASE)));
  expect_value("STATUS.STEP in the follower's step 3", 3, status_step(
               read_at(relaxed, phases, events, 40, ADDR_STATUS)));
  expect_value("TRACK step with STEP_CTRL[3] 0x0008_0C60", 125, freq_step(
               tracking, phases, events, 40));
endtask

// Gain loop windows of 16 cycles, rail step, AFE write, override and freeze
task automatic agc_cases();
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: gain loop cases");
  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0020);
  model.set_register(0, ADDR_AGC_CTRL, 'h0000_0304);
  model.set_register(32, ADDR_ADAPT_CTRL, 'h8000_0000);
  model.set_register(80, ADDR_ADAPT_CTRL, 'h8000_0020);
  phases = '{phase_from(0, PHASE_IDLE)};
  events = '{port_event(3, 0, 0, 400)};
  for (int window = 2; window <= 4; window++) begin
    events.push_back(port_event(16 * window + 3, 2, 0, 511));
    events.push_back(port_event(16 * window + 3, 2, 1, 511));
    events.push_back(port_event(16 * window + 4, 3, 0, -512));
  end

  // Peak 400 above HIGH: down in cycle 15, compensated in cycle 24
  drive(model, phases, events, 15);
  expect_value("gain code on the port in cycle 16", 32, model.afe_gain_port);
  drive(model, phases, events, 16);
  expect_value("gain code on the port in cycle 17", 31, model.afe_gain_port);
  drive(model, phases, events, 23);
  expect_value("gain trim before the down compensation", 196608, model.coef_value(
               COEF_UNIT_GAIN, 0, 0, 0));
  drive(model, phases, events, 24);
  expect_value("gain trim after the down compensation", 205314, model.coef_value(
               COEF_UNIT_GAIN, 0, 0, 0));

  // Peak 0 below LOW: up in cycle 31, compensated in cycle 40
  drive(model, phases, events, 39);
  expect_value("gain trim before the up compensation", 205314, model.coef_value(
               COEF_UNIT_GAIN, 0, 0, 0));
  drive(model, phases, events, 40);
  expect_value("gain trim after the up compensation", 196608, model.coef_value(
               COEF_UNIT_GAIN, 0, 0, 0));

  // Three rail samples in three windows in a row with the loop off: a rail step in cycle 79
  drive(model, phases, events, 79);
  expect_value("gain code on the port in cycle 80", 32, model.afe_gain_port);
  expect_value("CNT_RAIL_STEP read in cycle 80", 0, int'(read_at(
               model, phases, events, 80, ADDR_CNT_RAIL_STEP)));
  expect_value("CNT_RAIL_STEP read in cycle 81", 1, int'(read_at(
               model, phases, events, 81, ADDR_CNT_RAIL_STEP)));
  expect_value("STICKY.RAIL_STEP", 'h4, int'(read_at(model, phases, events, 81, ADDR_STICKY
               )) & 'h4);
  drive(model, phases, events, 88);
  expect_value("gain trim after the rail step", 205314, model.coef_value(COEF_UNIT_GAIN, 0, 0, 0));

  // AFE write in cycle 94 discards the step up decided in C1 = 95
  model.write_register(94, ADDR_AFE, 'h0000_2A00);
  drive(model, phases, events, 95);
  expect_value("gain code on the port in cycle 96", 31, model.afe_gain_port);
  drive(model, phases, events, 96);
  expect_value("gain code on the port in cycle 97", 42, model.afe_gain_port);

  // Override from cycle 103: the code is GAIN and the window of cycle 111 decides nothing
  model.write_register(102, ADDR_AFE, 'h0001_2400);
  drive(model, phases, events, 112);
  expect_value("gain code under override", 36, model.afe_gain_port);
  expect_value("gain trim without compensations", 205314, model.coef_value(COEF_UNIT_GAIN, 0, 0, 0
               ));

  // Gain trim frozen in cycles 116 to 129: no step in cycle 127, a step up in cycle 143
  model.write_register(114, ADDR_AFE, 'h0000_2400);
  model.set_register(116, ADDR_FREEZE, 1 << ADAPT_GAIN);
  model.set_register(130, ADDR_FREEZE, 0);
  drive(model, phases, events, 128);
  expect_value("gain code after a frozen window", 36, model.afe_gain_port);
  drive(model, phases, events, 144);
  expect_value("gain code after the next window", 37, model.afe_gain_port);
  drive(model, phases, events, 152);
  expect_value("gain trim after the up compensation of cycle 152", 196608, model.coef_value(
               COEF_UNIT_GAIN, 0, 0, 0));

  // AFE write in cycle 161 drops the compensation of the step of cycle 159
  model.write_register(161, ADDR_AFE, 'h0000_2400);
  drive(model, phases, events, 170);
  expect_value("gain code after the write", 36, model.afe_gain_port);
  expect_value("gain trim without the dropped compensation", 196608, model.coef_value(
               COEF_UNIT_GAIN, 0, 0, 0));
endtask

// Far-end flag of a leader that counts only in its EXIT_FAR_END step
task automatic far_end_cases();
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: far-end cases");
  model.set_register(0, ADDR_SCHED_START, 'h0F9F_0F30);
  model.set_register(0, ADDR_STEP_CTRL + 8 * 9, 0);
  model.set_register(0, ADDR_STEP_CTRL + 8 * 10, 'h0000_1000);
  model.set_register(0, ADDR_FAR_END_LEVEL, 0);
  model.set_register(0, ADDR_HOLD_TIMES, 'h0400_0003);
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_TRAINING, 1)};
  events = '{};

  // Step 9 lasts one cycle, step 10 counts from cycle 5 and sees the flag in cycle 8
  expect_value("STATUS read in cycle 5", 'h2000_00A6, int'(read_at(
               model, phases, events, 5, ADDR_STATUS)));
  expect_value("STATUS read in cycle 7", 'h2000_00A6, int'(read_at(
               model, phases, events, 7, ADDR_STATUS)));
  expect_value("STATUS read in cycle 8", 'h2000_01A6, int'(read_at(
               model, phases, events, 8, ADDR_STATUS)));
  expect_value("STATUS read in cycle 9", 'h2000_01B6, int'(read_at(
               model, phases, events, 9, ADDR_STATUS)));
endtask

// Coefficients and A_mse of every pair held in one cycle of a gate run
typedef struct {
  longint mse[NUM_PAIRS];
  longint signature[NUM_PAIRS][ADAPT_UNITS];
  int     moved[NUM_PAIRS];
} gate_sample_t;

localparam longint GATE_RESET = 'h0020_4D5C;
localparam int EQUALIZER_MASK = (1 << ADAPT_FFE) | (1 << ADAPT_DFE) | (1 << ADAPT_GAIN);
localparam int GATE_CYCLES = 160;

// Hash of the coefficients of one unit of a pair
function automatic longint unit_signature(bgt_ref_model model, adapt_unit_e unit, int pair);
  longint signature = 0;
  case (unit)
    ADAPT_ECHO: begin
      for (int tap = 0; tap < EC_TAPS; tap++) begin
        signature = signature * 31 + longint'(model.coef_value(COEF_UNIT_ECHO, pair, 0, tap));
      end
    end
    ADAPT_NEXT: begin
      for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
        for (int tap = 0; tap < NEXT_TAPS; tap++) begin
          signature = signature * 31 +
              longint'(model.coef_value(COEF_UNIT_NEXT, pair, filter, tap));
        end
      end
    end
    ADAPT_FFE: begin
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        signature = signature * 31 + longint'(model.coef_value(COEF_UNIT_FFE, pair, 0, tap));
      end
    end
    ADAPT_DFE: begin
      for (int tap = 0; tap < DFE_TAPS; tap++) begin
        signature = signature * 31 + longint'(model.coef_value(COEF_UNIT_DFE, pair, 0, tap));
      end
    end
    default: signature = longint'(model.coef_value(COEF_UNIT_GAIN, pair, 0, 0));
  endcase
  return signature;
endfunction

// Record every cycle up to last_cycle, with the units whose update in that cycle changed them
function automatic void watch_gate(bgt_ref_model model, phase_change_t phases[$],
                                   port_event_t events[$], int last_cycle,
                                   ref gate_sample_t samples[$]);
  samples.delete();
  for (int cycle = 0; cycle <= last_cycle + 1; cycle++) begin
    gate_sample_t sample;
    drive(model, phases, events, cycle - 1);
    model.begin_cycle();
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      sample.mse[pair]   = model.seq.average_mse[pair];
      sample.moved[pair] = 0;
      for (int unit = 0; unit < ADAPT_UNITS; unit++) begin
        sample.signature[pair][unit] = unit_signature(model, adapt_unit_e'(unit), pair);
        if (cycle > 0 && samples[cycle-1].signature[pair][unit] != sample.signature[pair][unit])
          samples[cycle-1].moved[pair] |= 1 << unit;
      end
    end
    samples.push_back(sample);
  end
  void'(samples.pop_back());
endfunction

// First cycle from which the pair's A_mse is held below the gate, -1 if none
function automatic int first_open(gate_sample_t samples[$], int pair, longint gate);
  foreach (samples[cycle]) if (samples[cycle].mse[pair] < gate) return cycle;
  return -1;
endfunction

// Units changed by the updates of cycles first to last, in all of them or only the gated ones
function automatic int moved_units(gate_sample_t samples[$], int pair, int first, int last,
                                   longint gate = -1);
  int found = 0;
  for (int cycle = first; cycle <= last; cycle++) begin
    if (samples[cycle].mse[pair] >= gate) found |= samples[cycle].moved[pair];
  end
  return found;
endfunction

// Follower SILENT in step 0 with GATE and every unit, A_mse at shift 4
function automatic void load_gate_step(bgt_ref_model model, longint gate);
  unity_gain(model);
  model.set_register(0, ADDR_STEP_CTRL, 'h0000_601F);
  model.set_register(0, ADDR_STEP_SHIFT, 'h0104_2210);
  model.set_register(0, ADDR_AVERAGE, 'h00FF_0884);
  model.set_register(0, ADDR_MSE_GATE, 32'(gate));
endfunction

// Pair 0 at 450 with TX code 1 and pair 1 at 400, so that the training errors are -62 and -112
function automatic void gate_input(ref port_event_t events[$], input int last_cycle);
  for (int cycle = 0; cycle <= last_cycle + 1; cycle++) begin
    for (int lane = 0; lane < LANES; lane++) begin
      events.push_back(port_event(cycle, 0, lane, 450, 1));
      events.push_back(port_event(cycle, 1, lane, 400));
    end
  end
endfunction

// MSE gate of the equalizer in a GATE step
task automatic gate_cases();
  bgt_ref_model gated = new();
  bgt_ref_model software = new();
  bgt_ref_model closed = new();
  bgt_ref_model frozen = new();
  phase_change_t phases[$];
  port_event_t events[$];
  port_event_t rail_events[$];
  gate_sample_t samples[$];
  int open;
  int rail;

  $display("smoke: gate cases");
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_SILENT)};
  gate_input(events, GATE_CYCLES);

  // Reset gate: pair 0 opens once its A_mse falls below it, pair 1 stays at or above it
  load_gate_step(gated, GATE_RESET);
  watch_gate(gated, phases, events, GATE_CYCLES, samples);
  open = first_open(samples, 0, GATE_RESET);
  $display("smoke: pair 0 A_mse below MSE_GATE from cycle %0d", open);
  expect_value("pair 0 opens after the step starts", 1, int'(open > 20 && open < GATE_CYCLES));
  expect_value("pair 0 A_mse in the last gated cycle at or above MSE_GATE", 1,
               int'(samples[open-1].mse[0] >= GATE_RESET));
  expect_value("pair 0 equalizer moved while gated", 0, moved_units(samples, 0, 0, open - 1
               ) & EQUALIZER_MASK);
  expect_value("pair 0 echo adapting while gated", 1 << ADAPT_ECHO, moved_units(
               samples, 0, 0, open - 1) & (1 << ADAPT_ECHO));
  expect_value("pair 0 equalizer updated in its first open cycle", EQUALIZER_MASK,
               samples[open].moved[0] & EQUALIZER_MASK);
  expect_value("pair 0 equalizer moved at or above MSE_GATE", 0, moved_units(
               samples, 0, 0, GATE_CYCLES, GATE_RESET) & EQUALIZER_MASK);
  expect_value("pair 1 never below MSE_GATE", -1, first_open(samples, 1, GATE_RESET));
  expect_value("pair 1 equalizer moved", 0, moved_units(samples, 1, 0, GATE_CYCLES
               ) & EQUALIZER_MASK);
  expect_value("pair 1 NEXT adapting while gated", 1 << ADAPT_NEXT, moved_units(
               samples, 1, 0, GATE_CYCLES) & (1 << ADAPT_NEXT));

  // Software mode with the same step and shifts gates nothing
  load_gate_step(software, GATE_RESET);
  software.set_register(0, ADDR_ADAPT_CTRL, 'h8000_001F);
  software.set_register(0, ADDR_ADAPT_STEP, 'h0104_2210);
  watch_gate(software, phases, events, GATE_CYCLES, samples);
  expect_value("pair 1 equalizer moved at or above MSE_GATE in software mode", EQUALIZER_MASK,
               moved_units(samples, 1, 0, GATE_CYCLES, GATE_RESET) & EQUALIZER_MASK);

  // MSE_GATE 0 holds the equalizer of every pair, the cancellers keep adapting
  load_gate_step(closed, 0);
  watch_gate(closed, phases, events, GATE_CYCLES, samples);
  for (int pair = 0; pair < 2; pair++) begin
    expect_value($sformatf("pair %0d equalizer moved with MSE_GATE 0", pair), 0, moved_units(
                 samples, pair, 0, GATE_CYCLES) & EQUALIZER_MASK);
  end
  expect_value("pair 0 echo adapting with MSE_GATE 0", 1 << ADAPT_ECHO, moved_units(
               samples, 0, 0, GATE_CYCLES) & (1 << ADAPT_ECHO));

  // FFE frozen and a rail sample of pair 0 ten cycles after it opens
  rail = open + 10;
  rail_events = events;
  rail_events.push_back(port_event(rail, 0, 0, 511, 1));
  load_gate_step(frozen, GATE_RESET);
  frozen.set_freeze(0, 1 << ADAPT_FFE);
  watch_gate(frozen, phases, rail_events, GATE_CYCLES, samples);
  expect_value("pair 0 opens in the same cycle with the FFE frozen", open, first_open(
               samples, 0, GATE_RESET));
  expect_value("pair 0 units updated in its first open cycle, FFE frozen",
               EQUALIZER_MASK & ~(1 << ADAPT_FFE), samples[open].moved[0] & EQUALIZER_MASK);
  expect_value("pair 0 frozen FFE moved", 0, moved_units(samples, 0, 0, GATE_CYCLES
               ) & (1 << ADAPT_FFE));
  expect_value("pair 0 A_mse below MSE_GATE in the hold-off", 1,
               int'(samples[rail+7].mse[0] < GATE_RESET));
  expect_value("pair 0 units updated before the hold-off",
               (1 << ADAPT_ECHO) | (1 << ADAPT_DFE) | (1 << ADAPT_GAIN), moved_units(
               samples, 0, rail + 1, rail + 6));
  expect_value("pair 0 units updated in the hold-off", 0, moved_units(
               samples, 0, rail + 7, rail + 21));
endtask

// MSE_GATE, STEP_CTRL.GATE and the start-up reset values
task automatic gate_register_cases();
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: gate register cases");
  phases = '{phase_from(0, PHASE_IDLE)};
  events = '{};
  expect_value("MSE_GATE in the map", 1, int'(register_in_map(ADDR_MSE_GATE)));
  expect_value("MSE_GATE writable", 0, int'(register_read_only(ADDR_MSE_GATE)));
  expect_value("MSE_GATE reset value", 'h0020_4D5C, int'(read_at(
               model, phases, events, 0, ADDR_MSE_GATE)));
  expect_value("STEP_CTRL[6] reset value", 'h0020_4C1F, int'(read_at(
               model, phases, events, 0, ADDR_STEP_CTRL + 8 * 6)));
  expect_value("STEP_CTRL[7] reset value", 'h0000_641F, int'(read_at(
               model, phases, events, 0, ADDR_STEP_CTRL + 8 * 7)));
  expect_value("STATUS_HOLD reset value", 'h0800_2000, int'(read_at(
               model, phases, events, 0, ADDR_STATUS_HOLD)));
  expect_value("MSE_OK_TRAINING reset value", 'h0008_2000, int'(read_at(
               model, phases, events, 0, ADDR_MSE_OK_TRAINING)));

  // Write ones, then a word with bit 31 set
  model.write_register(0, ADDR_MSE_GATE, 'hFFFF_FFFF);
  model.write_register(0, ADDR_STEP_CTRL + 8 * 6, 'hFFFF_FFFF);
  expect_value("MSE_GATE after a write of ones", 'h7FFF_FFFF, int'(read_at(
               model, phases, events, 1, ADDR_MSE_GATE)));
  expect_value("STEP_CTRL[6] after a write of ones", 'hFFFF_FF7F, int'(read_at(
               model, phases, events, 1, ADDR_STEP_CTRL + 8 * 6)));
  model.write_register(1, ADDR_MSE_GATE, 'h8000_0001);
  expect_value("MSE_GATE after a write of 0x8000_0001", 1, int'(read_at(
               model, phases, events, 2, ADDR_MSE_GATE)));
endtask

// FFE tap 3 at 0 after reset and after every reinitialization, and no register at 0x01C
task automatic pre_tap_cases();
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: FFE tap 3 cases");
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_DATA), phase_from(60, PHASE_IDLE)};
  events = '{};

  // Address 0x01C unmapped, taps 3 and 4 at reset
  expect_value("0x01C in the map", 0, int'(register_in_map('h01C)));
  drive(model, phases, events, 0);
  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    expect_value($sformatf("FFE tap 3 of pair %0d after reset", pair), 0, model.coef_value(
                 COEF_UNIT_FFE, pair, 0, FFE_CURSOR - 1));
  end
  expect_value("FFE main tap after reset", 262144, model.coef_value(COEF_UNIT_FFE, 1, 0, FFE_CURSOR
               ));

  // RETRAIN written in cycle 10 clears a loaded tap 3 at the end of cycle 11
  model.load_coef(5, COEF_UNIT_FFE, 3, 0, FFE_CURSOR - 1, 327680);
  model.write_register(10, ADDR_RETRAIN, 1);
  drive(model, phases, events, 10);
  expect_value("FFE tap 3 loaded before the RETRAIN", 327680, model.coef_value(
               COEF_UNIT_FFE, 3, 0, FFE_CURSOR - 1));
  drive(model, phases, events, 11);
  expect_value("FFE tap 3 after the RETRAIN", 0, model.coef_value(
               COEF_UNIT_FFE, 3, 0, FFE_CURSOR - 1));

  // Cold restart at the end of cycle 61
  model.load_coef(40, COEF_UNIT_FFE, 2, 0, FFE_CURSOR - 1, 1000);
  drive(model, phases, events, 60);
  expect_value("FFE tap 3 loaded before IDLE", 1000, model.coef_value(
               COEF_UNIT_FFE, 2, 0, FFE_CURSOR - 1));
  drive(model, phases, events, 61);
  expect_value("FFE tap 3 after the cold restart", 0, model.coef_value(
               COEF_UNIT_FFE, 2, 0, FFE_CURSOR - 1));
endtask

// Symbols 40 to 43 of pairs 0 to 2 at unity gain with the main tap alone, pair 1 negated
function automatic void polarity_input(ref port_event_t events[$]);
  for (int pair = 0; pair < 3; pair++) begin
    events.push_back(port_event(20, pair, 0, 300));
    events.push_back(port_event(20, pair, 1, 100));
    events.push_back(port_event(21, pair, 0, -200));
  end
endfunction

// A_pol from v[m] = a[m] * (x[m] + x[m+1]), its hold, restart and IDLE wait
task automatic polarity_cases();
  bgt_ref_model model = new();
  bgt_ref_model idle = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: polarity average cases");
  expect_value("POLARITY[3] in the map", 1, int'(register_in_map(ADDR_POLARITY + 12)));
  expect_value("POLARITY[0] read-only", 1, int'(register_read_only(ADDR_POLARITY)));
  unity_gain(model);
  model.set_register(0, ADDR_ADAPT_CTRL, SOFTWARE);
  model.load_coef(0, COEF_UNIT_FFE, 1, 0, FFE_CURSOR, -262144);
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_DATA), phase_from(60, PHASE_SILENT)};
  events = '{};
  polarity_input(events);
  events.push_back(port_event(23, 2, 1, 511));

  // Pair 0: v = 400, 0 in cycle 29 and 200, 0 in cycle 30. Pair 1 negated: v = -400, 0, then
  // -200, 0, read sign-extended. Pair 2 held off in cycles 30 to 44 by its rail sample of cycle 23.
  expect_value("POLARITY[0] before symbol 40", 0, int'(read_at(
               model, phases, events, 29, ADDR_POLARITY)));
  expect_value("POLARITY[0] after symbols 40 and 41", 398, int'(read_at(
               model, phases, events, 30, ADDR_POLARITY)));
  expect_value("POLARITY[1] after symbols 40 and 41", 'hFFFF_FE71, int'(read_at(
               model, phases, events, 30, ADDR_POLARITY + 4)));
  expect_value("POLARITY[2] in the first held-off cycle", 398, int'(read_at(
               model, phases, events, 30, ADDR_POLARITY + 8)));
  expect_value("POLARITY[0] after symbols 42 and 43", 593, int'(read_at(
               model, phases, events, 31, ADDR_POLARITY)));
  expect_value("POLARITY[1] after symbols 42 and 43", 'hFFFF_FDAC, int'(read_at(
               model, phases, events, 31, ADDR_POLARITY + 4)));
  expect_value("POLARITY[0] after two zero symbols", 587, int'(read_at(
               model, phases, events, 32, ADDR_POLARITY)));
  expect_value("POLARITY[1] after two zero symbols", 'hFFFF_FDB0, int'(read_at(
               model, phases, events, 32, ADDR_POLARITY + 4)));
  expect_value("POLARITY[2] after the last held-off cycle", 398, int'(read_at(
               model, phases, events, 45, ADDR_POLARITY + 8)));
  expect_value("POLARITY[2] after the hold-off", 394, int'(read_at(
               model, phases, events, 46, ADDR_POLARITY + 8)));

  // Restart at the end of the first SILENT cycle 61
  expect_value("POLARITY[0] in the first SILENT cycle", 446, int'(read_at(
               model, phases, events, 61, ADDR_POLARITY)));
  expect_value("POLARITY[0] after the restart", 0, int'(read_at(
               model, phases, events, 62, ADDR_POLARITY)));

  // No update in IDLE
  unity_gain(idle);
  idle.set_register(0, ADDR_ADAPT_CTRL, SOFTWARE);
  phases = '{phase_from(0, PHASE_IDLE)};
  expect_value("POLARITY[0] in IDLE", 0, int'(read_at(idle, phases, events, 40, ADDR_POLARITY)));
endtask

// Status registers for the polarity rules: thresholds that every pair meets, short holds
function automatic void polarity_status(bgt_ref_model model, int status_pairs, int ok_hold,
                                        bit software = 1);
  model.set_register(0, ADDR_ADAPT_CTRL, software ? SOFTWARE : 0);
  model.set_register(0, ADDR_AVERAGE, 'h00F0_088A | (status_pairs << 16));
  model.set_register(0, ADDR_SIGNAL_PAM5, 0);
  model.set_register(0, ADDR_MSE_OK_PAM5, 'h7FFF_FFFF);
  model.set_register(0, ADDR_MSE_FAIL_PAM5, 'h7FFF_FFFF);
  model.set_register(0, ADDR_STATUS_HOLD, 'h0008_0000 | ok_hold);
  model.set_register(0, ADDR_TIMERS, 'h0400_0000);
endfunction

// A pair whose decisions turn negative fails, a pair with A_pol 0 is neither good nor failing
task automatic polarity_status_cases();
  bgt_ref_model negated = new();
  bgt_ref_model joined = new();
  bgt_ref_model silent = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int words[NUM_PAIRS][LANES] = '{'{400, 400}, '{400, 400}, '{0, 0}, '{0, 0}};

  $display("smoke: polarity status cases");
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_DATA)};
  constant_input(events, words, 320);

  // Pairs 0 and 1 at 400 decide +2, so v = 1600 and OK comes 8 cycles after cycle 9
  polarity_status(negated, 'h3, 8);
  negated.load_coef(100, COEF_UNIT_FFE, 1, 0, FFE_CURSOR, -262144);
  drive(negated, phases, events, 16);
  expect_value("status held in cycle 17", 0, int'(negated.loc_rcvr_status()));
  drive(negated, phases, events, 17);
  expect_value("status held in cycle 18", 1, int'(negated.loc_rcvr_status()));

  // Pair 1 negated from symbol 194: v = -1600 from cycle 106, A_pol negative from cycle 161
  expect_value("POLARITY[1] before the negated symbols", 217839, int'(read_at(
               negated, phases, events, 106, ADDR_POLARITY + 4)));
  expect_value("POLARITY[1] in cycle 160", 1498, int'(read_at(
               negated, phases, events, 160, ADDR_POLARITY + 4)));
  expect_value("POLARITY[1] in cycle 161", -1708, int'(read_at(
               negated, phases, events, 161, ADDR_POLARITY + 4)));
  drive(negated, phases, events, 167);
  expect_value("status held in cycle 168", 1, int'(negated.loc_rcvr_status()));
  drive(negated, phases, events, 168);
  expect_value("status dropped after 8 failing cycles", 0, int'(negated.loc_rcvr_status()));
  expect_value("CNT_RETRAIN read in cycle 170", 1, int'(read_at(
               negated, phases, events, 170, ADDR_CNT_RETRAIN)));
  drive(negated, phases, events, 300);
  expect_value("status with pair 1 negative", 0, int'(negated.loc_rcvr_status()));

  // Pair 2 with zero input joins STATUS_PAIRS in cycle 50: not failing, so the status stays OK
  polarity_status(joined, 'h1, 8);
  joined.set_register(50, ADDR_AVERAGE, 'h00F5_088A);
  drive(joined, phases, events, 17);
  expect_value("status held in cycle 18, pair 0 counted", 1, int'(joined.loc_rcvr_status()));
  drive(joined, phases, events, 120);
  expect_value("status with pair 2 at A_pol 0 counted", 1, int'(joined.loc_rcvr_status()));
  expect_value("POLARITY[2] with zero input", 0, int'(read_at(
               joined, phases, events, 121, ADDR_POLARITY + 8)));

  // Counted from the start, pair 2 is never good
  polarity_status(silent, 'h5, 8);
  drive(silent, phases, events, 120);
  expect_value("status with pair 2 at A_pol 0 counted from reset", 0,
               int'(silent.loc_rcvr_status()));
endtask

// The good run pauses over the hold-off of a counted pair
task automatic holdoff_pause_cases();
  bgt_ref_model plain = new();
  bgt_ref_model paused = new();
  bgt_ref_model outside = new();
  phase_change_t phases[$];
  port_event_t events[$];
  port_event_t rail_events[$];
  int held;

  $display("smoke: hold-off pause cases");
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_DATA)};
  constant_input(events, '{default: '{default: 400}}, 120);
  rail_events = events;
  rail_events.push_back(port_event(20, 1, 0, 511));

  // Every pair good from cycle 10 with OK_HOLD 40: OK at the end of cycle 49
  polarity_status(plain, 'hF, 40);
  drive(plain, phases, events, 48);
  expect_value("status held in cycle 49 without a rail sample", 0, int'(plain.loc_rcvr_status()));
  drive(plain, phases, events, 49);
  expect_value("status held in cycle 50 without a rail sample", 1, int'(plain.loc_rcvr_status()));

  // A rail sample of pair 1 in cycle 20 holds it off in cycles 27 to 41: OK 15 cycles later
  polarity_status(paused, 'hF, 40);
  expect_value("HOLDOFF read in cycle 27", 2, int'(read_at(
               paused, phases, rail_events, 27, ADDR_STATUS) >> 12) & 'hF);
  held = int'(read_at(paused, phases, rail_events, 27, ADDR_POLARITY + 4));
  expect_value("POLARITY[1] held through the hold-off", held, int'(read_at(
               paused, phases, rail_events, 42, ADDR_POLARITY + 4)));
  drive(paused, phases, rail_events, 49);
  expect_value("status held in cycle 50 with the run paused", 0, int'(paused.loc_rcvr_status()));
  drive(paused, phases, rail_events, 63);
  expect_value("status held in cycle 64 with the run paused", 0, int'(paused.loc_rcvr_status()));
  drive(paused, phases, rail_events, 64);
  expect_value("status held in cycle 65 with the run paused", 1, int'(paused.loc_rcvr_status()));

  // The same rail sample on a pair outside STATUS_PAIRS does not pause the run
  polarity_status(outside, 'hD, 40);
  drive(outside, phases, rail_events, 49);
  expect_value("status held in cycle 50, held-off pair not counted", 1,
               int'(outside.loc_rcvr_status()));
endtask

// Pair 1 of the polarity status run negated by its main tap, with the schedule adapting nothing
function automatic void negated_setup(bgt_ref_model model, int negate_cycle, bit software);
  polarity_status(model, 'h3, 8, software);
  model.set_register(0, ADDR_STEP_CTRL + 8 * 15, 'h0000_2000);
  model.load_coef(negate_cycle, COEF_UNIT_FFE, 1, 0, FFE_CURSOR, -262144);
endfunction

function automatic int main_tap(bgt_ref_model model, int pair);
  return model.coef_value(COEF_UNIT_FFE, pair, 0, FFE_CURSOR);
endfunction

// A pair below 0 on A_pol for FAIL_HOLD cycles has its FFE, DFE and gain trim started again
task automatic negated_pair_cases();
  bgt_ref_model fired = new();
  bgt_ref_model frozen = new();
  bgt_ref_model software = new();
  bgt_ref_model held = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int words[NUM_PAIRS][LANES] = '{'{400, 400}, '{400, 400}, '{0, 0}, '{0, 0}};

  $display("smoke: negated pair cases");
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_DATA)};
  constant_input(events, words, 600);

  // Negated from cycle 100, A_pol of pair 1 below 0 from cycle 161, so the rule fires in 168
  negated_setup(fired, 100, 0);
  fired.load_coef(100, COEF_UNIT_FFE, 1, 0, FFE_CURSOR + 1, 640);
  fired.load_coef(100, COEF_UNIT_DFE, 1, 0, 7, 2000);
  fired.load_coef(100, COEF_UNIT_GAIN, 1, 0, 0, 65536);
  fired.load_coef(100, COEF_UNIT_ECHO, 1, 0, 3, 5000);
  fired.load_coef(100, COEF_UNIT_DFE, 0, 0, 7, 2000);
  fired.load_coef(169, COEF_UNIT_DFE, 1, 0, 3, 1234);
  expect_value("POLARITY[1] in cycle 160", 1498, int'(read_at(
               fired, phases, events, 160, ADDR_POLARITY + 4)));
  expect_value("POLARITY[1] in cycle 161", -1708, int'(read_at(
               fired, phases, events, 161, ADDR_POLARITY + 4)));
  drive(fired, phases, events, 167);
  expect_value("negated main tap in cycle 168", -262144, main_tap(fired, 1));
  expect_value("status in cycle 168", 1, int'(fired.loc_rcvr_status()));
  drive(fired, phases, events, 168);
  expect_value("rule fired in cycle 168", 1, int'(fired.seq.negated_event[1]));
  expect_value("pair 0 not fired", 0, int'(fired.seq.negated_event[0]));
  expect_value("status dropped with the rule", 0, int'(fired.loc_rcvr_status()));
  expect_value("main tap of pair 1 from FFE_MAIN_INIT", 262144, main_tap(fired, 1));
  expect_value("FFE tap 5 of pair 1 cleared", 0, fired.coef_value(
               COEF_UNIT_FFE, 1, 0, FFE_CURSOR + 1));
  expect_value("DFE tap 7 of pair 1 cleared", 0, fired.coef_value(COEF_UNIT_DFE, 1, 0, 7));
  expect_value("gain trim of pair 1 from GAIN_INIT", 196608, fired.coef_value(
               COEF_UNIT_GAIN, 1, 0, 0));
  expect_value("DFE tap 3 of pair 1 loaded in the same cycle", 1234, fired.coef_value(
               COEF_UNIT_DFE, 1, 0, 3));
  expect_value("echo tap of pair 1 kept", 5000, fired.coef_value(COEF_UNIT_ECHO, 1, 0, 3));
  expect_value("DFE tap 7 of pair 0 kept", 2000, fired.coef_value(COEF_UNIT_DFE, 0, 0, 7));
  expect_value("POLARITY[1] after the rule", 0, int'(read_at(
               fired, phases, events, 169, ADDR_POLARITY + 4)));
  expect_value("MSE[1] after the rule", 'h7FFF_FFFF, int'(read_at(
               fired, phases, events, 169, ADDR_MSE + 4)));
  expect_value("SIGNAL[1] kept with SIGNAL[0]", int'(read_at(fired, phases, events, 169, ADDR_SIGNAL
               )), int'(read_at(fired, phases, events, 169, ADDR_SIGNAL + 4)));

  // The symbols read by the FFE before cycle 169 are still negated, so A_pol restarts from 0 with
  // v = -1600: -1600, then -1600 + rshift(-409600 + 1600, 8) = -3194
  expect_value("POLARITY[1] one cycle after the rule", -3194, int'(read_at(
               fired, phases, events, 170, ADDR_POLARITY + 4)));

  // A frozen FFE keeps its taps while the DFE and gain trim start again
  negated_setup(frozen, 100, 0);
  frozen.set_register(0, ADDR_FREEZE, 1 << ADAPT_FFE);
  frozen.load_coef(100, COEF_UNIT_DFE, 1, 0, 7, 2000);
  drive(frozen, phases, events, 168);
  expect_value("frozen main tap kept", -262144, main_tap(frozen, 1));
  expect_value("DFE tap 7 cleared beside a frozen FFE", 0, frozen.coef_value(COEF_UNIT_DFE, 1, 0, 7
               ));

  // Software mode until cycle 200 restarts the run, so the rule fires 8 cycles later, in 207
  negated_setup(software, 100, 1);
  software.set_register(200, ADDR_ADAPT_CTRL, 0);
  drive(software, phases, events, 199);
  expect_value("main tap kept in software mode", -262144, main_tap(software, 1));
  expect_value("POLARITY[1] kept negative in software mode", 1, int'(read_at(
               software, phases, events, 200, ADDR_POLARITY + 4) >> 31));
  drive(software, phases, events, 206);
  expect_value("main tap in cycle 207", -262144, main_tap(software, 1));
  drive(software, phases, events, 207);
  expect_value("main tap after software mode ends", 262144, main_tap(software, 1));

  // DATA runs steps 13, 14 and 15 from cycles 4, 261 and 518, step 14 holding the status.
  // Negated from cycle 179, A_pol is below 0 from cycle 257, so the run holds 4 over step 14 and
  // the rule fires in cycle 521, not 168 + 353 or 525.
  negated_setup(held, 179, 0);
  held.set_register(0, ADDR_SCHED_START, 'h0F8F_0D30);
  held.set_register(0, ADDR_STEP_CTRL + 8 * 13, 'h0001_0000);
  held.set_register(0, ADDR_STEP_CTRL + 8 * 14, 'h0001_0800);
  expect_value("POLARITY[1] in cycle 256", 960, int'(read_at(
               held, phases, events, 256, ADDR_POLARITY + 4)));
  expect_value("POLARITY[1] in cycle 257", -2242, int'(read_at(
               held, phases, events, 257, ADDR_POLARITY + 4)));
  expect_value("STEP in cycle 261", 14, status_step(read_at(held, phases, events, 261, ADDR_STATUS)
               ));
  expect_value("STEP in cycle 518", 15, status_step(read_at(held, phases, events, 518, ADDR_STATUS)
               ));
  drive(held, phases, events, 517);
  expect_value("run held over the status-hold step", 4, held.seq.negated_run[1]);
  expect_value("main tap kept through the held step", -262144, main_tap(held, 1));
  drive(held, phases, events, 520);
  expect_value("main tap in cycle 521", -262144, main_tap(held, 1));
  drive(held, phases, events, 521);
  expect_value("main tap after the paused run", 262144, main_tap(held, 1));
endtask

// Sequencer events counted at the end of their own cycle
task automatic event_count_cases();
  bgt_ref_model overload = new();
  bgt_ref_model maxwait = new();
  bgt_ref_model retrain = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: event count cases");

  // A rail sample on pair 0 in cycle 30 starts the hold-off in cycle 37
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_DATA)};
  events = '{port_event(30, 0, 0, 511)};
  expect_value("CNT_OVERLOAD[0] read in cycle 37", 0, int'(read_at(
               overload, phases, events, 37, ADDR_CNT_OVERLOAD)));
  expect_value("STICKY read in cycle 37", 0, int'(read_at(overload, phases, events, 37, ADDR_STICKY
               )));
  expect_value("CNT_OVERLOAD[0] read in cycle 38", 1, int'(read_at(
               overload, phases, events, 38, ADDR_CNT_OVERLOAD)));
  expect_value("STICKY.OVERLOAD[0] read in cycle 38", 'h100, int'(read_at(
               overload, phases, events, 38, ADDR_STICKY)));

  // MAXWAIT 1 in SILENT from cycle 5 expires at the end of cycle 262
  maxwait.set_register(0, ADDR_TIMERS, 'h0001_0000);
  phases = '{phase_from(0, PHASE_IDLE), phase_from(4, PHASE_SILENT)};
  events = '{};
  expect_value("CNT_MAXWAIT read in cycle 262", 0, int'(read_at(
               maxwait, phases, events, 262, ADDR_CNT_MAXWAIT)));
  expect_value("STICKY read in cycle 262", 0, int'(read_at(maxwait, phases, events, 262, ADDR_STICKY
               )));
  expect_value("CNT_MAXWAIT read in cycle 263", 1, int'(read_at(
               maxwait, phases, events, 263, ADDR_CNT_MAXWAIT)));
  expect_value("STICKY.MAXWAIT read in cycle 263", 1, int'(read_at(
               maxwait, phases, events, 263, ADDR_STICKY)));

  // OK from cycle 4 with no counted pair, then a RETRAIN that drops it at the end of cycle 17
  retrain.set_register(0, ADDR_AVERAGE, 'h0000_088A);
  retrain.set_register(0, ADDR_STATUS_HOLD, 'h0001_0001);
  retrain.set_register(0, ADDR_TIMERS, 0);
  retrain.write_register(16, ADDR_RETRAIN, 1);
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_DATA)};
  drive(retrain, phases, events, 16);
  expect_value("status in cycle 17", 1, int'(retrain.loc_rcvr_status()));
  expect_value("CNT_RETRAIN read in cycle 17", 0, int'(read_at(
               retrain, phases, events, 17, ADDR_CNT_RETRAIN)));
  expect_value("STICKY read in cycle 17", 0, int'(read_at(retrain, phases, events, 17, ADDR_STICKY
               )));
  expect_value("CNT_RETRAIN read in cycle 18", 1, int'(read_at(
               retrain, phases, events, 18, ADDR_CNT_RETRAIN)));
  expect_value("status in cycle 18", 0, int'(retrain.loc_rcvr_status()));
  expect_value("STICKY.RETRAIN read in cycle 18", 2, int'(read_at(
               retrain, phases, events, 18, ADDR_STICKY)));
endtask

// Follower in SILENT with D = 1000 from zero decisions in both symbol sets and FREQ_LIMIT 100, so that I is wound from
// the 24000 held in cycle 7. Step 0 acquires for 256 cycles and step 1 acquires until the end.
function automatic void windup_setup(bgt_ref_model model);
  model.set_register(0, ADDR_STEP_CTRL, 'h0001_0200);
  model.set_register(0, ADDR_STEP_CTRL + 8, 'h0000_2200);
  model.set_register(0, ADDR_TIMING_TARGET, 'hFC18_FC18);
  model.set_register(0, ADDR_TIMING_LIMIT, 100);
endfunction

// I clamped at 25600 under software ACQUIRE in IDLE, then the schedule in another phase or role
task automatic windup_kept_case(string what, phase_e phase, bit role, bit software);
  bgt_ref_model model = new();
  phase_change_t phases[$];
  port_event_t events[$];

  windup_setup(model);
  model.set_register(0, ADDR_ADAPT_CTRL, 'h8000_0200);
  if (!software) model.set_register(20, ADDR_ADAPT_CTRL, 0);
  phases = '{phase_from(0, PHASE_IDLE), phase_from(30, phase, role)};
  events = '{};
  expect_value({what, ", TIMING_FREQ in cycle 30"}, 25600, int'(read_at(
               model, phases, events, 30, ADDR_TIMING_FREQ)));
  expect_value({what, ", TIMING_FREQ in cycle 4400"}, 25600, int'(read_at(
               model, phases, events, 4400, ADDR_TIMING_FREQ)));
  expect_value({what, ", MSE[0] below its maximum in cycle 4400"}, 1, int'(read_at(
               model, phases, events, 4400, ADDR_MSE) < 'h7FFF_FFFF));
endtask

// Windup restart of the follower's frequency in SILENT
task automatic windup_cases();
  bgt_ref_model model = new();
  bgt_ref_model raised = new();
  bgt_ref_model expiries = new();
  phase_change_t phases[$];
  port_event_t events[$];

  $display("smoke: windup cases");
  phases = '{phase_from(0, PHASE_IDLE), phase_from(2, PHASE_SILENT)};
  events = '{};

  // Steps 0 and 1 from cycles 4 and 261, I wound from cycle 7 and clamped from cycle 8 on, so the
  // rule fires in cycle 7 + 4095 = 4102
  windup_setup(model);
  model.set_register(0, ADDR_FREEZE, 1 << ADAPT_DFE);
  load_every_unit(model);
  expect_value("TIMING_FREQ in cycle 6", 16000, int'(read_at(
               model, phases, events, 6, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ in cycle 7", 24000, int'(read_at(
               model, phases, events, 7, ADDR_TIMING_FREQ)));
  expect_value("STEP in cycle 261", 1, status_step(read_at(model, phases, events, 261, ADDR_STATUS)
               ));
  expect_value("TIMING_FREQ in cycle 4102", 25600, int'(read_at(
               model, phases, events, 4102, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE in cycle 4102", 7257331, int'(read_at(
               model, phases, events, 4102, ADDR_TIMING_PHASE)));
  expect_value("MSE[0] below its maximum in cycle 4102", 1, int'(read_at(
               model, phases, events, 4102, ADDR_MSE) < 'h7FFF_FFFF));
  expect_value("STEP in cycle 4102", 1, status_step(
               read_at(model, phases, events, 4102, ADDR_STATUS)));
  expect_value("units loaded before the rule fires", 'h1F, loaded_units(model));

  // I is 0 and PHI took its update; the two updates after it use the cleared D = 0
  drive(model, phases, events, 4102);
  expect_value("rule fired in cycle 4102", 1, int'(model.seq.windup_clear));
  expect_value("FFE and gain trim reinitialized", (1 << ADAPT_FFE) | (1 << ADAPT_GAIN),
               initial_units(model));
  expect_value("echo, NEXT and frozen DFE kept",
               (1 << ADAPT_ECHO) | (1 << ADAPT_NEXT) | (1 << ADAPT_DFE), loaded_units(model));
  expect_value("TIMING_FREQ in cycle 4103", 0, int'(read_at(
               model, phases, events, 4103, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE in cycle 4103", 7273431, int'(read_at(
               model, phases, events, 4103, ADDR_TIMING_PHASE)));
  expect_value("STEP in cycle 4103", 0, status_step(
               read_at(model, phases, events, 4103, ADDR_STATUS)));
  expect_value("MSE[0] restarted", 'h7FFF_FFFF, int'(read_at(model, phases, events, 4103, ADDR_MSE
               )));
  expect_value("CNT_FREQ_CLAMP in cycle 4104, the clamp of cycle 4102 included", 4096, int'(read_at(
               model, phases, events, 4104, ADDR_CNT_FREQ_CLAMP)));
  expect_value("TIMING_PHASE in cycle 4105", 7273431, int'(read_at(
               model, phases, events, 4105, ADDR_TIMING_PHASE)));
  expect_value("TIMING_FREQ in cycle 4105", 0, int'(read_at(
               model, phases, events, 4105, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ in cycle 4106", 8000, int'(read_at(
               model, phases, events, 4106, ADDR_TIMING_FREQ)));
  expect_value("TIMING_PHASE in cycle 4106", 7289431, int'(read_at(
               model, phases, events, 4106, ADDR_TIMING_PHASE)));
  expect_value("CNT_FREQ_CLAMP in cycle 4109, before the next clamp", 4096, int'(read_at(
               model, phases, events, 4109, ADDR_CNT_FREQ_CLAMP)));
  expect_value("STEP in cycle 4359", 0, status_step(
               read_at(model, phases, events, 4359, ADDR_STATUS)));
  expect_value("STEP in cycle 4360", 1, status_step(
               read_at(model, phases, events, 4360, ADDR_STATUS)));
  expect_value("CNT_MAXWAIT", 0, int'(read_at(model, phases, events, 4110, ADDR_CNT_MAXWAIT)));

  // Wound again from cycle 4108, so the next restart comes at the end of cycle 8203
  expect_value("TIMING_FREQ in cycle 8203", 25600, int'(read_at(
               model, phases, events, 8203, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ in cycle 8204", 0, int'(read_at(
               model, phases, events, 8204, ADDR_TIMING_FREQ)));

  // FREQ_LIMIT 115 from cycle 3000 puts 25600 inside the margin of 25760 for that one cycle, and
  // the update clamps I to 29440, so the run starts again in cycle 3001 and fires in 7096
  windup_setup(raised);
  raised.set_register(3000, ADDR_TIMING_LIMIT, 115);
  expect_value("TIMING_FREQ at the raised limit in cycle 4103", 29440, int'(read_at(
               raised, phases, events, 4103, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ in cycle 7096", 29440, int'(read_at(
               raised, phases, events, 7096, ADDR_TIMING_FREQ)));
  expect_value("TIMING_FREQ in cycle 7097", 0, int'(read_at(
               raised, phases, events, 7097, ADDR_TIMING_FREQ)));

  // MAXWAIT 8 expires every 2049 cycles from cycle 2052, and each expiry restarts the run
  windup_setup(expiries);
  expiries.set_register(0, ADDR_TIMERS, 'h0008_0004);
  expect_value("TIMING_FREQ kept over maxwait restarts", 25600, int'(read_at(
               expiries, phases, events, 8300, ADDR_TIMING_FREQ)));
  expect_value("CNT_MAXWAIT in cycle 8300", 4, int'(read_at(
               expiries, phases, events, 8300, ADDR_CNT_MAXWAIT)));

  // No rule for the leader, in TRAINING or in software mode
  windup_kept_case("leader in SILENT", PHASE_SILENT, 1, 0);
  windup_kept_case("follower in TRAINING", PHASE_TRAINING, 0, 0);
  windup_kept_case("follower in SILENT in software mode", PHASE_SILENT, 0, 1);
endtask

// Leader in TRAINING with the ADC at 0, every pair failing on A_sig, only pair 1 counted
function automatic void collapse_setup(bgt_ref_model model, int unsigned hold);
  model.set_register(0, ADDR_AVERAGE, 'h0002_088A);
  model.set_register(0, ADDR_STEP_CTRL + 8 * 8, 'h0000_A000);
  model.set_register(0, ADDR_STEP_CTRL + 8 * 9, 'h0000_A000);
  model.set_register(0, ADDR_COLLAPSE_STEP, 9);
  model.set_register(0, ADDR_COLLAPSE_HOLD, hold);
  model.load_coef(1, COEF_UNIT_DFE, 1, 0, 2, 3000);
  model.load_coef(1, COEF_UNIT_DFE, 0, 0, 2, 3000);
endfunction

function automatic int ffe_tap(bgt_ref_model model, int pair, int offset);
  return model.coef_value(COEF_UNIT_FFE, pair, 0, FFE_CURSOR + offset);
endfunction

// Collapse restart: firing, second start, jump, return to the first start, meeting a RETRAIN
task automatic collapse_cases();
  bgt_ref_model model = new();
  bgt_ref_model off = new();
  bgt_ref_model ok = new();
  phase_change_t phases[$];
  port_event_t events[$];
  int fires;

  $display("smoke: collapse restart cases");
  phases = '{phase_from(0, PHASE_IDLE, 1), phase_from(2, PHASE_TRAINING, 1)};

  // TRAINING is held from cycle 3 and step 8 applies from cycle 4, so FAILING 16 fires in 19
  collapse_setup(model, 16);
  drive(model, phases, events, 18);
  expect_value("no firing in cycle 18", 0, int'(model.seq.collapse_event[1]));
  drive(model, phases, events, 19);
  expect_value("pair 1 fires in cycle 19", 1, int'(model.seq.collapse_event[1]));
  expect_value("pair 0 outside STATUS_PAIRS", 0, int'(model.seq.collapse_event[0]));
  expect_value("ALT of pair 1 set", 1, int'(model.seq.alt[1]));
  expect_value("tap P-1 of pair 1 at FFE_ALT_PRE_INIT", 196608, ffe_tap(model, 1, -1));
  expect_value("main tap of pair 1 at FFE_MAIN_INIT", 262144, ffe_tap(model, 1, 0));
  expect_value("tap P+1 of pair 1 at FFE_ALT_POST_INIT", -65536, ffe_tap(model, 1, 1));
  expect_value("DFE tap 2 of pair 1 cleared", 0, model.coef_value(COEF_UNIT_DFE, 1, 0, 2));
  expect_value("DFE tap 2 of pair 0 kept", 3000, model.coef_value(COEF_UNIT_DFE, 0, 0, 2));
  expect_value("tap P-1 of pair 0 at the first start", 0, ffe_tap(model, 0, -1));
  expect_value("STEP in cycle 20", 9, status_step(read_at(model, phases, events, 20, ADDR_STATUS)));
  expect_value("COLLAPSE_START in cycle 20", 2, int'(read_at(
               model, phases, events, 20, ADDR_COLLAPSE_START)));
  expect_value("MSE[1] in cycle 20", 'h7FFF_FFFF, int'(read_at(
               model, phases, events, 20, ADDR_MSE + 4)));

  // The runs restart at the firing, so the next one comes 16 cycles later, back to the first start
  drive(model, phases, events, 34);
  expect_value("no firing in cycle 34", 0, int'(model.seq.collapse_event[1]));
  drive(model, phases, events, 35);
  expect_value("pair 1 fires again in cycle 35", 1, int'(model.seq.collapse_event[1]));
  expect_value("ALT of pair 1 clear", 0, int'(model.seq.alt[1]));
  expect_value("tap P-1 of pair 1 at the first start", 0, ffe_tap(model, 1, -1));
  expect_value("tap P+1 of pair 1 at the first start", 0, ffe_tap(model, 1, 1));

  // A RETRAIN acting in the third firing's cycle 51 wins: first step, first start
  model.write_register(50, ADDR_RETRAIN, 1);
  drive(model, phases, events, 51);
  expect_value("pair 1 fires in cycle 51", 1, int'(model.seq.collapse_event[1]));
  expect_value("no jump beside the RETRAIN", 0, int'(model.seq.collapse_jump));
  expect_value("ALT cleared by the RETRAIN", 0, int'(model.seq.alt[1]));
  expect_value("tap P-1 of pair 1 after the RETRAIN", 0, ffe_tap(model, 1, -1));
  expect_value("STEP in cycle 52", 8, status_step(read_at(model, phases, events, 52, ADDR_STATUS)));

  // Both holds at 0 turn the rule off
  collapse_setup(off, 0);
  fires = 0;
  while (off.cycle < 200) begin
    drive(off, phases, events, off.cycle);
    if (off.seq.collapse_event[1]) fires++;
  end
  expect_value("no firing with both holds 0", 0, fires);

  // SLOW alone fires for a pair that is not good, the FFE frozen and the status OK stop it
  collapse_setup(ok, 'h0010_0000);
  ok.set_register(0, ADDR_FREEZE, 1 << ADAPT_FFE);
  ok.set_register(30, ADDR_FREEZE, 0);
  drive(ok, phases, events, 44);
  expect_value("no firing with the FFE frozen up to cycle 29", 0, int'(ok.seq.alt[1]));
  expect_value("no firing in cycle 44", 0, int'(ok.seq.collapse_event[1]));
  drive(ok, phases, events, 45);
  expect_value("SLOW fires 16 cycles after the FFE is released", 1, int'(ok.seq.collapse_event[1]));
  // Force the held status to OK, which no pair of this input reaches
  ok.seq.status = 1;
  fires = 0;
  while (ok.cycle < 100) begin
    drive(ok, phases, events, ok.cycle);
    ok.seq.status = 1;
    if (ok.seq.collapse_event[1]) fires++;
  end
  expect_value("no firing while the status is OK", 0, fires);
endtask
