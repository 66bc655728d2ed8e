// Bourget-DSP top-level tests

package bgt_tests_pkg;
  import bgt_pkg::*;
  import bgt_tb_pkg::*;

  localparam int SETTLE_CYCLES = 300;
  localparam real SNR_TOLERANCE_DB = 0.5;
  localparam real CANCEL_TARGET_DB = 45.0;

  // Identifier and register offsets
  localparam int unsigned BLOCK_ID = 32'h4247_5403;
  localparam int ADDR_FFE_MAIN_INIT = 'h034;
  localparam int ADDR_GAIN_INIT = 'h038;
  localparam int ADDR_RETRAIN = 'h03C;
  localparam int ADDR_STICKY = 'h07C;
  localparam int ADDR_CNT_SLIP_FWD = 'h090;
  localparam int ADDR_CNT_SLIP_BACK = 'h094;
  localparam int ADDR_CNT_TIMING_LIMIT = 'h098;
  localparam int ADDR_CNT_FREQ_CLAMP = 'h09C;
  localparam int ADDR_CNT_RAIL_STEP = 'h0A0;
  localparam int ADDR_CNT_MAXWAIT = 'h0A4;
  localparam int ADDR_CNT_RETRAIN = 'h0A8;
  localparam int ADDR_CNT_OVERLOAD = 'h0B0;
  localparam int ADDR_MSE = 'h0C0;
  localparam int ADDR_SIGNAL = 'h0D0;
  localparam int ADDR_RESIDUAL = 'h0E0;
  localparam int ADDR_POLARITY = 'h0F0;
  localparam int ADDR_TIMING_GAIN = 'h100;
  localparam int ADDR_TIMING_TARGET = 'h104;
  localparam int ADDR_TIMING_SCALE = 'h108;
  localparam int ADDR_TIMING_PHASE = 'h10C;
  localparam int ADDR_TIMING_FREQ = 'h110;
  localparam int ADDR_TIMING_LIMIT = 'h114;
  localparam int ADDR_AGC_CTRL = 'h120;
  localparam int ADDR_AGC_BAND = 'h124;
  localparam int ADDR_SCHED_START = 'h140;
  localparam int ADDR_TIMERS = 'h144;
  localparam int ADDR_STATUS_HOLD = 'h148;
  localparam int ADDR_HOLD_TIMES = 'h14C;
  localparam int ADDR_AVERAGE = 'h150;
  localparam int ADDR_MSE_OK_PAM5 = 'h160;
  localparam int ADDR_MSE_FAIL_PAM5 = 'h164;
  localparam int ADDR_MSE_OK_TRAINING = 'h168;
  localparam int ADDR_MSE_FAIL_TRAINING = 'h16C;
  localparam int ADDR_SIGNAL_PAM5 = 'h170;
  localparam int ADDR_SIGNAL_TRAINING = 'h174;
  localparam int ADDR_FAR_END_LEVEL = 'h178;
  localparam int ADDR_MSE_GATE = 'h17C;
  localparam int ADDR_COLLAPSE_HOLD = 'h180;
  localparam int ADDR_COLLAPSE_STEP = 'h184;
  localparam int ADDR_FFE_ALT_PRE_INIT = 'h188;
  localparam int ADDR_FFE_ALT_POST_INIT = 'h18C;
  localparam int ADDR_COLLAPSE_START = 'h190;
  localparam int ADDR_STEP_CTRL = 'h200;
  localparam int ADDR_STEP_SHIFT = 'h204;

  // Fields set by the tests
  localparam int unsigned ADAPT_SOFTWARE = 32'h8000_0000;
  localparam int unsigned CTRL_WARM_RESTART = 32'h0000_0010;
  localparam int unsigned AGC_CTRL_NO_RAIL_STEP = 32'h0000_0008;
  localparam int unsigned STATUS_GAIN_CODE_MASK = 32'h3F00_0000;
  localparam int STATUS_GAIN_CODE_SHIFT = 24;
  localparam int AFE_GAIN_RESET = 32;

  // Stored gain trim at reset (3.0) and at 1.0
  localparam int GAIN_RESET_STORED = 196608;
  localparam int GAIN_UNITY_STORED = 65536;

  function automatic int reset_word(int unit, int tap);
    if (unit == 2 && tap == FFE_CURSOR) return FFE_MAIN_STORED;
    if (unit == 4) return GAIN_RESET_STORED;
    return 0;
  endfunction

  // Take adaptation from ADAPT_CTRL with no unit, timing held, gain loop and rail steps off
  task automatic software_control(bgt_tb_env env, int unsigned adapt_ctrl = 0);
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE | adapt_ctrl);
    env.write_reg(ADDR_AGC_CTRL, AGC_CTRL_NO_RAIL_STEP);
  endtask

  // Reset, then bring up the link on a generated channel with loaded ideal coefficients
  task automatic start_link(bgt_tb_env env, string channel_tag, string coef_tag,
                            partner_mode_e partner_mode);
    env.open_channel(channel_tag, coef_tag);
    env.adc_mode = ADC_CHANNEL;
    env.tx_mode = TX_PAM5;
    env.partner.mode = partner_mode;
    env.ctl_phase = int'(PHASE_DATA);
    env.reset_dut(8);
    software_control(env);
    env.program_design(env.coefs);
    env.cycles(SETTLE_CYCLES);
  endtask

  task automatic report_alignment(bgt_tb_env env);
    env.note($sformatf(
             "alignment: %0d decisions checked against the partner symbols, %0d wrong",
             env.align_checks,
             env.align_errors
             ));
    env.check(env.align_checks > 0, "no decision was checked against the partner");
    env.check(env.align_errors == 0, "decisions differ from the partner symbols");
  endtask

  task automatic test_smoke(bgt_tb_env env);
    env.adc_mode = ADC_RANDOM;
    env.reset_dut(5);
    env.expect_reg(REG_ID, BLOCK_ID);
    software_control(env);
    env.cycles(200);
  endtask

  // Loaded ideal coefficients, decisions checked against the partner
  task automatic test_ideal(bgt_tb_env env, string tag);
    start_link(env, tag, tag, PARTNER_PAM5);
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(env.scaled(1500, 50000));
    env.align_on = 1'b0;
    report_alignment(env);
  endtask

  // Slicer SNR of the DUT against the double-precision model
  task automatic test_snr(bgt_tb_env env, string tag);
    real dut;
    real model;
    real quantized;
    start_link(env, tag, tag, PARTNER_PAM5);
    env.clear_monitors();
    env.snr_on = 1'b1;
    env.cycles(env.scaled(4000, 100000));
    env.snr_on = 1'b0;
    env.note($sformatf(
             "slicer SNR at %s over %0d symbols per pair (target: DUT within %0.1f dB of the model)",
             tag,
             env.snr_count[0],
             SNR_TOLERANCE_DB
             ));
    env.note("pair    DUT dB   double dB   double, quantized coefficients dB   difference dB");
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      dut = env.snr_db(pair);
      model = env.coefs.get_metric("snr_double_db", pair);
      quantized = env.coefs.get_metric("snr_quant_db", pair);
      env.note($sformatf("%4d %9.2f %11.2f %37.2f %15.2f", pair, dut, model, quantized, dut - model
               ));
      env.check(dut >= model - SNR_TOLERANCE_DB && dut <= model + SNR_TOLERANCE_DB, $sformatf(
                "pair %0d slicer SNR %0.2f dB is not within %0.1f dB of the model (%0.2f dB)",
                pair,
                dut,
                SNR_TOLERANCE_DB,
                model
                ));
    end
  endtask

  // Random stored value of a coefficient, inside the unit range
  function automatic int random_word(bgt_tb_env env, int unit, bit mild);
    int limit;
    int pick;
    case (unit)
      0, 1: limit = CANCEL_LIMIT;
      2: limit = FFE_LIMIT;
      3: limit = DFE_LIMIT;
      default: limit = GAIN_LIMIT;
    endcase
    if (mild) limit = limit / 64;
    pick = env.rng.range(0, 9);
    if (unit == 4) begin
      case (pick)
        0: return limit;
        1: return 0;
        default: return env.rng.range(0, limit);
      endcase
    end
    case (pick)
      0: return limit;
      1: return -limit;
      2: return 0;
      3, 4, 5: return env.rng.range(-limit, limit);
      default: return env.rng.range(-limit / 64, limit / 64);
    endcase
  endfunction

  task automatic randomize_settings(bgt_tb_env env);
    env.write_reg(REG_SHAPER, (env.rng.range(0, 127)) | ((env.rng.range(-64, 63) & 'h7F) << 8));
    env.write_reg(REG_CTRL, CTRL_WARM_RESTART | env.rng.range(0, 3));
    env.write_reg(REG_CANCEL_SHIFT, 32'(env.rng.next()));
    env.write_reg(REG_DESKEW, env.rng.range(0, 'hFFFF));
  endtask

  // Every coefficient of every unit loaded with random values under random streams
  task automatic test_random_coefs(bgt_tb_env env);
    coef_slot_list_t slots;
    int segments;
    slots = all_coefficients();
    env.adc_mode = ADC_RANDOM;
    env.tx_mode = TX_PAM5;
    env.tx_illegal_rate = 0.02;
    env.reset_dut(6);
    software_control(env);
    segments = env.scaled(2, 6);

    for (int segment = 0; segment < segments; segment++) begin
      bit mild;
      mild = (segment % 2) == 1;
      if (mild) env.note($sformatf("segment %0d: small coefficients", segment));
      else env.note($sformatf("segment %0d: full-range coefficients", segment));
      randomize_settings(env);
      foreach (slots[index])
      env.load_coef(slots[index].unit, slots[index].pair, slots[index].filter, slots[index].tap,
                    random_word(env, slots[index].unit, mild));

      // Run with full-span and small ADC streams, changing modes in traffic
      for (int step = 0; step < 8; step++) begin
        env.adc_random_span = (step % 2 == 0) ? 512 : 24;
        env.ctl_phase = env.rng.range(0, 3);
        env.write_reg(REG_CTRL, CTRL_WARM_RESTART | env.rng.range(0, 3));
        env.write_reg(REG_CANCEL_SHIFT, 32'(env.rng.next()));
        env.cycles(env.rng.range(100, 250));
      end
    end
  endtask

  task automatic test_full_scale(bgt_tb_env env);
    start_link(env, "0m", "0m_fs", PARTNER_PAM5);
    env.adc.peak = 0;
    env.adc.clip_count = 0;
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(env.scaled(2000, 50000));
    env.align_on = 1'b0;
    env.note(
        $sformatf(
        "ADC peak magnitude %0d of 512, %0d samples on a rail", env.adc.peak, env.adc.clip_count));
    env.note($sformatf(
             "alignment: %0d decisions checked, %0d wrong (not a pass criterion when rails clip)",
             env.align_checks,
             env.align_errors
             ));
    env.check(env.adc.peak >= 480, "the ADC was not driven near full scale");
  endtask

  // Echo and NEXT at the canceller input and after it, partner silent and noise off
  task automatic measure_cancellation(bgt_tb_env env, string label, bit enforce, int count);
    real input_power;
    real residual;
    real clean;
    real ratio;
    real clean_ratio;
    env.clear_monitors();
    env.cancel_on = 1'b1;
    env.cycles(count);
    env.cancel_on = 1'b0;
    env.note($sformatf(
             "%s: echo plus NEXT cancellation over %0d symbols per pair, powers in dB re 1 level squared",
             label,
             env.cancel_count[0]
             ));
    env.note(
        "pair  input   residual  without ADC quant.  ratio  ratio without ADC quant.  model  coef. quant. share");
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      input_power = env.cancel_input[pair] / real'(env.cancel_count[pair]) / 65536.0;
      residual = env.cancel_residual[pair] / real'(env.cancel_count[pair]) / 65536.0;
      clean = env.cancel_clean[pair] / real'(env.cancel_count[pair]) / 65536.0;
      ratio = decibel(input_power) - decibel(residual);
      clean_ratio = decibel(input_power) - decibel(clean);
      env.note($sformatf(
               "%4d %6.1f %10.1f %19.1f %6.1f %25.1f %6.1f %17.1f %%",
               pair,
               decibel(
                   input_power
               ),
               decibel(
                   residual
               ),
               decibel(
                   clean
               ),
               ratio,
               clean_ratio,
               env.coefs.get_metric(
                   "cancel_ratio_no_adc_db", pair
               ),
               env.coefs.get_metric(
                   "coef_quant_share_pct", pair
               )
               ));
      if (enforce)
        env.check(clean_ratio >= CANCEL_TARGET_DB, $sformatf(
                  "pair %0d residual echo plus NEXT is %0.1f dB below the input, target %0.1f dB",
                  pair,
                  clean_ratio,
                  CANCEL_TARGET_DB
                  ));
    end
    if (enforce)
      env.note($sformatf(
               "target: residual echo plus NEXT at least %0.1f dB below the input, ADC quantization excluded",
               CANCEL_TARGET_DB
               ));
  endtask

  task automatic test_echo_cancel(bgt_tb_env env);
    env.channel.noise_on = 1'b0;
    start_link(env, "0m", "0m", PARTNER_SILENT);
    measure_cancellation(env, "0 m", 1'b1, env.scaled(3000, 50000));
  endtask

  // Echo that reaches the last taps of the 128-tap window
  task automatic test_echo_edge(bgt_tb_env env);
    int largest;
    int used;
    env.channel.noise_on = 1'b0;
    start_link(env, "edge", "edge", PARTNER_SILENT);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      largest = 0;
      for (int tap = EC_TAPS - 8; tap < EC_TAPS; tap++) begin
        used = int'(round_shift(64'(env.coefs.echo[pair][tap]), CANCEL_DROP));
        if (used > largest) largest = used;
        if (-used > largest) largest = -used;
      end
      env.note($sformatf(
               "pair %0d: largest used echo tap among taps 120 to 127 is %0d", pair, largest));
      env.check(largest >= 16, $sformatf("pair %0d: the echo does not reach the last taps", pair));
    end
    measure_cancellation(env, "echo to the window edge", 1'b0, env.scaled(3000, 50000));

    // Traffic with the partner on
    env.channel.noise_on = 1'b1;
    env.partner.mode = PARTNER_PAM5;
    env.cycles(SETTLE_CYCLES);
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(env.scaled(1500, 30000));
    env.align_on = 1'b0;
    report_alignment(env);
  endtask

  // Every deskew value on every pair, decisions checked at the expected latency
  task automatic test_deskew_sweep(bgt_tb_env env);
    int unsigned word;
    int value;
    start_link(env, "0m", "0m", PARTNER_PAM5);
    env.clear_monitors();
    for (int step = 0; step <= DESKEW_MAX; step++) begin
      word = 0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        value = (step + 2 * pair) % (DESKEW_MAX + 1);
        word |= value << (4 * pair);
        env.align_deskew[pair] = value;
      end
      env.write_reg(REG_DESKEW, word);
      env.cycles(3);
      env.align_on = 1'b1;
      env.cycles(env.scaled(120, 2000));
      env.align_on = 1'b0;
    end
    report_alignment(env);

    // Aligned latency with the coefs deskew
    env.write_reg(REG_DESKEW, 0);
    for (int pair = 0; pair < NUM_PAIRS; pair++) env.align_deskew[pair] = 0;
    env.note("with DESKEW 0, RX position n of pair p carries the partner symbol n - delay(p):");
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      env.note($sformatf(
               "  pair %0d: delay %0d symbols, deskew for alignment %0d",
               pair,
               env.coefs.delay[pair],
               env.coefs.deskew[pair]
               ));
  endtask

  // DESKEW rewritten in traffic, then alignment checked again
  task automatic test_deskew_change(bgt_tb_env env);
    int unsigned word;
    start_link(env, "0m", "0m", PARTNER_PAM5);
    for (int change = 0; change < env.scaled(150, 3000); change++) begin
      env.write_reg(REG_DESKEW, env.rng.range(0, 'hFFFF));
      env.cycles(env.rng.range(0, 10));
    end
    word = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      word |= env.coefs.deskew[pair] << (4 * pair);
      env.align_deskew[pair] = env.coefs.deskew[pair];
    end
    env.write_reg(REG_DESKEW, word);
    env.cycles(3);
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(500);
    env.align_on = 1'b0;
    report_alignment(env);
  endtask

  task automatic check_training_decisions(bgt_tb_env env, string label);
    int odd_levels;
    odd_levels = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      odd_levels += env.decision_count[pair][1] + env.decision_count[pair][3];
    env.note($sformatf(
             "%s: pair 0 decisions -2/0/+2: %0d/%0d/%0d, odd levels on all pairs: %0d",
             label,
             env.decision_count[0][0],
             env.decision_count[0][2],
             env.decision_count[0][4],
             odd_levels
             ));
    env.check(odd_levels == 0, $sformatf("%s: the training slicer returned -1 or +1", label));
    report_alignment(env);
  endtask

  // Partner sends -2, 0, +2 and the slicer decides among the training levels
  task automatic test_training(bgt_tb_env env);
    int total;
    env.ctl_phase = int'(PHASE_TRAINING);
    start_link(env, "0m", "0m", PARTNER_TRAINING);
    env.tx_mode   = TX_TRAINING;
    env.ctl_phase = int'(PHASE_TRAINING);
    env.cycles(SETTLE_CYCLES);

    // Training set by phase
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(env.scaled(1000, 20000));
    env.align_on = 1'b0;
    check_training_decisions(env, "TRAINING phase, SLICER_MODE BY_PHASE");

    // Training set by phase in SILENT
    env.ctl_phase = int'(PHASE_SILENT);
    env.cycles(20);
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(env.scaled(500, 10000));
    env.align_on = 1'b0;
    check_training_decisions(env, "SILENT phase, SLICER_MODE BY_PHASE");

    // Training set forced in DATA
    env.ctl_phase = int'(PHASE_DATA);
    env.write_reg(REG_CTRL, int'(SLICER_TRAINING));
    env.cycles(20);
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(env.scaled(500, 10000));
    env.align_on = 1'b0;
    check_training_decisions(env, "DATA phase, SLICER_MODE TRAINING");

    total = 0;
    foreach (env.partner.level_count[level]) total += env.partner.level_count[level];
    env.note($sformatf(
             "partner symbols: -2 %0.3f, 0 %0.3f, +2 %0.3f of %0d (expected 0.25, 0.5, 0.25)",
             real'(env.partner.level_count[0]) / total,
             real'(env.partner.level_count[2]) / total,
             real'(env.partner.level_count[4]) / total,
             total
             ));
    env.check(env.partner.level_count[1] == 0 && env.partner.level_count[3] == 0,
              "the training partner sent an odd level");
  endtask

  // Illegal TX and phase codes are counted and replaced
  task automatic test_illegal(bgt_tb_env env);
    int unsigned value;
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 64;
    env.tx_mode = TX_PAM5;
    env.reset_dut(6);
    software_control(env);
    env.cycles(20);
    env.tx_illegal_rate = 0.1;
    env.phase_illegal_rate = 0.1;
    for (int step = 0; step < 10; step++) begin
      env.ctl_phase = env.rng.range(0, 3);
      env.cycles(env.scaled(100, 2000));
    end
    env.tx_illegal_rate = 0.0;
    env.phase_illegal_rate = 0.0;
    env.cycles(12);

    // Counters against the codes driven
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(REG_CNT_ILLEGAL_TX + 4 * pair, value);
      env.note($sformatf(
               "pair %0d: %0d illegal TX codes driven, counter %0d",
               pair,
               env.illegal_tx_count[pair],
               value
               ));
      env.check(value == env.illegal_tx_count[pair], $sformatf(
                "CNT_ILLEGAL_TX[%0d] is %0d, expected %0d", pair, value, env.illegal_tx_count[pair]
                ));
    end
    env.read_reg(REG_CNT_ILLEGAL_PHASE, value);
    env.note(
        $sformatf(
        "%0d cycles with an illegal phase code driven, counter %0d", env.illegal_phase_count, value
        ));
    env.check(value == env.illegal_phase_count, "CNT_ILLEGAL_PHASE differs from the codes driven");

    // Last legal phase held while the port carries illegal codes
    env.ctl_phase = int'(PHASE_TRAINING);
    env.cycles(4);
    env.phase_illegal_rate = 1.0;
    env.cycles(10);
    env.read_reg(REG_STATUS, value);
    env.check((value & 3) == int'(PHASE_TRAINING), $sformatf(
              "STATUS.PHASE is %0d under illegal codes", value & 3));
    env.phase_illegal_rate = 0.0;
    env.cycles(4);

    // Write clears
    env.write_reg(REG_CNT_ILLEGAL_TX, 32'h1234);
    env.write_reg(REG_CNT_ILLEGAL_PHASE, 0);
    env.expect_reg(REG_CNT_ILLEGAL_TX, 0);
    env.expect_reg(REG_CNT_ILLEGAL_PHASE, 0);

    // Saturation at 65535
    if (env.long_run) begin
      env.tx_illegal_rate = 1.0;
      env.cycles(33000);
      env.tx_illegal_rate = 0.0;
      env.cycles(12);
      env.expect_reg(REG_CNT_ILLEGAL_TX + 4, 65535);
    end
  endtask

  // Random COEF_WDATA word, in range or not
  function automatic int unsigned access_word(bgt_tb_env env);
    case (env.rng.range(
        0, 7
    ))
      0: return 32'h007F_FFFF;
      1: return 32'h0080_0000;
      2: return 32'h00FF_FFFF;
      3: return 32'h0000_0000;
      default: return 32'(env.rng.next());
    endcase
  endfunction

  // Load and read back every coefficient of every unit of every pair
  task automatic test_coef_access(bgt_tb_env env);
    coef_slot_list_t slots;
    coef_slot_t slot;
    int expected[$];
    int value;
    int unsigned word;
    int pair_checked;
    int mismatches;
    slots = all_coefficients();
    foreach (slots[index]) expected.push_back(0);
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 64;
    env.reset_dut(6);
    software_control(env);

    // Reset values of one pair, main tap and gain trim of all
    pair_checked = env.rng.range(0, NUM_PAIRS - 1);
    mismatches   = 0;
    foreach (slots[index]) begin
      slot = slots[index];
      if (slot.pair == pair_checked || env.long_run || slot.unit == 4 || (slot.unit == 2 && slot.tap == FFE_CURSOR)) begin
        env.read_coef(slot.unit, slot.pair, slot.filter, slot.tap, value);
        if (value != reset_word(slot.unit, slot.tap)) begin
          mismatches++;
          env.fail($sformatf(
                   "reset value of unit %0d pair %0d filter %0d tap %0d is %0d",
                   slot.unit,
                   slot.pair,
                   slot.filter,
                   slot.tap,
                   value
                   ));
        end
      end
    end
    env.note($sformatf("reset values read, %0d wrong", mismatches));

    // Load everything, with out-of-range words clamped
    foreach (slots[index]) begin
      slot = slots[index];
      word = access_word(env);
      expected[index] = coef_clamp_word(slot.unit, word & 32'h00FF_FFFF);
      env.load_coef(slot.unit, slot.pair, slot.filter, slot.tap, word);
    end
    env.note("every coefficient loaded");

    // Read everything back
    mismatches = 0;
    foreach (slots[index]) begin
      slot = slots[index];
      env.read_coef(slot.unit, slot.pair, slot.filter, slot.tap, value);
      if (value != expected[index]) begin
        mismatches++;
        env.fail($sformatf(
                 "unit %0d pair %0d filter %0d tap %0d reads %0d, loaded %0d",
                 slot.unit,
                 slot.pair,
                 slot.filter,
                 slot.tap,
                 value,
                 expected[index]
                 ));
      end
    end
    env.note($sformatf("every coefficient read back, %0d wrong", mismatches));

    // A READ right after a LOAD of the same coefficient returns the loaded value
    for (int trial = 0; trial < 20; trial++) begin
      int unit;
      int filter;
      int tap;
      int pair;
      unit = env.rng.range(0, 4);
      filter = (unit == 1) ? env.rng.range(0, 2) : 0;
      tap = env.rng.range(0, coef_taps(unit, filter) - 1);
      pair = env.rng.range(0, 3);
      word = access_word(env);
      env.write_reg(REG_COEF_ADDR, coef_address(unit, pair, filter, tap));
      env.write_reg(REG_COEF_WDATA, word & 32'h00FF_FFFF);
      env.write_reg(REG_COEF_CMD, 2);
      env.write_reg(REG_COEF_CMD, 1);
      env.read_reg(REG_COEF_RDATA, value);
      env.check(value == coef_clamp_word(unit, word & 32'h00FF_FFFF), $sformatf(
                "READ after LOAD of unit %0d pair %0d filter %0d tap %0d returned %0d, expected %0d",
                unit,
                pair,
                filter,
                tap,
                value,
                coef_clamp_word(
                    unit, word & 32'h00FF_FFFF
                )
                ));
    end
  endtask

  // Register map, error responses, strobes and wait states
  task automatic test_apb_rules(bgt_tb_env env);
    int unsigned value;
    int unsigned invalid[$];
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 64;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);

    // Reset values, STATUS.GAIN_CODE showing the reset gain code
    env.expect_reg(REG_ID, BLOCK_ID);
    env.expect_reg(REG_CTRL, 0);
    env.expect_reg(REG_STATUS, 0, ~STATUS_GAIN_CODE_MASK);
    env.expect_reg(REG_STATUS, AFE_GAIN_RESET << STATUS_GAIN_CODE_SHIFT, STATUS_GAIN_CODE_MASK);
    env.expect_reg(REG_AFE, AFE_RESET);
    env.expect_reg(REG_SHAPER, SHAPER_RESET);
    env.expect_reg(REG_DESKEW, 0);
    env.expect_reg(REG_CANCEL_SHIFT, 0);
    env.expect_reg(REG_COEF_ADDR, 0);
    env.expect_reg(REG_COEF_WDATA, 0);
    env.expect_reg(REG_COEF_RDATA, 0);
    env.expect_reg(REG_COEF_CMD, 0);
    env.expect_reg(REG_CNT_ILLEGAL_PHASE, 0);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.expect_reg(REG_CNT_ILLEGAL_TX + 4 * pair, 0);
      env.expect_reg(REG_CNT_FFE_SAT + 4 * pair, 0);
      env.expect_reg(REG_CNT_SUM_SAT + 4 * pair, 0);
      env.expect_reg(REG_CNT_CLAMP + 4 * pair, 0);
    end
    env.expect_reg(REG_ADAPT_CTRL, 0);
    env.expect_reg(REG_ADAPT_STEP, 0);
    env.expect_reg(REG_FREEZE, 0);

    // Writable fields
    env.write_reg(REG_CTRL, 32'hFFFF_FFFF);
    env.expect_reg(REG_CTRL, 32'h0000_0013);
    env.write_reg(REG_AFE, 32'hFFFF_FFFF);
    env.expect_reg(REG_AFE, 32'h0001_3F7F);
    env.write_reg(REG_SHAPER, 32'hFFFF_FFFF);
    env.expect_reg(REG_SHAPER, 32'h0000_7F7F);
    env.write_reg(REG_DESKEW, 32'hFFFF_FFFF);
    env.expect_reg(REG_DESKEW, 32'h0000_8888);
    env.write_reg(REG_DESKEW, 32'h0000_7965);
    env.expect_reg(REG_DESKEW, 32'h0000_7865);
    env.write_reg(REG_CANCEL_SHIFT, 32'hFFFF_FFFF);
    env.expect_reg(REG_CANCEL_SHIFT, 32'h7777_7777);
    env.write_reg(REG_COEF_ADDR, 32'hFFFF_FFFF);
    env.expect_reg(REG_COEF_ADDR, 32'h0007_337F);
    env.write_reg(REG_COEF_WDATA, 32'hFFFF_FFFF);
    env.expect_reg(REG_COEF_WDATA, 32'h00FF_FFFF);
    env.write_reg(REG_COEF_CMD, 32'hFFFF_FFFC);
    env.write_reg(REG_COEF_CMD, 32'h0000_0003);
    env.expect_reg(REG_COEF_CMD, 0);
    env.write_reg(REG_AFE, AFE_RESET);
    env.write_reg(REG_SHAPER, SHAPER_RESET);

    // Adaptation fields, frozen and with step shift 31 so that no coefficient moves
    env.write_reg(REG_FREEZE, 32'hFFFF_FFFF);
    env.expect_reg(REG_FREEZE, 32'h8000_001F);
    env.write_reg(REG_ADAPT_STEP, 32'hFFFF_FFFF);
    env.expect_reg(REG_ADAPT_STEP, 32'h01FF_FFFF);
    env.write_reg(REG_ADAPT_CTRL, 32'hFFFF_FFFF);
    env.expect_reg(REG_ADAPT_CTRL, 32'h8000_077F);
    env.write_reg(REG_ADAPT_CTRL, 0);
    env.write_reg(REG_FREEZE, 0);
    env.write_reg(REG_ADAPT_STEP, 0);

    // Read-only registers and holes in the map
    env.write_reg(REG_ID, 0, 1'b1);
    env.write_reg(REG_STATUS, 32'hF, 1'b1);
    env.write_reg(REG_COEF_RDATA, 32'h1234, 1'b1);
    env.write_reg(ADDR_POLARITY + 12, 32'h1234, 1'b1);
    env.expect_reg(REG_ID, BLOCK_ID);
    invalid = '{'h01C, 'h0AC, 'h118, 'h11C, 'h128, 'h13C, 'h154, 'h194, 'h280, 'h7FC, 'hFFC};
    foreach (invalid[index]) begin
      env.read_reg(invalid[index], value, 1'b1);
      env.write_reg(invalid[index], 32'hFFFF_FFFF, 1'b1);
    end

    // Address bits 1 and 0 are ignored
    env.write_reg(REG_CTRL + 3, 2);
    env.expect_reg(REG_CTRL + 1, 2);

    // Writes with a strobe low change nothing
    env.write_reg(REG_CTRL, 1);
    for (int strobe = 0; strobe < 15; strobe++) env.write_reg(REG_CTRL, 2, 1'b1, 4'(strobe));
    env.expect_reg(REG_CTRL, 1);
    env.write_reg(REG_COEF_CMD, 1, 1'b1, 4'h7);
    env.expect_reg(REG_COEF_CMD, 0);

    // Commands to addresses that name no coefficient
    invalid = '{
        coef_address(5, 0, 0, 0),
        coef_address(6, 1, 0, 0),
        coef_address(7, 2, 0, 0),
        coef_address(0, 0, 1, 0),
        coef_address(1, 0, 3, 0),
        coef_address(1, 1, 2, 48),
        coef_address(1, 2, 0, 127),
        coef_address(2, 0, 0, 16),
        coef_address(2, 3, 2, 0),
        coef_address(3, 0, 0, 12),
        coef_address(4, 0, 0, 1),
        coef_address(4, 1, 1, 0)
    };
    foreach (invalid[index]) begin
      env.write_reg(REG_COEF_ADDR, invalid[index]);
      env.write_reg(REG_COEF_CMD, 1, 1'b1);
      env.write_reg(REG_COEF_CMD, 2, 1'b1);
      env.expect_reg(REG_COEF_CMD, 0);
    end

    // Wait states while BUSY
    env.write_reg(REG_COEF_ADDR, coef_address(2, 1, 0, FFE_CURSOR));
    env.write_reg(REG_COEF_CMD, 1);
    env.read_reg(REG_COEF_RDATA, value);
    env.check(env.apb.last_waits > 0, "a read of COEF_RDATA while BUSY did not wait");
    env.check(value == FFE_MAIN_STORED, $sformatf("FFE main tap reads %0d", value));
    env.write_reg(REG_COEF_CMD, 1);
    env.write_reg(REG_COEF_CMD, 1);
    env.check(env.apb.last_waits > 0, "a command written while BUSY did not wait");
    env.read_reg(REG_COEF_CMD, value);
    env.check(value == 1, "COEF_CMD does not show BUSY right after a command");
    env.check(env.apb.last_waits == 0, "a read of COEF_CMD waited");
    env.cycles(2);

    // COEF_ADDR and COEF_WDATA rewritten while a LOAD is in flight
    env.write_reg(REG_COEF_ADDR, coef_address(3, 2, 0, 5));
    env.write_reg(REG_COEF_WDATA, 32'h0001_2345);
    env.write_reg(REG_COEF_CMD, 2);
    env.write_reg(REG_COEF_WDATA, 32'h00F0_0000);
    env.write_reg(REG_COEF_ADDR, coef_address(3, 2, 0, 6));
    env.write_reg(REG_COEF_CMD, 1);
    env.read_reg(REG_COEF_RDATA, value);
    env.check(value == 0, $sformatf("DFE tap 7 of pair 2 reads %0d, expected 0", value));
    env.write_reg(REG_COEF_ADDR, coef_address(3, 2, 0, 5));
    env.write_reg(REG_COEF_CMD, 1);
    env.read_reg(REG_COEF_RDATA, value);
    env.check(value == 32'h0001_2345, $sformatf(
              "DFE tap 6 of pair 2 reads 0x%08h, expected 0x00012345", value));

    // Read-only counters ignore data but clear on write
    env.write_reg(REG_CNT_FFE_SAT, 32'hFFFF);
    env.expect_reg(REG_CNT_FFE_SAT, 0);
    env.write_reg(REG_CNT_SUM_SAT + 12, 0, 1'b1, 4'h3);
    env.write_reg(REG_CNT_CLAMP + 8, 32'hFFFF);
    env.expect_reg(REG_CNT_CLAMP + 8, 0);
    env.write_reg(REG_CNT_CLAMP + 4, 0, 1'b1, 4'hE);

    // Idle gaps between transfers
    for (int trial = 0; trial < 20; trial++) begin
      env.cycles(env.rng.range(0, 3));
      env.expect_reg(REG_ID, BLOCK_ID);
    end
  endtask

  // Assert reset at a time inside a cycle
  task automatic assert_reset_inside(bgt_tb_env env, int offset_ns);
    #(offset_ns * 1ns);
    env.vif.rst_n = 1'b0;
  endtask

  // Reset in traffic, then an APB access that completes in the first cycle after reset
  task automatic test_reset_traffic(bgt_tb_env env);
    int unsigned value;
    int coef;
    bit error;
    start_link(env, "0m", "0m", PARTNER_PAM5);
    env.cycles(100);

    for (int round = 0; round < 3; round++) begin
      // Reset asserted and released inside a cycle, before the falling edge that samples the ports
      env.cycles(env.rng.range(0, 40));
      repeat (env.rng.range(0, 4)) #1ns;
      env.vif.rst_n = 1'b0;
      #1ns;
      env.check_reset_outputs("right after rst_n fell inside a cycle");
      env.cycles(env.rng.range(1, 6));
      repeat (env.rng.range(0, 4)) #1ns;
      env.vif.rst_n = 1'b1;

      // The transfer waits through the release and completes in cycle 0
      env.apb.transfer(1'b1, REG_CTRL, 2, 4'hF, value, error);
      env.check(!error, "first write after reset failed");
      env.note($sformatf(
               "round %0d: first write after reset completed in DUT cycle %0d after %0d wait cycles",
               round,
               env.dut_cycle,
               env.apb.last_waits
               ));
      env.check(env.dut_cycle == 0, "the first write after reset did not complete in cycle 0");
      software_control(env);
      env.expect_reg(REG_CTRL, 2);
      env.expect_reg(REG_AFE, AFE_RESET);
      env.expect_reg(REG_DESKEW, 0);
      env.read_coef(2, round, 0, FFE_CURSOR, coef);
      env.check(coef == FFE_MAIN_STORED, "FFE main tap not at its reset value after reset");
      env.read_coef(4, round, 0, 0, coef);
      env.check(coef == GAIN_RESET_STORED, "gain trim not at its reset value after reset");
      env.read_coef(0, round, 0, 3, coef);
      env.check(coef == 0, "echo tap not cleared by reset");
      env.cycles(50);
    end

    // Reset during the access phase of a read: the read waits and completes after reset
    fork
      env.apb.transfer(1'b0, REG_ID, 0, 4'h0, value, error);
      begin
        #(16ns + 3ns);
        env.vif.rst_n = 1'b0;
        #(48ns);
        env.vif.rst_n = 1'b1;
      end
    join
    env.check(!error && value == BLOCK_ID, "read held through reset returned the wrong data");
    env.note($sformatf("read held through reset completed in DUT cycle %0d", env.dut_cycle));
    env.cycles(2);

    // Reset while a coefficient command is in flight
    env.write_reg(REG_COEF_ADDR, coef_address(2, 0, 0, FFE_CURSOR));
    env.write_reg(REG_COEF_CMD, 1);
    #(3ns);
    env.vif.rst_n = 1'b0;
    env.cycles(3);
    env.vif.rst_n = 1'b1;
    env.cycles(2);
    env.expect_reg(REG_COEF_CMD, 0);
    env.expect_reg(REG_COEF_RDATA, 0);

    // Traffic again with the coefs loaded
    software_control(env);
    env.program_design(env.coefs);
    env.cycles(SETTLE_CYCLES);
    env.clear_monitors();
    env.align_on = 1'b1;
    env.cycles(500);
    env.align_on = 1'b0;
    report_alignment(env);
  endtask

  // Counters and STATUS read and cleared in heavy event traffic
  task automatic test_counter_timing(bgt_tb_env env);
    int unsigned value;
    int addresses[$];
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 512;
    env.tx_mode = TX_PAM5;
    env.tx_illegal_rate = 0.15;
    env.phase_illegal_rate = 0.2;
    env.reset_dut(6);
    software_control(env);
    env.write_reg(REG_CTRL, CTRL_WARM_RESTART);
    for (int tap = 2; tap <= 6; tap++) env.load_coef(2, 3, 0, tap, 32'h0007_FFDF);
    env.load_coef(4, 3, 0, 0, 32'h000F_FFF7);
    env.load_coef(4, 2, 0, 0, 294912);
    env.load_coef(4, 0, 0, 0, 6 * 65536);
    addresses.push_back(REG_CNT_ILLEGAL_PHASE);
    addresses.push_back(REG_STATUS);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      addresses.push_back(REG_CNT_ILLEGAL_TX + 4 * pair);
      addresses.push_back(REG_CNT_FFE_SAT + 4 * pair);
      addresses.push_back(REG_CNT_SUM_SAT + 4 * pair);
    end
    for (int step = 0; step < 3000; step++) begin
      int address = addresses[env.rng.range(0, addresses.size()-1)];
      if (env.rng.range(0, 9) == 0) env.ctl_phase = env.rng.range(0, 3);
      if (env.rng.range(0, 4) == 0 && address != REG_STATUS)
        env.write_reg(address, env.rng.range(0, 1000));
      else env.read_reg(address, value);
      env.cycles(env.rng.range(0, 2));
    end
    env.tx_illegal_rate = 0.0;
    env.phase_illegal_rate = 0.0;
  endtask

  `include "bgt_tests_adapt.svh"
  `include "bgt_tests_targets.svh"
  `include "bgt_tests_cancel.svh"
  `include "bgt_tests_startup.svh"
  `include "bgt_tests_regs.svh"
  `include "bgt_tests_apb.svh"
  `include "bgt_tests_corner.svh"
  `include "bgt_tests_trace.svh"
  `include "bgt_tests_gate.svh"
  `include "bgt_tests_polarity.svh"
  `include "bgt_tests_collapse.svh"

  // Role and phase of a 100 m phase test, from its name. Verilator copies a
  // test task into the test coroutine at every call, so the 16 phase tests
  // share one call to keep the build time down.
  function automatic bit phase_test_name(string name, output bit leader, output int phase);
    string prefix;
    for (int role = 0; role < 2; role++) begin
      leader = role == 0;
      prefix = leader ? "phase_leader_100m_" : "phase_follower_100m_";
      if (name.len() <= prefix.len() || name.substr(0, prefix.len() - 1) != prefix) continue;
      phase = name.substr(prefix.len(), name.len() - 1).atoi();
      return phase >= 0 && phase < PHASES && phase % PHASE_TEST_STEP == 0 &&
          name == $sformatf("%s%0d", prefix, phase);
    end
    return 1'b0;
  endfunction

  // Settings of the wrap tests, which share one call for the same reason
  function automatic void wrap_test_setting(string name, output string tag, output real ppm,
                                            output bit full_scale, output bit short_schedule,
                                            output bit second_start);
    tag = (name == "phase_wraps_50m" || name == "clock_step_50m") ? "50m" : "0m";
    ppm = (tag == "50m") ? -FOLLOWER_PPM : FOLLOWER_PPM;
    full_scale = name == "phase_wraps_full_scale";
    short_schedule = name == "phase_wraps";
    second_start = name == "phase_wraps_50m" || name == "phase_wraps_full_scale";
  endfunction

  task automatic run_test(bgt_tb_env env, string name);
    int trace_interval;
    bit leader;
    int phase;
    string tag;
    real ppm;
    bit full_scale;
    bit short_schedule;
    bit second_start;
    reported_setting_t reported;
    env.cycles(1);
    if ($value$plusargs("MODEL_TRACE=%d", trace_interval))
      fork
        model_trace(env, trace_interval);
      join_none
    if ($value$plusargs("CLOCK_TRACE=%d", trace_interval))
      fork
        clock_trace(env, trace_interval);
      join_none
    if ($test$plusargs("SIDE_REGS"))
      fork
        side_writes(env);
      join_none
    case (name)
      "smoke": test_smoke(env);
      "ideal_0m": test_ideal(env, "0m");
      "ideal_50m": test_ideal(env, "50m");
      "ideal_100m": test_ideal(env, "100m");
      "snr_0m": test_snr(env, "0m");
      "snr_50m": test_snr(env, "50m");
      "snr_100m": test_snr(env, "100m");
      "random_coefs": test_random_coefs(env);
      "full_scale_0m": test_full_scale(env);
      "echo_edge": test_echo_edge(env);
      "echo_cancel_0m": test_echo_cancel(env);
      "echo_cancel_weak", "echo_cancel_strong": test_cancel_draws(env, name);
      "deskew_sweep": test_deskew_sweep(env);
      "deskew_change": test_deskew_change(env);
      "training_symbols": test_training(env);
      "illegal_codes": test_illegal(env);
      "coef_access": test_coef_access(env);
      "counter_timing": test_counter_timing(env);
      "apb_rules": test_apb_rules(env);
      "reset_traffic": test_reset_traffic(env);
      "apb_sequences": test_apb_sequences(env);
      "apb_reset": test_apb_reset(env);
      "adapt_each_unit": test_adapt_each_unit(env);
      "adapt_all_0m": test_adapt_all(env, "0m");
      "adapt_all_100m": test_adapt_all(env, "100m");
      "adapt_residual": test_adapt_residual(env);
      "adapt_residual_weak": test_adapt_residual_weak(env);
      "adapt_freeze": test_adapt_freeze(env);
      "adapt_clamps": test_adapt_clamps(env);
      "adapt_lms_0m": test_adapt_lms(env, "0m");
      "adapt_lms_50m": test_adapt_lms(env, "50m");
      "adapt_lms_100m": test_adapt_lms(env, "100m");
      "ser_100m": test_ser(env, "ser");
      "startup_leader_0m": test_startup_leader(env, "0m");
      "startup_leader_50m": test_startup_leader(env, "50m");
      "startup_leader_100m": test_startup_leader(env, "100m");
      "startup_follower_0m": test_startup_follower(env, "0m");
      "startup_follower_50m": test_startup_follower(env, "50m");
      "startup_follower_100m": test_startup_follower(env, "100m");
      "startup_snr_0m": test_startup_snr(env, "0m");
      "startup_snr_50m": test_startup_snr(env, "50m");
      "startup_snr_100m": test_startup_snr(env, "100m");
      "phase_wraps", "phase_wraps_50m", "phase_wraps_full_scale", "clock_step_50m": begin
        wrap_test_setting(name, tag, ppm, full_scale, short_schedule, second_start);
        test_phase_wraps(env, tag, ppm, full_scale, short_schedule, second_start);
      end
      "data_transition": test_data_transition(env, "50m", 0.0, 1'b0, 1'b1);
      "data_transition_50m": test_data_transition(env, "50m", -FOLLOWER_PPM, 1'b0, 1'b0);
      "data_transition_full_scale": test_data_transition(env, "0m", FOLLOWER_PPM, 1'b1, 1'b0);
      "role_change": test_role_change(env, "0m", FOLLOWER_PPM, 1'b0, 1'b1);
      "role_change_full_scale": test_role_change(env, "0m", FOLLOWER_PPM, 1'b1, 1'b0);
      "follower_reset": test_follower_reset(env, "0m", FOLLOWER_PPM, 1'b0, 1'b1, 1'b0);
      "follower_reset_50m": test_follower_reset(env, "50m", -FOLLOWER_PPM, 1'b0, 1'b0, 1'b1);
      "afe_loop_model": test_afe_loop_model(env);
      "clock_drift": test_clock_drift(env);
      "reg_map": test_reg_map(env);
      "reg_header": test_reg_header(env);
      "counter_events": test_counter_events(env);
      "ffe_saturation": test_ffe_saturation(env);
      "reset_roles": test_reset_roles(env);
      "phase_illegal": test_phase_illegal(env);
      "phase_orders": test_phase_orders(env);
      "freeze_restarts": test_freeze_restarts(env);
      "maxwait": test_maxwait(env);
      "windup_restart": test_windup_restart(env);
      "windup_retrain": test_windup_meet(env, 1'b1);
      "windup_maxwait": test_windup_meet(env, 1'b0);
      "overload_burst": test_overload_burst(env);
      "overload_coast": test_overload_coast(env);
      "partner_silent": test_partner_silent(env);
      "drift_echo": test_drift(env, 0);
      "drift_next": test_drift(env, 1);
      "drift_ffe": test_drift(env, 2);
      "drift_dfe": test_drift(env, 3);
      "drift_gain": test_drift(env, 4);
      "replug_retrain": test_replug_retrain(env);
      "sustained_overload": test_sustained_overload(env);
      "full_scale_startup_leader": test_full_scale_startup(env, 1'b1);
      "full_scale_startup_follower": test_full_scale_startup(env, 1'b0);
      "startup_half_gain": test_startup_half_gain(env);
      "gate_equal", "gate_zero", "gate_max", "gate_software", "gate_freeze", "gate_holdoff",
          "gate_change":
      test_gate(env, name);
      "polarity_negated", "holdoff_pause": test_polarity(env, name);
      "collapse_restart": test_collapse_restart(env);
      default: begin
        if (reported_setting(name, reported)) test_reported_start(env, name);
        else if (phase_test_name(name, leader, phase)) test_phase_startup(env, leader, phase);
        else env.fail($sformatf("unknown test %s", name));
      end
    endcase
    env.cycles(20);
  endtask

endpackage
