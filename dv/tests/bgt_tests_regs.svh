// Register, reset, counter and start-up tests

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_RW1C,
    ACCESS_COUNTER,
    ACCESS_COMMAND
  } access_e;

  typedef struct {
    string name;
    int index;
    int offset;
    access_e access;
    int unsigned reset;
    int unsigned writable;
  } register_entry_t;

  typedef register_entry_t register_list_t[$];

  localparam int SCHEDULE_STEPS = 16;
  localparam int unsigned STEP_CTRL_RESET[SCHEDULE_STEPS] = '{
      32'h0010_0020,
      32'h0020_021C,
      32'h0000_241C,
      32'h0008_0E60,
      32'h0008_0F03,
      32'h0008_0F03,
      32'h0020_4C1F,
      32'h0000_641F,
      32'h0010_0020,
      32'h0020_0103,
      32'h0010_1103,
      32'h0040_0173,
      32'h0020_011B,
      32'h0020_001F,
      32'h0000_A01F,
      32'h0000_241F
  };
  localparam int unsigned STEP_SHIFT_RESET[SCHEDULE_STEPS] = '{
      32'h0000_0000,
      32'h0084_1400,
      32'h0094_9C00,
      32'h0000_0000,
      32'h0000_00E7,
      32'h0000_0108,
      32'h0094_9D08,
      32'h00A5_214A,
      32'h0000_0000,
      32'h0000_00E7,
      32'h0000_014A,
      32'h0080_0108,
      32'h0084_154A,
      32'h0094_9D29,
      32'h00A5_214A,
      32'h00A5_214A
  };

  // STATUS fields and their values after reset in IDLE
  localparam int unsigned STATUS_OK_MASK = 32'h0000_0008;
  localparam int STATUS_STEP_SHIFT = 4;
  localparam int STATUS_HOLDOFF_SHIFT = 12;
  localparam int unsigned STATUS_AFTER_RESET = AFE_GAIN_RESET << STATUS_GAIN_CODE_SHIFT;

  // STICKY bits
  localparam int unsigned STICKY_MAXWAIT = 32'h0000_0001;
  localparam int unsigned STICKY_RETRAIN = 32'h0000_0002;
  localparam int unsigned STICKY_RAIL_STEP = 32'h0000_0004;
  localparam int unsigned STICKY_TIMING_LIMIT = 32'h0000_0008;
  localparam int unsigned STICKY_FREQ_CLAMP = 32'h0000_0010;
  localparam int STICKY_OVERLOAD_SHIFT = 8;

  // ADAPT_CTRL timing modes
  localparam int unsigned TIMING_MODE_ACQUIRE = 32'h0000_0200;

  localparam int unsigned AGC_CTRL_RESET = 32'h0000_1008;
  localparam int unsigned TIMING_GAIN_RESET = 32'h0005_9CA4;
  localparam int unsigned TIMING_LIMIT_RESET = 32'h0000_1000;
  localparam int unsigned TIMING_LIMIT_WIDEST = 32'h007F_FFFF;
  localparam int unsigned TIMERS_RESET = 32'h0400_0004;
  localparam int unsigned AVERAGE_RESET = 32'h00FF_088A;
  localparam int unsigned SCHED_START_RESET = 32'h0F8F_0F30;
  localparam int unsigned MSE_OK_PAM5_RESET = 32'h0008_2000;
  localparam int unsigned FFE_MAIN_INIT_RESET = 32'h0004_0000;
  localparam int unsigned GAIN_INIT_RESET = 32'h0003_0000;
  localparam int unsigned COLLAPSE_HOLD_RESET = 32'h8000_2000;
  localparam int unsigned COLLAPSE_STEP_RESET = 32'h0000_000C;
  localparam int unsigned FFE_ALT_PRE_INIT_RESET = 32'h0003_0000;
  localparam int unsigned FFE_ALT_POST_INIT_RESET = 32'h000F_0000;
  localparam int unsigned STEP_CTRL_WRITABLE = 32'hFFFF_FF7F;
  localparam int AVERAGE_MAX_VALUE = 32'h7FFF_FFFF;

  localparam int MAXWAIT_PERIOD = 2 * 256 + 1;
  localparam int HOLDOFF_START = 7;
  localparam int HOLDOFF_END = 21;

  typedef enum int {
    OVERRIDE_OFF,
    OVERRIDE_LEVELS,
    OVERRIDE_CONSTANT,
    OVERRIDE_ZERO
  } override_mode_e;

  // ADC samples written over the testbench's own, just after it drives them. LEVELS sends
  // the levels -1, 0 and +1 with uniform noise, so that f equals x at reset coefficients and
  // the decision is the level sent. A burst puts both lanes of a pair on the rails.
  class adc_override;
    bgt_tb_env env;
    override_mode_e mode[NUM_PAIRS];
    int burst_left[NUM_PAIRS];
    int noise;
    int constant;

    function new(bgt_tb_env environment);
      env = environment;
      foreach (mode[pair]) begin
        mode[pair] = OVERRIDE_OFF;
        burst_left[pair] = 0;
      end
      noise = 40;
      constant = 300;
    endfunction

    function void set_all(override_mode_e value);
      foreach (mode[pair]) mode[pair] = value;
    endfunction

    task run();
      forever begin
        @(posedge env.vif.clk);
        #1.5ns;
        apply();
      end
    endtask

    function void apply();
      int sample;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (burst_left[pair] > 0) sample = (lane == 0) ? 511 : -512;
          else if (mode[pair] == OVERRIDE_LEVELS)
            sample = SOFT_LEVEL * env.rng.range(-1, 1) + env.rng.range(-noise, noise);
          else if (mode[pair] == OVERRIDE_CONSTANT) sample = constant;
          else if (mode[pair] == OVERRIDE_ZERO) sample = 0;
          else continue;
          env.vif.adc_dsp_sample[pair][lane] = 10'(sample);
        end
        if (burst_left[pair] > 0) burst_left[pair]--;
      end
    endfunction
  endclass

  // Cycles in which Loc_rcvr_status was low while armed
  class status_watch;
    bgt_tb_env env;
    bit armed;
    int low_cycles;

    function new(bgt_tb_env environment);
      env = environment;
      armed = 1'b0;
      low_cycles = 0;
    endfunction

    task run();
      forever begin
        @(negedge env.vif.clk);
        if (armed && env.vif.dsp_ctl_loc_rcvr_status !== 1'b1) low_cycles++;
      end
    endtask
  endclass

  function automatic register_entry_t register_entry(string name, int index, int offset,
                                                     access_e access, int unsigned reset,
                                                     int unsigned writable);
    register_entry_t entry;
    entry.name = name;
    entry.index = index;
    entry.offset = offset;
    entry.access = access;
    entry.reset = reset;
    entry.writable = writable;
    return entry;
  endfunction

  // Every register of the interface document
  function automatic register_list_t register_map();
    register_list_t map;
    map.push_back(register_entry("ID", -1, REG_ID, ACCESS_RO, BLOCK_ID, 0));
    map.push_back(register_entry("CTRL", -1, REG_CTRL, ACCESS_RW, 0, 32'h0000_0013));
    map.push_back(register_entry("STATUS", -1, REG_STATUS, ACCESS_RO, STATUS_AFTER_RESET, 0));
    map.push_back(register_entry("AFE", -1, REG_AFE, ACCESS_RW, AFE_RESET, 32'h0001_3F7F));
    map.push_back(register_entry("SHAPER", -1, REG_SHAPER, ACCESS_RW, SHAPER_RESET, 32'h0000_7F7F));
    map.push_back(register_entry("DESKEW", -1, REG_DESKEW, ACCESS_RW, 0, 32'h0000_FFFF));
    map.push_back(register_entry("CANCEL_SHIFT", -1, REG_CANCEL_SHIFT, ACCESS_RW, 0, 32'h7777_7777));
    map.push_back(register_entry("COEF_ADDR", -1, REG_COEF_ADDR, ACCESS_RW, 0, 32'h0007_337F));
    map.push_back(register_entry("COEF_WDATA", -1, REG_COEF_WDATA, ACCESS_RW, 0, 32'h00FF_FFFF));
    map.push_back(register_entry("COEF_RDATA", -1, REG_COEF_RDATA, ACCESS_RO, 0, 0));
    map.push_back(register_entry("COEF_CMD", -1, REG_COEF_CMD, ACCESS_COMMAND, 0, 0));
    map.push_back(register_entry("CNT_ILLEGAL_PHASE", -1, REG_CNT_ILLEGAL_PHASE, ACCESS_COUNTER, 0,
                                 0));
    map.push_back(register_entry("FFE_MAIN_INIT", -1, ADDR_FFE_MAIN_INIT, ACCESS_RW,
                                 FFE_MAIN_INIT_RESET, 32'h000F_FFFF));
    map.push_back(register_entry("GAIN_INIT", -1, ADDR_GAIN_INIT, ACCESS_RW, GAIN_INIT_RESET,
                                 32'h000F_FFFF));
    map.push_back(register_entry("RETRAIN", -1, ADDR_RETRAIN, ACCESS_WO, 0, 0));
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      map.push_back(register_entry("CNT_ILLEGAL_TX", pair, REG_CNT_ILLEGAL_TX + 4 * pair,
                                   ACCESS_COUNTER, 0, 0));
      map.push_back(register_entry("CNT_FFE_SAT", pair, REG_CNT_FFE_SAT + 4 * pair, ACCESS_COUNTER,
                                   0, 0));
      map.push_back(register_entry("CNT_SUM_SAT", pair, REG_CNT_SUM_SAT + 4 * pair, ACCESS_COUNTER,
                                   0, 0));
    end
    map.push_back(register_entry("ADAPT_CTRL", -1, REG_ADAPT_CTRL, ACCESS_RW, 0, 32'h8000_077F));
    map.push_back(register_entry("ADAPT_STEP", -1, REG_ADAPT_STEP, ACCESS_RW, 0, 32'h01FF_FFFF));
    map.push_back(register_entry("FREEZE", -1, REG_FREEZE, ACCESS_RW, 0, 32'h8000_001F));
    map.push_back(register_entry("STICKY", -1, ADDR_STICKY, ACCESS_RW1C, 0, 32'h0000_0F1F));
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      map.push_back(register_entry("CNT_CLAMP", pair, REG_CNT_CLAMP + 4 * pair, ACCESS_COUNTER, 0, 0
                    ));
    map.push_back(register_entry("CNT_SLIP_FWD", -1, ADDR_CNT_SLIP_FWD, ACCESS_COUNTER, 0, 0));
    map.push_back(register_entry("CNT_SLIP_BACK", -1, ADDR_CNT_SLIP_BACK, ACCESS_COUNTER, 0, 0));
    map.push_back(register_entry("CNT_TIMING_LIMIT", -1, ADDR_CNT_TIMING_LIMIT, ACCESS_COUNTER, 0, 0
                  ));
    map.push_back(register_entry("CNT_FREQ_CLAMP", -1, ADDR_CNT_FREQ_CLAMP, ACCESS_COUNTER, 0, 0));
    map.push_back(register_entry("CNT_RAIL_STEP", -1, ADDR_CNT_RAIL_STEP, ACCESS_COUNTER, 0, 0));
    map.push_back(register_entry("CNT_MAXWAIT", -1, ADDR_CNT_MAXWAIT, ACCESS_COUNTER, 0, 0));
    map.push_back(register_entry("CNT_RETRAIN", -1, ADDR_CNT_RETRAIN, ACCESS_COUNTER, 0, 0));
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      map.push_back(register_entry("CNT_OVERLOAD", pair, ADDR_CNT_OVERLOAD + 4 * pair,
                                   ACCESS_COUNTER, 0, 0));
      map.push_back(register_entry("MSE", pair, ADDR_MSE + 4 * pair, ACCESS_RO, AVERAGE_MAX_VALUE, 0
                    ));
      map.push_back(register_entry("SIGNAL", pair, ADDR_SIGNAL + 4 * pair, ACCESS_RO, 0, 0));
      map.push_back(register_entry("RESIDUAL", pair, ADDR_RESIDUAL + 4 * pair, ACCESS_RO, 0, 0));
      map.push_back(register_entry("POLARITY", pair, ADDR_POLARITY + 4 * pair, ACCESS_RO, 0, 0));
    end
    map.push_back(register_entry("TIMING_GAIN", -1, ADDR_TIMING_GAIN, ACCESS_RW, TIMING_GAIN_RESET,
                                 32'h000F_FFFF));
    map.push_back(register_entry("TIMING_TARGET", -1, ADDR_TIMING_TARGET, ACCESS_RW, 0,
                                 32'hFFFF_FFFF));
    map.push_back(register_entry("TIMING_SCALE", -1, ADDR_TIMING_SCALE, ACCESS_RW, 32'h0000_1010,
                                 32'h0000_1F1F));
    map.push_back(register_entry("TIMING_PHASE", -1, ADDR_TIMING_PHASE, ACCESS_RO, 0, 0));
    map.push_back(register_entry("TIMING_FREQ", -1, ADDR_TIMING_FREQ, ACCESS_RO, 0, 0));
    map.push_back(register_entry("TIMING_LIMIT", -1, ADDR_TIMING_LIMIT, ACCESS_RW,
                                 TIMING_LIMIT_RESET, TIMING_LIMIT_WIDEST));
    map.push_back(register_entry("AGC_CTRL", -1, ADDR_AGC_CTRL, ACCESS_RW, AGC_CTRL_RESET,
                                 32'h0000_FF0F));
    map.push_back(register_entry("AGC_BAND", -1, ADDR_AGC_BAND, ACCESS_RW, 32'h0140_00A0,
                                 32'h03FF_03FF));
    map.push_back(register_entry("SCHED_START", -1, ADDR_SCHED_START, ACCESS_RW, SCHED_START_RESET,
                                 32'h0FFF_0FFF));
    map.push_back(register_entry("TIMERS", -1, ADDR_TIMERS, ACCESS_RW, TIMERS_RESET, 32'hFFFF_FFFF)
                  );
    map.push_back(register_entry("STATUS_HOLD", -1, ADDR_STATUS_HOLD, ACCESS_RW, 32'h0800_2000,
                                 32'hFFFF_FFFF));
    map.push_back(register_entry("HOLD_TIMES", -1, ADDR_HOLD_TIMES, ACCESS_RW, 32'h0100_0400,
                                 32'hFFFF_FFFF));
    map.push_back(register_entry("AVERAGE", -1, ADDR_AVERAGE, ACCESS_RW, AVERAGE_RESET,
                                 32'h00FF_0FFF));
    map.push_back(register_entry("MSE_OK_PAM5", -1, ADDR_MSE_OK_PAM5, ACCESS_RW, MSE_OK_PAM5_RESET,
                                 32'h7FFF_FFFF));
    map.push_back(register_entry("MSE_FAIL_PAM5", -1, ADDR_MSE_FAIL_PAM5, ACCESS_RW, 32'h0010_3000,
                                 32'h7FFF_FFFF));
    map.push_back(register_entry("MSE_OK_TRAINING", -1, ADDR_MSE_OK_TRAINING, ACCESS_RW,
                                 32'h0008_2000, 32'h7FFF_FFFF));
    map.push_back(register_entry("MSE_FAIL_TRAINING", -1, ADDR_MSE_FAIL_TRAINING, ACCESS_RW,
                                 32'h0033_3000, 32'h7FFF_FFFF));
    map.push_back(register_entry("SIGNAL_PAM5", -1, ADDR_SIGNAL_PAM5, ACCESS_RW, 32'h0080_0000,
                                 32'h7FFF_FFFF));
    map.push_back(register_entry("SIGNAL_TRAINING", -1, ADDR_SIGNAL_TRAINING, ACCESS_RW,
                                 32'h0080_0000, 32'h7FFF_FFFF));
    map.push_back(register_entry("FAR_END_LEVEL", -1, ADDR_FAR_END_LEVEL, ACCESS_RW, 32'h0019_0000,
                                 32'h7FFF_FFFF));
    map.push_back(register_entry("MSE_GATE", -1, ADDR_MSE_GATE, ACCESS_RW, 32'h0020_4D5C,
                                 32'h7FFF_FFFF));
    map.push_back(register_entry("COLLAPSE_HOLD", -1, ADDR_COLLAPSE_HOLD, ACCESS_RW,
                                 COLLAPSE_HOLD_RESET, 32'hFFFF_FFFF));
    map.push_back(register_entry("COLLAPSE_STEP", -1, ADDR_COLLAPSE_STEP, ACCESS_RW,
                                 COLLAPSE_STEP_RESET, 32'h0000_000F));
    map.push_back(register_entry("FFE_ALT_PRE_INIT", -1, ADDR_FFE_ALT_PRE_INIT, ACCESS_RW,
                                 FFE_ALT_PRE_INIT_RESET, 32'h000F_FFFF));
    map.push_back(register_entry("FFE_ALT_POST_INIT", -1, ADDR_FFE_ALT_POST_INIT, ACCESS_RW,
                                 FFE_ALT_POST_INIT_RESET, 32'h000F_FFFF));
    map.push_back(register_entry("COLLAPSE_START", -1, ADDR_COLLAPSE_START, ACCESS_RO, 0, 0));
    for (int step = 0; step < SCHEDULE_STEPS; step++) begin
      map.push_back(register_entry("STEP_CTRL", step, ADDR_STEP_CTRL + 8 * step, ACCESS_RW,
                                   STEP_CTRL_RESET[step], STEP_CTRL_WRITABLE));
      map.push_back(register_entry("STEP_SHIFT", step, ADDR_STEP_SHIFT + 8 * step, ACCESS_RW,
                                   STEP_SHIFT_RESET[step], 32'h01FF_FFFF));
    end
    return map;
  endfunction

  function automatic string register_label(register_entry_t entry);
    if (entry.index < 0) return entry.name;
    return $sformatf("%s[%0d]", entry.name, entry.index);
  endfunction

  // Value a RW register holds after a write, with the store rules of the interface document
  function automatic int unsigned stored_value(register_entry_t entry, int unsigned written);
    int unsigned result;
    longint value;
    case (entry.name)
      "DESKEW": begin
        result = 0;
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          value = (written >> (4 * pair)) & 'hF;
          if (value > DESKEW_MAX) value = DESKEW_MAX;
          result |= int'(value) << (4 * pair);
        end
        return result;
      end
      "FFE_MAIN_INIT", "FFE_ALT_PRE_INIT", "FFE_ALT_POST_INIT": begin
        value = sign_extend(longint'(written), FFE_COEF_W);
        return int'(coef_clamp_int(2, value)) & 32'h000F_FFFF;
      end
      "GAIN_INIT": begin
        value = longint'(written & 32'h000F_FFFF);
        return int'(coef_clamp_int(4, value));
      end
      default: return written & entry.writable;
    endcase
  endfunction

  function automatic bit in_register_map(register_list_t map, int offset);
    foreach (map[index]) if (map[index].offset == offset) return 1'b1;
    return 1'b0;
  endfunction

  // Write and read back a RW register: ones, zeros, random words, partial strobes
  task automatic check_read_write(bgt_tb_env env, register_entry_t entry);
    int unsigned word;
    int unsigned kept;
    bit [3:0] strobe;
    env.write_reg(entry.offset, 32'hFFFF_FFFF);
    env.expect_reg(entry.offset, stored_value(entry, 32'hFFFF_FFFF));
    env.write_reg(entry.offset, 0);
    env.expect_reg(entry.offset, stored_value(entry, 0));
    for (int trial = 0; trial < 3; trial++) begin
      word = 32'(env.rng.next());
      env.write_reg(entry.offset, word);
      env.expect_reg(entry.offset, stored_value(entry, word));
    end
    kept = stored_value(entry, word);
    strobe = 4'(env.rng.range(0, 14));
    env.write_reg(entry.offset, ~word, 1'b1, strobe);
    env.expect_reg(entry.offset, kept);
    env.write_reg(entry.offset, entry.reset);
  endtask

  // Words at and beyond both ends of the FFE range, with bits above the field set in some
  localparam int unsigned FFE_INIT_EDGES[8] = '{
      32'h0007_FFFF,
      32'h0007_FFE0,
      32'h0007_FFDF,
      32'h0008_0000,
      32'h0008_0020,
      32'h0008_0021,
      32'hFFF7_FFFF,
      32'h5558_0000
  };

  // Every register: reset value, access type, fields that read as zero, error responses
  task automatic test_reg_map(bgt_tb_env env);
    register_list_t map;
    int unsigned value;
    int unsigned start_value;
    int unsigned sticky;
    int holes;
    adc_override adc;
    adc = new(env);
    fork
      adc.run();
    join_none
    map = register_map();
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 64;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);

    // Reset values
    foreach (map[index]) begin
      if (map[index].access == ACCESS_WO) continue;
      env.expect_reg(map[index].offset, map[index].reset);
    end
    env.note($sformatf("reset values of %0d registers read", map.size()));

    // Read-write registers, every unit frozen so that ADAPT_CTRL can take any word
    env.write_reg(REG_FREEZE, FREEZE_GLOBAL);
    foreach (map[index]) begin
      if (map[index].access != ACCESS_RW || map[index].name == "FREEZE") continue;
      check_read_write(env, map[index]);
    end
    env.write_reg(REG_FREEZE, 32'hFFFF_FFFF);
    env.expect_reg(REG_FREEZE, 32'h8000_001F);
    env.write_reg(REG_FREEZE, 32'h0000_0015, 1'b1, 4'h7);
    env.expect_reg(REG_FREEZE, 32'h8000_001F);
    env.write_reg(REG_FREEZE, 0);
    env.expect_reg(REG_FREEZE, 0);
    env.note("read-write registers written with ones, zeros, random words and partial strobes");

    // Clamp the three FFE initial values at both ends of the FFE range
    foreach (map[index]) begin
      if (map[index].name != "FFE_MAIN_INIT" && map[index].name != "FFE_ALT_PRE_INIT" &&
          map[index].name != "FFE_ALT_POST_INIT")
        continue;
      foreach (FFE_INIT_EDGES[edge_index]) begin
        env.write_reg(map[index].offset, FFE_INIT_EDGES[edge_index]);
        env.expect_reg(map[index].offset, stored_value(map[index], FFE_INIT_EDGES[edge_index]));
      end
      env.write_reg(map[index].offset, map[index].reset);
      env.expect_reg(map[index].offset, map[index].reset);
    end
    env.note($sformatf("FFE initial values clamped to +-%0d on %0d edge words each", FFE_LIMIT,
                       $size(FFE_INIT_EDGES)));

    // Read-only registers ignore writes and answer with an error
    foreach (map[index]) begin
      if (map[index].access != ACCESS_RO) continue;
      env.read_reg(map[index].offset, start_value);
      env.write_reg(map[index].offset, ~start_value, 1'b1);
      env.expect_reg(map[index].offset, start_value);
    end
    env.note("read-only registers refuse writes");

    // Counters: a full write clears, a partial strobe changes nothing
    env.tx_illegal_rate = 1.0;
    env.phase_illegal_rate = 0.5;
    env.cycles(20);
    env.tx_illegal_rate = 0.0;
    env.phase_illegal_rate = 0.0;
    env.cycles(4);
    foreach (map[index]) begin
      if (map[index].access != ACCESS_COUNTER) continue;
      env.read_reg(map[index].offset, start_value);
      env.write_reg(map[index].offset, 32'hFFFF_FFFF, 1'b1, 4'(env.rng.range(0, 14)));
      env.expect_reg(map[index].offset, start_value);
      env.write_reg(map[index].offset, 32'(env.rng.next()));
      env.expect_reg(map[index].offset, 0);
    end
    env.note("counters cleared by any word, kept by partial strobes");

    // RETRAIN reads as zero, acts on bit 0 only
    env.expect_reg(ADDR_RETRAIN, 0);
    env.write_reg(ADDR_RETRAIN, 32'hFFFF_FFFE);
    env.write_reg(ADDR_RETRAIN, 1, 1'b1, 4'hE);
    env.write_reg(ADDR_RETRAIN, 1);
    env.expect_reg(ADDR_RETRAIN, 0);

    // STICKY set by rail steps and overloads, cleared bit by bit
    env.write_reg(ADDR_AGC_CTRL, (1 << 8) | 4);
    adc.burst_left[2] = 100;
    env.cycles(140);
    env.read_reg(ADDR_STICKY, sticky);
    env.note($sformatf("STICKY after rail samples: 0x%08h", sticky));
    env.check((sticky & STICKY_RAIL_STEP) != 0, "STICKY.RAIL_STEP not set by rail steps");
    env.check(((sticky >> STICKY_OVERLOAD_SHIFT) & 'hF) != 0, "STICKY.OVERLOAD not set by rails");
    env.write_reg(ADDR_STICKY, 0);
    env.expect_reg(ADDR_STICKY, sticky);
    env.write_reg(ADDR_STICKY, 32'hFFFF_FFFF, 1'b1, 4'h3);
    env.expect_reg(ADDR_STICKY, sticky);
    env.write_reg(ADDR_STICKY, STICKY_RAIL_STEP);
    env.expect_reg(ADDR_STICKY, sticky & ~STICKY_RAIL_STEP);
    env.write_reg(ADDR_STICKY, 32'hFFFF_FFFF);
    env.expect_reg(ADDR_STICKY, 0);
    env.write_reg(ADDR_AGC_CTRL, AGC_CTRL_RESET);

    // Every hole in the map
    holes = 0;
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      if (in_register_map(map, offset)) continue;
      env.read_reg(offset, value, 1'b1);
      env.write_reg(offset, 32'(env.rng.next()), 1'b1);
      holes++;
    end
    env.note($sformatf("%0d word addresses outside the map refused", holes));

    // Back-to-back writes and reads with random byte offsets
    for (int trial = 0; trial < 40; trial++) begin
      register_entry_t entry;
      int unsigned word;
      entry = map[env.rng.range(0, map.size() - 1)];
      if (entry.access != ACCESS_RW || entry.name == "FREEZE" || entry.name == "ADAPT_CTRL")
        continue;
      word = 32'(env.rng.next());
      env.write_reg(entry.offset + env.rng.range(0, 3), word);
      env.expect_reg(entry.offset + env.rng.range(0, 3), stored_value(entry, word));
      env.write_reg(entry.offset, entry.reset);
    end

    // Waited transfers
    env.write_reg(REG_COEF_ADDR, coef_address(2, 2, 0, 0));
    env.write_reg(REG_COEF_CMD, 1);
    env.read_reg(REG_COEF_RDATA, value);
    env.check(env.apb.last_waits > 0, "COEF_RDATA read while BUSY did not wait");
    env.check(value == 0, $sformatf("FFE tap 0 of pair 2 reads %0d", value));
    env.write_reg(REG_COEF_CMD, 1);
    env.write_reg(REG_COEF_CMD, 2, 1'b1, 4'hB);
    env.check(env.apb.last_waits > 0, "a partial-strobe COEF_CMD write while BUSY did not wait");
    env.write_reg(REG_COEF_CMD, 1);
    env.write_reg(REG_COEF_ADDR, coef_address(4, 2, 0, 1));
    env.write_reg(REG_COEF_CMD, 1, 1'b1);
    env.write_reg(REG_COEF_ADDR, coef_address(2, 2, 0, 0));
    env.write_reg(REG_COEF_CMD, 1);
    env.expect_reg(ADDR_TIMERS, TIMERS_RESET);
    env.check(env.apb.last_waits == 0, "a read of TIMERS waited while BUSY");
    env.expect_reg(REG_COEF_RDATA, 0);
  endtask

  // Header macros made by bgt_regs_table.py from include/bgt_regs.h
  function automatic bit read_header_table(bgt_tb_env env, ref int unsigned macros[string]);
    int file;
    string line;
    string name;
    longint unsigned value;
    file = $fopen({env.channel_dir, "/bgt_regs_table.txt"}, "r");
    if (file == 0) return 1'b0;
    while ($fgets(line, file) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d", name, value) == 2) macros[name] = int'(value);
    end
    $fclose(file);
    return macros.size() > 0;
  endfunction

  function automatic string header_key(string base, int index, string suffix);
    if (index < 0) return {"BGT_", base, suffix};
    return $sformatf("BGT_%s%s(%0d)", base, suffix, index);
  endfunction

  // Reset value in the header, under the names the header can give it
  function automatic bit header_reset(ref int unsigned macros[string], register_entry_t entry,
                                      output int unsigned value);
    string keys[$];
    keys.push_back(header_key(entry.name, entry.index, "_RESET"));
    keys.push_back(header_key(entry.name, -1, "_VALUE"));
    if (entry.index >= 0) begin
      keys.push_back($sformatf("BGT_%s_RESET_%0d", entry.name, entry.index));
      keys.push_back(header_key(entry.name, -1, "_RESET"));
    end
    if (entry.name.substr(0, 3) == "CNT_") keys.push_back("BGT_CNT_RESET");
    foreach (keys[index]) begin
      if (macros.exists(keys[index])) begin
        value = macros[keys[index]];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Position of the _SHIFT that ends a field macro name or comes before its arguments
  function automatic int field_suffix(string name);
    for (int position = name.len() - 6; position > 4; position--) begin
      if (name.substr(position, position + 5) != "_SHIFT") continue;
      if (position + 6 == name.len() || name[position+6] == "(") return position;
    end
    return -1;
  endfunction

  function automatic bit contiguous(int unsigned mask);
    int unsigned low;
    if (mask == 0) return 1'b0;
    low = mask & (~mask + 1);
    return ((mask + low) & mask) == 0;
  endfunction

  function automatic int lowest_bit(int unsigned mask);
    for (int bit_index = 0; bit_index < 32; bit_index++) if (mask[bit_index]) return bit_index;
    return -1;
  endfunction

  // Register of a field macro: the longest register name that prefixes it
  function automatic int field_register(register_list_t map, string key);
    int best;
    int best_length;
    string prefix;
    best = -1;
    best_length = 0;
    foreach (map[index]) begin
      prefix = {"BGT_", map[index].name, "_"};
      if (prefix.len() < key.len() && key.substr(0, prefix.len() - 1) == prefix &&
          prefix.len() > best_length) begin
        best = index;
        best_length = prefix.len();
      end
    end
    return best;
  endfunction

  typedef struct {
    string name;
    int shift;
    int unsigned mask;
  } header_field_t;

  // Fields of the collapse restart that share a register with another field
  function automatic void collapse_fields(output header_field_t fields[$]);
    fields.delete();
    fields.push_back('{"STEP_CTRL", 15, 32'h0000_8000});
    fields.push_back('{"COLLAPSE_HOLD", 0, 32'h0000_FFFF});
    fields.push_back('{"COLLAPSE_HOLD", 16, 32'hFFFF_0000});
  endfunction

  // Offsets, reset values and field positions of the C header against the block
  task automatic test_reg_header(bgt_tb_env env);
    int unsigned macros[string];
    register_list_t map;
    register_entry_t entry;
    int unsigned value;
    int unsigned expected;
    int unsigned mask;
    int unsigned original;
    int unsigned pattern;
    int shift;
    int found;
    int offsets;
    int resets;
    int fields;
    int written;
    int field_index;
    int position;
    string key;
    string base;
    header_field_t wanted[$];
    map = register_map();
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 64;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    if (!read_header_table(env, macros)) begin
      env.fail("no header macros: run dv/tests/bgt_regs_table.py (make channels)");
      return;
    end
    env.note($sformatf("header macros: %0d values", macros.size()));

    // Identifier
    if (macros.exists("BGT_ID_VALUE")) begin
      env.expect_reg(REG_ID, macros["BGT_ID_VALUE"]);
      env.check(macros["BGT_ID_VALUE"] == BLOCK_ID, $sformatf(
                "BGT_ID_VALUE is 0x%08h, the interface document gives 0x%08h",
                macros["BGT_ID_VALUE"],
                BLOCK_ID
                ));
    end else env.fail("the header has no BGT_ID_VALUE");

    // Offsets and reset values of every register
    offsets = 0;
    resets  = 0;
    foreach (map[index]) begin
      entry = map[index];
      key   = header_key(entry.name, entry.index, "_OFFSET");
      if (!macros.exists(key)) begin
        env.fail($sformatf("the header has no offset %s", key));
        continue;
      end
      offsets++;
      env.check(macros[key] == entry.offset, $sformatf(
                "%s is 0x%03h, the interface document gives 0x%03h", key, macros[key], entry.offset));
      if (entry.access == ACCESS_WO) continue;
      if (!header_reset(macros, entry, expected)) begin
        env.fail($sformatf("the header has no reset value for %s", register_label(entry)));
        continue;
      end
      resets++;
      env.read_reg(macros[key], value);
      env.check(value == expected, $sformatf(
                "%s at header offset 0x%03h reads 0x%08h after reset, the header gives 0x%08h",
                register_label(
                    entry
                ),
                macros[key],
                value,
                expected
                ));
    end
    env.note($sformatf("%0d header offsets and %0d reset values checked", offsets, resets));

    // Field positions: each mask contiguous from its shift, written and read back where writable
    env.write_reg(REG_FREEZE, FREEZE_GLOBAL);
    fields  = 0;
    written = 0;
    foreach (macros[name]) begin
      field_index = -1;
      position = field_suffix(name);
      if (position < 0) continue;
      base = {name.substr(0, position - 1), "_MASK", name.substr(position + 6, name.len() - 1)};
      if (position + 6 < name.len()) field_index = name[position+7] - "0";
      if (!macros.exists(base)) continue;
      shift = int'(macros[name]);
      mask  = macros[base];
      found = field_register(map, name);
      if (found < 0) continue;

      // Pair fields have four instances, step-shift fields one per unit
      if (map[found].name == "ADAPT_STEP" || map[found].name == "STEP_SHIFT") begin
        if (field_index >= ADAPT_UNITS) continue;
      end else if (field_index >= NUM_PAIRS) continue;
      fields++;
      env.check(contiguous(mask) && lowest_bit(mask) == shift, $sformatf(
                "%s is %0d but %s is 0x%08h", name, shift, base, mask));
      if (map[found].access != ACCESS_RW || map[found].name == "FREEZE") continue;
      entry = map[found];
      for (int trial = 0; trial < 2; trial++) begin
        pattern = ((trial == 0) ? 32'h5555_5555 : 32'hAAAA_AAAA) & (mask >> shift);
        if (entry.name == "DESKEW" && pattern > DESKEW_MAX) pattern = DESKEW_MAX;
        env.read_reg(entry.offset, original);
        env.write_reg(entry.offset, (original & ~mask) | (pattern << shift));
        env.read_reg(entry.offset, value);
        env.check(((value & mask) >> shift) == pattern, $sformatf(
                  "%s: wrote %0d into the field, %s reads 0x%08h", name, pattern, register_label(
                  entry), value));
        env.write_reg(entry.offset, original);
      end
      written++;
    end
    env.write_reg(REG_FREEZE, 0);
    env.note($sformatf("%0d field macros checked, %0d of them written and read back", fields,
                       written));
    env.check(fields > 0, "no field macro found in the header");

    // Find the collapse fields of the interface document among the field macros
    collapse_fields(wanted);
    foreach (wanted[index]) begin
      key = "";
      foreach (macros[name]) begin
        position = field_suffix(name);
        if (position < 0 || position + 6 != name.len()) continue;
        base  = {name.substr(0, position - 1), "_MASK"};
        found = field_register(map, name);
        if (found < 0 || map[found].name != wanted[index].name) continue;
        if (macros[name] == wanted[index].shift && macros.exists(base) &&
            macros[base] == wanted[index].mask)
          key = name;
      end
      env.note($sformatf("%s field 0x%08h from bit %0d: %s", wanted[index].name,
                         wanted[index].mask, wanted[index].shift,
                         key == "" ? "not in the header" : key));
      env.check(key != "", $sformatf("the header has no %s field with mask 0x%08h",
                                     wanted[index].name, wanted[index].mask));
    end
  endtask

  function automatic int unsigned field(int unsigned word, int shift, int width);
    return (word >> shift) & ((1 << width) - 1);
  endfunction

  // Cycle in which the transfer that just returned completed
  function automatic longint completed_cycle(bgt_tb_env env);
    return env.current_dut_cycle() - 1;
  endfunction

  task automatic wait_status(bgt_tb_env env, bit level, int limit, string label, output int waited);
    waited = 0;
    while (env.vif.dsp_ctl_loc_rcvr_status !== level && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    if (env.vif.dsp_ctl_loc_rcvr_status === level)
      env.note($sformatf("%s: Loc_rcvr_status %0d after %0d cycles", label, level, waited));
    else
      env.fail($sformatf("%s: Loc_rcvr_status not %0d within %0d cycles", label, level, limit));
  endtask

  // Averages and status holds short enough for a test of a few thousand cycles
  task automatic fast_status(bgt_tb_env env);
    env.write_reg(ADDR_AVERAGE, (AVERAGE_RESET & ~32'hFF) | 32'h44);
    env.write_reg(ADDR_STATUS_HOLD, 32'h0040_0040);
    env.write_reg(ADDR_TIMERS, (TIMERS_RESET & 32'hFFFF_0000) | 1);
    env.note("averages at shift 4, OK_HOLD and FAIL_HOLD 64 cycles, MINWAIT 256 cycles");
  endtask

  // Gain trim at 1.0 in every pair, now and after every reinitialization, so that the FFE
  // output equals the ADC sample
  task automatic unity_gain(bgt_tb_env env);
    env.write_reg(ADDR_GAIN_INIT, GAIN_UNITY_STORED);
    for (int pair = 0; pair < NUM_PAIRS; pair++) env.load_coef(4, pair, 0, 0, GAIN_UNITY_STORED);
  endtask

  // Reset in IDLE, then DATA under the schedule with the LEVELS signal until the status is OK
  task automatic bring_up_levels(bgt_tb_env env, adc_override adc, bit role);
    int waited;
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.ctl_role = role;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    fast_status(env);
    unity_gain(env);
    adc.set_all(OVERRIDE_LEVELS);
    env.ctl_phase = int'(PHASE_DATA);
    wait_status(env, 1'b1, 4000, "DATA with the LEVELS signal", waited);
  endtask

  task automatic report_counter(bgt_tb_env env, string label, int offset, output int unsigned value);
    env.read_reg(offset, value);
    env.note($sformatf("  %-22s %6d", label, value));
  endtask

  // Clear a counter whose event happens in every cycle and read it at once. The clear keeps
  // the events of its own cycle, so the read sees the events of every cycle from the clear on.
  task automatic clear_in_traffic(bgt_tb_env env, string label, int offset, int per_cycle,
                                  int gap = 2);
    int unsigned value;
    longint cleared;
    longint seen;
    for (int trial = 0; trial < 6; trial++) begin
      env.cycles(env.rng.range(0, 3));
      env.write_reg(offset, 32'(env.rng.next()));
      cleared = completed_cycle(env);
      env.cycles(env.rng.range(0, gap));
      env.read_reg(offset, value);
      seen = completed_cycle(env);
      if (per_cycle > 0)
        env.check(value == per_cycle * (seen - cleared), $sformatf(
                  "%s cleared in cycle %0d reads %0d in cycle %0d, expected %0d",
                  label,
                  cleared,
                  value,
                  seen,
                  per_cycle * (seen - cleared)
                  ));
      else
        env.check(value > 0, $sformatf(
                  "%s cleared in cycle %0d in traffic reads 0 in cycle %0d", label, cleared, seen));
    end
  endtask

  // Every counter driven by its own event at the ports
  task automatic test_counter_events(bgt_tb_env env);
    adc_override adc;
    int unsigned value;
    int unsigned sticky;
    int unsigned slips;
    int waited;
    longint started;
    longint elapsed;
    adc = new(env);
    fork
      adc.run();
    join_none
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_ZERO;
    env.ctl_role = 1'b0;
    env.ctl_phase = int'(PHASE_DATA);
    env.reset_dut(6);
    software_control(env);
    unity_gain(env);

    // Forward phase ramp: no proportional term, the frequency grows by 32 phase LSB per cycle. The
    // widest FREQ_LIMIT is written first, because the reset limit stops the ramp at 1/16 code per
    // cycle.
    env.note("timing loop ramped forward from a constant detector output");
    env.write_reg(ADDR_TIMING_LIMIT, TIMING_LIMIT_WIDEST);
    env.write_reg(ADDR_TIMING_GAIN, (TIMING_GAIN_RESET & ~32'h3FF) | (10 << 5) | 31);
    env.write_reg(ADDR_TIMING_TARGET, 32'h0000_8000);
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE | TIMING_MODE_ACQUIRE);
    env.cycles(env.scaled(2600, 6000));
    report_counter(env, "CNT_SLIP_FWD", ADDR_CNT_SLIP_FWD, slips);
    env.check(slips > 0, "no forward slip while the phase ramped forward");
    report_counter(env, "CNT_SLIP_BACK", ADDR_CNT_SLIP_BACK, value);
    env.check(value == 0, "backward slips while the phase ramped forward");
    report_counter(env, "CNT_TIMING_LIMIT", ADDR_CNT_TIMING_LIMIT, value);
    env.check(value > 0, "no slew limit once the ramp passed one code per cycle");
    clear_in_traffic(env, "CNT_TIMING_LIMIT", ADDR_CNT_TIMING_LIMIT, 0);

    // Backward ramp from a cold restart in IDLE, which clears the frequency
    env.note("timing loop ramped backward after a cold restart");
    env.write_reg(ADDR_TIMING_TARGET, 0);
    env.ctl_phase = int'(PHASE_IDLE);
    env.cycles(4);
    env.ctl_phase = int'(PHASE_DATA);
    env.cycles(100);
    env.write_reg(ADDR_CNT_SLIP_FWD, 0);
    env.write_reg(ADDR_CNT_SLIP_BACK, 0);
    env.write_reg(ADDR_TIMING_TARGET, 32'h0000_7FFF);
    env.cycles(env.scaled(1800, 4000));
    report_counter(env, "CNT_SLIP_BACK", ADDR_CNT_SLIP_BACK, value);
    env.check(value > 0, "no backward slip while the phase ramped backward");
    report_counter(env, "CNT_SLIP_FWD", ADDR_CNT_SLIP_FWD, value);
    env.check(value == 0, "forward slips while the phase ramped backward");

    // Frequency driven into its clamp, with clears and STICKY writes meeting the events
    env.note("timing frequency driven into its clamp");
    env.write_reg(ADDR_TIMING_GAIN, (TIMING_GAIN_RESET & ~32'h3FF) | 31);
    env.write_reg(ADDR_TIMING_TARGET, 32'h0000_8000);
    env.cycles(600);
    report_counter(env, "CNT_FREQ_CLAMP", ADDR_CNT_FREQ_CLAMP, value);
    env.check(value > 0, "no frequency clamp counted");
    clear_in_traffic(env, "CNT_FREQ_CLAMP", ADDR_CNT_FREQ_CLAMP, 1);
    for (int trial = 0; trial < 4; trial++) begin
      env.write_reg(ADDR_STICKY, STICKY_FREQ_CLAMP);
      env.read_reg(ADDR_STICKY, sticky);
      env.check((sticky & STICKY_FREQ_CLAMP) != 0,
                "STICKY.FREQ_CLAMP cleared in a cycle in which the frequency clamped");
    end

    // Lower the limit under the clamped frequency, the next update clamps to 256 * 256
    env.write_reg(ADDR_TIMING_LIMIT, 256);
    env.cycles(4);
    env.read_reg(ADDR_TIMING_FREQ, value);
    env.check(value == 65536, $sformatf("TIMING_FREQ reads %0d at FREQ_LIMIT 256", int'(value)));
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE);
    env.write_reg(ADDR_TIMING_GAIN, TIMING_GAIN_RESET);
    env.write_reg(ADDR_TIMING_TARGET, 0);
    env.write_reg(ADDR_TIMING_LIMIT, TIMING_LIMIT_RESET);

    // Rails on pair 1 for many windows, two short bursts on pair 3
    env.note("rail samples on pair 1 for 1300 cycles, two bursts of 10 cycles on pair 3");
    env.write_reg(ADDR_AGC_CTRL, AGC_CTRL_RESET);
    for (int pair = 0; pair < NUM_PAIRS; pair++) env.write_reg(ADDR_CNT_OVERLOAD + 4 * pair, 0);
    adc.burst_left[1] = 1300;
    env.cycles(100);
    adc.burst_left[3] = 10;
    env.cycles(60);
    adc.burst_left[3] = 10;
    env.cycles(1200);
    report_counter(env, "CNT_RAIL_STEP", ADDR_CNT_RAIL_STEP, value);
    env.check(value >= 1, "no rail step in 1300 cycles of rails, which span four windows");
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      report_counter(env, $sformatf("CNT_OVERLOAD[%0d]", pair), ADDR_CNT_OVERLOAD + 4 * pair, value);
      env.check(value == ((pair == 1) ? 1 : (pair == 3) ? 2 : 0), $sformatf(
                "CNT_OVERLOAD[%0d] is %0d", pair, value));
    end
    env.read_reg(ADDR_STICKY, sticky);
    env.check(field(sticky, STICKY_OVERLOAD_SHIFT, NUM_PAIRS) == 'hA, $sformatf(
              "STICKY 0x%08h: OVERLOAD should be set for pairs 1 and 3 only", sticky));
    env.check((sticky & STICKY_RAIL_STEP) != 0, "STICKY.RAIL_STEP not set");
    env.write_reg(ADDR_AGC_CTRL, AGC_CTRL_NO_RAIL_STEP);

    // Maxwait expiries in SILENT with no signal
    env.note("SILENT with no signal and MAXWAIT 1");
    env.write_reg(ADDR_TIMERS, (1 << 16) | 4);
    env.write_reg(ADDR_CNT_MAXWAIT, 0);
    env.ctl_phase = int'(PHASE_SILENT);
    started = env.current_dut_cycle();
    env.cycles(1300);
    report_counter(env, "CNT_MAXWAIT", ADDR_CNT_MAXWAIT, value);
    elapsed = env.current_dut_cycle() - started;
    env.check(value >= elapsed / 257 - 1 && value <= elapsed / 257 + 1, $sformatf(
              "%0d maxwait expiries in %0d cycles, expected one per 257 cycles", value, elapsed));
    env.read_reg(ADDR_STICKY, sticky);
    env.check((sticky & STICKY_MAXWAIT) != 0, "STICKY.MAXWAIT not set");
    env.write_reg(ADDR_TIMERS, TIMERS_RESET);

    // A status drop in DATA
    env.note("status OK in DATA on the LEVELS signal, then the signal removed");
    env.ctl_phase = int'(PHASE_IDLE);
    env.cycles(4);
    fast_status(env);
    adc.set_all(OVERRIDE_LEVELS);
    env.ctl_phase = int'(PHASE_DATA);
    wait_status(env, 1'b1, 4000, "LEVELS signal", waited);
    adc.set_all(OVERRIDE_ZERO);
    wait_status(env, 1'b0, 4000, "signal removed", waited);
    env.cycles(2);
    report_counter(env, "CNT_RETRAIN", ADDR_CNT_RETRAIN, value);
    env.check(value == 1, "CNT_RETRAIN is not 1 after one drop in DATA");
    env.read_reg(ADDR_STICKY, sticky);
    env.check((sticky & STICKY_RETRAIN) != 0, "STICKY.RETRAIN not set");
    adc.set_all(OVERRIDE_OFF);

    // Illegal codes in every cycle, so that every clear meets an increment
    env.note("illegal TX and phase codes in every cycle");
    env.tx_illegal_rate = 1.0;
    env.phase_illegal_rate = 1.0;
    env.cycles(4);
    clear_in_traffic(env, "CNT_ILLEGAL_TX[2]", REG_CNT_ILLEGAL_TX + 8, 2);
    clear_in_traffic(env, "CNT_ILLEGAL_PHASE", REG_CNT_ILLEGAL_PHASE, 1);
    env.tx_illegal_rate = 0.0;
    env.phase_illegal_rate = 0.0;

    // Both saturation nodes in every symbol: a constant 300 on pairs 0 and 2 with large gains
    env.note("FFE output of pair 0 and canceller sum of pair 2 saturating in every symbol");
    for (int tap = 0; tap < FFE_TAPS; tap++) env.load_coef(2, 0, 0, tap, FFE_LIMIT);
    env.load_coef(4, 0, 0, 0, GAIN_LIMIT);
    env.load_coef(4, 2, 0, 0, GAIN_LIMIT);
    adc.mode[0] = OVERRIDE_CONSTANT;
    adc.mode[2] = OVERRIDE_CONSTANT;
    env.cycles(30);
    clear_in_traffic(env, "CNT_FFE_SAT[0]", REG_CNT_FFE_SAT, 2);
    clear_in_traffic(env, "CNT_SUM_SAT[2]", REG_CNT_SUM_SAT + 8, 2);
    adc.set_all(OVERRIDE_OFF);

    // Clamps of the DFE at step shift 0 on random samples, which come in most cycles
    env.note("DFE clamping at step shift 0");
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 400;
    env.write_reg(REG_ADAPT_STEP, 0);
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE | (1 << 3));
    env.cycles(100);
    clear_in_traffic(env, "CNT_CLAMP[1]", REG_CNT_CLAMP + 4, 0, 30);
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE);
    env.adc_mode = ADC_ZERO;
  endtask

  // FFE output at and past both rails. Every tap holds 1.0 and the ADC a constant of 256, so the FFE
  // sum is exactly 2**24 and the output equals the used gain word, which sets the output of each pair
  // to one chosen value on either side of each rail.
  task automatic test_ffe_saturation(bgt_tb_env env);
    localparam int TAP_ONE_STORED = 1 << (FFE_USED_FRAC + FFE_DROP);
    localparam int RUN_CYCLES = 64;
    adc_override adc;
    int gains[2][NUM_PAIRS];
    bit saturates[2][NUM_PAIRS];
    int unsigned value;
    adc = new(env);
    fork
      adc.run();
    join_none
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.ctl_phase = int'(PHASE_DATA);
    env.reset_dut(6);
    software_control(env);
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      for (int tap = 0; tap < FFE_TAPS; tap++) env.load_coef(2, pair, 0, tap, TAP_ONE_STORED);

    // Outputs of 32767, 32768, 32766 and 32769, then -32767, -32768, -32769 and -40000
    gains = '{'{32767, 32768, 32766, 32769}, '{32767, 32768, 32769, 40000}};
    saturates = '{'{1'b0, 1'b1, 1'b0, 1'b1}, '{1'b0, 1'b0, 1'b1, 1'b1}};
    adc.set_all(OVERRIDE_CONSTANT);
    for (int side = 0; side < 2; side++) begin
      adc.constant = (side == 0) ? 256 : -256;
      env.note($sformatf("constant ADC sample %0d, FFE outputs %0d to %0d", adc.constant,
                         (side == 0) ? gains[side][2] : -gains[side][3],
                         (side == 0) ? gains[side][3] : -gains[side][0]));
      for (int pair = 0; pair < NUM_PAIRS; pair++)
        env.load_coef(4, pair, 0, 0, gains[side][pair] << GAIN_DROP);
      env.cycles(40);

      // Clear every counter, run, and read them back
      for (int pair = 0; pair < NUM_PAIRS; pair++) env.write_reg(REG_CNT_FFE_SAT + 4 * pair, 0);
      env.cycles(RUN_CYCLES);
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        report_counter(env, $sformatf("CNT_FFE_SAT[%0d]", pair), REG_CNT_FFE_SAT + 4 * pair, value);
        if (saturates[side][pair])
          env.check(value >= 2 * RUN_CYCLES, $sformatf(
                    "CNT_FFE_SAT[%0d] reads %0d with the output past the rail", pair, value));
        else
          env.check(value == 0, $sformatf(
                    "CNT_FFE_SAT[%0d] reads %0d with the output inside the rails", pair, value));
      end
    end
    adc.set_all(OVERRIDE_OFF);
  endtask

  // Reset in traffic for both roles under the schedule, outputs in reset, first access in cycle 0
  task automatic test_reset_roles(bgt_tb_env env);
    adc_override adc;
    int unsigned value;
    bit error;
    int phase;
    adc = new(env);
    fork
      adc.run();
    join_none
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    adc.set_all(OVERRIDE_LEVELS);

    for (int round = 0; round < env.scaled(6, 20); round++) begin
      env.ctl_role = round % 2;
      phase = env.rng.range(1, 3);
      env.ctl_phase = int'(PHASE_IDLE);
      env.cycles(3);
      env.ctl_phase = phase;
      env.write_reg(REG_AFE, (env.rng.range(0, 63) << 8) | env.rng.range(1, 127));
      env.write_reg(ADDR_TIMING_TARGET, env.rng.range(0, 'hFFFF));
      env.cycles(env.rng.range(100, 500));
      env.note($sformatf("round %0d: %s in phase %0d, reset in traffic", round,
                         env.ctl_role ? "leader" : "follower", phase));

      // Reset inside a cycle
      repeat (env.rng.range(0, 4)) #1ns;
      env.vif.rst_n = 1'b0;
      #1ns;
      env.check_reset_outputs("right after rst_n fell");
      repeat (2) @(posedge env.vif.clk);
      #1ns;
      env.check(env.vif.dsp_afe_phase == 0 && env.vif.dsp_afe_gain == AFE_GAIN_RESET, $sformatf(
                "AFE outputs %0d and %0d after two edges in reset, expected 0 and %0d",
                env.vif.dsp_afe_phase,
                env.vif.dsp_afe_gain,
                AFE_GAIN_RESET
                ));
      env.cycles(env.rng.range(0, 4));
      env.check_reset_outputs("in reset");
      env.check(env.vif.dsp_afe_phase == 0 && env.vif.dsp_afe_gain == AFE_GAIN_RESET,
                "AFE outputs left their reset values in reset");
      repeat (env.rng.range(0, 4)) #1ns;
      env.vif.rst_n = 1'b1;

      // First transfer waits through the release and completes in cycle 0
      if (round % 2 == 0) env.apb.transfer(1'b1, REG_CTRL, 2, 4'hF, value, error);
      else env.apb.transfer(1'b0, ADDR_MSE, 0, 4'h0, value, error);
      env.check(!error, "first transfer after reset failed");
      env.check(env.dut_cycle == 0, $sformatf(
                "the first transfer after reset completed in cycle %0d", env.dut_cycle));
      if (round % 2 == 1)
        env.check(value == AVERAGE_MAX_VALUE, $sformatf("MSE[0] reads 0x%08h in cycle 0", value));
      env.expect_reg(REG_AFE, AFE_RESET);
      env.expect_reg(REG_ADAPT_CTRL, 0);
      env.expect_reg(ADDR_STICKY, 0);
      env.expect_reg(ADDR_TIMING_TARGET, 0);
      env.expect_reg(ADDR_CNT_MAXWAIT, 0);
      env.read_reg(REG_STATUS, value);
      env.check(field(value, 0, 2) == phase, $sformatf(
                "STATUS.PHASE %0d after reset with phase %0d on the port", field(value, 0, 2), phase
                ));
      env.check((value & STATUS_OK_MASK) == 0, "STATUS.LOC_RCVR_STATUS set right after reset");
    end
  endtask

  // One cycle of each illegal phase code in DATA changes nothing but the counter
  task automatic test_phase_illegal(bgt_tb_env env);
    adc_override adc;
    status_watch watch;
    int unsigned start_value;
    int unsigned value;
    adc = new(env);
    watch = new(env);
    fork
      adc.run();
      watch.run();
    join_none
    bring_up_levels(env, adc, 1'b1);
    env.cycles(200);
    env.read_reg(REG_STATUS, start_value);
    watch.armed = 1'b1;
    for (int code = 4; code < 8; code++) begin
      env.ctl_phase = code;
      env.cycles(1);
      env.ctl_phase = int'(PHASE_DATA);
      env.cycles(env.rng.range(3, 40));
      env.read_reg(REG_STATUS, value);
      env.check((value & 32'hFF) == (start_value & 32'hFF), $sformatf(
                "STATUS 0x%08h after illegal code %0d, 0x%08h before", value, code, start_value));
    end
    env.cycles(100);
    watch.armed = 1'b0;
    env.expect_reg(REG_CNT_ILLEGAL_PHASE, 4);
    env.expect_reg(ADDR_CNT_RETRAIN, 0);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      env.read_reg(ADDR_MSE + 4 * pair, value);
      env.check(value < MSE_OK_PAM5_RESET, $sformatf(
                "MSE[%0d] is 0x%08h after the illegal codes, the averages restarted", pair, value));
    end
    env.note($sformatf("4 illegal codes in DATA: status low in %0d cycles", watch.low_cycles));
    env.check(watch.low_cycles == 0, "Loc_rcvr_status dropped on an illegal phase code");
  endtask

  // First step of a role and phase in the reset schedule
  function automatic int first_step(bit role, int phase);
    return field(SCHED_START_RESET, 16 * role + 4 * (phase - 1), 4);
  endfunction

  // Every phase change, both roles, with the role changing on the same edge at times
  task automatic test_phase_orders(bgt_tb_env env);
    adc_override adc;
    int unsigned value;
    int current;
    bit held_role;
    int changes;
    adc = new(env);
    fork
      adc.run();
    join_none
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    adc.set_all(OVERRIDE_LEVELS);
    current = int'(PHASE_IDLE);
    held_role = 1'b0;
    changes = 0;

    for (int pass = 0; pass < env.scaled(2, 6); pass++) begin
      for (int from = 0; from < 4; from++) begin
        for (int to = 0; to < 4; to++) begin
          if (to == from) continue;
          if (current != from) begin
            if (current == int'(PHASE_IDLE)) held_role = env.ctl_role;
            env.ctl_phase = from;
            current = from;
            env.cycles(env.rng.range(20, 200));
          end

          // Change the phase, and the role with it at times
          if (env.rng.chance(0.3)) env.ctl_role = !env.ctl_role;
          if (from == int'(PHASE_IDLE)) held_role = env.ctl_role;
          env.ctl_phase = to;
          current = to;
          changes++;
          env.cycles(env.rng.range(3, 6));
          env.read_reg(REG_STATUS, value);
          env.check(field(value, 0, 2) == to, $sformatf(
                    "phase %0d to %0d: STATUS.PHASE %0d", from, to, field(value, 0, 2)));
          if (to == int'(PHASE_IDLE)) begin
            env.check((value & STATUS_OK_MASK) == 0, "STATUS.LOC_RCVR_STATUS set in IDLE");
          end else begin
            env.check(field(value, 2, 1) == held_role, $sformatf(
                      "phase %0d to %0d: STATUS.ROLE %0d, role taken on leaving IDLE %0d",
                      from,
                      to,
                      field(
                          value, 2, 1
                      ),
                      held_role
                      ));
            env.check(field(value, STATUS_STEP_SHIFT, 4) == first_step(held_role, to), $sformatf(
                      "phase %0d to %0d as %s: STATUS.STEP %0d, expected %0d",
                      from,
                      to,
                      held_role ? "leader" : "follower",
                      field(
                          value, STATUS_STEP_SHIFT, 4
                      ),
                      first_step(
                          held_role, to
                      )
                      ));
          end
          env.cycles(env.rng.range(20, 300));
        end
      end
    end
    env.note($sformatf("%0d phase changes made", changes));
  endtask

  // A few coefficients of every unit of every pair: the first, second and last taps, FFE taps 3
  // and 4 and the gain trim
  function automatic coef_slot_list_t sample_coefficients();
    coef_slot_list_t every;
    coef_slot_list_t chosen;
    int taps;
    every = all_coefficients();
    foreach (every[index]) begin
      taps = coef_taps(every[index].unit, every[index].filter);
      if (every[index].tap < 2 || every[index].tap == taps - 1 ||
          (every[index].unit == 2 && every[index].tap >= FFE_CURSOR - 1 &&
           every[index].tap <= FFE_CURSOR))
        chosen.push_back(every[index]);
    end
    return chosen;
  endfunction

  function automatic int initial_value(int unit, int tap, int ffe_main, int gain);
    if (unit == 2 && tap == FFE_CURSOR) return ffe_main;
    if (unit == 4) return gain;
    return 0;
  endfunction

  task automatic load_samples(bgt_tb_env env, coef_slot_list_t slots, int unit_mask,
                              ref int values[$]);
    foreach (slots[index]) begin
      if (((unit_mask >> slots[index].unit) & 1) == 0) continue;
      values[index] = random_word(env, slots[index].unit, 1'b1);
      env.load_coef(slots[index].unit, slots[index].pair, slots[index].filter, slots[index].tap,
                    values[index]);
    end
  endtask

  // Frozen units keep their values, the others take the initial values
  task automatic check_restart(bgt_tb_env env, string label, coef_slot_list_t slots, int frozen,
                               bit reinitialized, int ffe_main, int gain, ref int values[$]);
    int expected[$];
    int seen[$];
    foreach (slots[index]) begin
      if (reinitialized && ((frozen >> slots[index].unit) & 1) == 0)
        values[index] = initial_value(slots[index].unit, slots[index].tap, ffe_main, gain);
      expected.push_back(values[index]);
    end
    read_coefficients(env, slots, seen);
    env.note($sformatf("%s: %0d coefficients read, %0d differ", label, slots.size(),
                       count_differences(env, slots, expected, seen, label)));
  endtask

  // Freeze held through IDLE, RETRAIN and a maxwait expiry in TRAINING
  task automatic test_freeze_restarts(bgt_tb_env env);
    adc_override adc;
    coef_slot_list_t slots;
    coef_slot_list_t kept_slots;
    int values[$];
    int kept_values[$];
    int frozen;
    int ffe_main;
    int gain;
    int unsigned value;
    adc = new(env);
    fork
      adc.run();
    join_none
    slots = sample_coefficients();
    foreach (slots[index]) values.push_back(reset_word(slots[index].unit, slots[index].tap));
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.ctl_role = 1'b0;
    env.ctl_phase = int'(PHASE_DATA);
    env.reset_dut(6);
    adc.set_all(OVERRIDE_LEVELS);

    // Software control with no unit adapting, so that every value is known
    software_control(env);
    ffe_main = 229376;
    gain = 73728;
    env.write_reg(ADDR_FFE_MAIN_INIT, ffe_main);
    env.write_reg(ADDR_GAIN_INIT, gain);
    env.write_reg(ADDR_TIMERS, (1 << 16) | 4);
    frozen = env.rng.range(1, 30);
    env.write_reg(REG_FREEZE, frozen);
    env.note($sformatf("software control, FREEZE 0x%02h", frozen));
    load_samples(env, slots, 'h1F, values);

    env.ctl_phase = int'(PHASE_IDLE);
    env.cycles(20);
    env.ctl_phase = int'(PHASE_DATA);
    env.cycles(20);
    check_restart(env, "cold restart in IDLE", slots, frozen, 1'b1, ffe_main, gain, values);

    load_samples(env, slots, 'h1F, values);
    env.write_reg(ADDR_RETRAIN, 1);
    env.cycles(20);
    check_restart(env, "RETRAIN", slots, frozen, 1'b1, ffe_main, gain, values);

    load_samples(env, slots, 'h1F, values);
    env.write_reg(ADDR_CNT_MAXWAIT, 0);
    adc.set_all(OVERRIDE_ZERO);
    env.ctl_phase = int'(PHASE_TRAINING);
    env.cycles(300);
    env.ctl_phase = int'(PHASE_DATA);
    env.read_reg(ADDR_CNT_MAXWAIT, value);
    env.check(value == 1, $sformatf("%0d maxwait expiries in 300 cycles of TRAINING, expected 1",
                                    value));
    check_restart(env, "maxwait expiry in TRAINING", slots,
                  frozen | (1 << ADAPT_FFE) | (1 << ADAPT_DFE) | (1 << ADAPT_GAIN), 1'b1, ffe_main,
                  gain, values);

    load_samples(env, slots, 'h1F, values);
    env.write_reg(REG_CTRL, CTRL_WARM_RESTART);
    env.ctl_phase = int'(PHASE_IDLE);
    env.cycles(20);
    env.ctl_phase = int'(PHASE_DATA);
    env.cycles(20);
    check_restart(env, "warm restart in IDLE", slots, frozen, 1'b0, ffe_main, gain, values);
    env.write_reg(REG_CTRL, 0);

    // The schedule adapting the units that are not frozen, the others held through restarts
    if (env.rng.chance(0.5)) begin
      frozen = 'h1F;
      value  = FREEZE_GLOBAL | env.rng.range(0, 31);
    end else begin
      frozen = env.rng.range(1, 30);
      value  = frozen;
    end
    env.write_reg(REG_FREEZE, value);
    env.write_reg(ADDR_AGC_CTRL, AGC_CTRL_RESET);
    env.write_reg(REG_ADAPT_CTRL, 0);
    adc.set_all(OVERRIDE_LEVELS);
    env.note($sformatf("schedule control, FREEZE 0x%08h", value));
    load_samples(env, slots, frozen, values);
    for (int change = 0; change < env.scaled(6, 20); change++) begin
      case (env.rng.range(0, 3))
        0: env.ctl_phase = int'(PHASE_IDLE);
        1: env.write_reg(ADDR_RETRAIN, 1);
        2: env.ctl_role = !env.ctl_role;
        default: env.ctl_phase = env.rng.range(1, 3);
      endcase
      for (int part = 0; part < 4; part++) begin
        env.cycles(env.rng.range(10, 150));
        env.read_reg(ADDR_TIMING_PHASE, value);
        env.read_reg(ADDR_TIMING_FREQ, value);
      end
      env.read_reg(REG_STATUS, value);
      env.note($sformatf("  STATUS 0x%08h in cycle %0d", value, completed_cycle(env)));
      if (env.ctl_phase == int'(PHASE_IDLE)) env.ctl_phase = env.rng.range(1, 3);
    end
    kept_slots.delete();
    kept_values.delete();
    foreach (slots[index]) begin
      if (((frozen >> slots[index].unit) & 1) == 0) continue;
      kept_slots.push_back(slots[index]);
      kept_values.push_back(values[index]);
    end
    check_restart(env, "frozen units after schedule traffic and restarts", kept_slots, frozen,
                  1'b0, ffe_main, gain, kept_values);
  endtask

  // Training that cannot converge: maxwait expiries at maxwait intervals and no hang, and none
  // in DATA
  task automatic test_maxwait(bgt_tb_env env);
    adc_override adc;
    int unsigned value;
    int unsigned previous;
    longint started;
    longint elapsed;
    int waited;
    int phases[2] = '{int'(PHASE_TRAINING), int'(PHASE_SILENT)};
    adc = new(env);
    fork
      adc.run();
    join_none
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_TRAINING;
    env.ctl_role = 1'b0;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    env.write_reg(ADDR_TIMERS, (2 << 16) | 4);
    env.note("MAXWAIT 2 (512 cycles), no signal from the partner");

    foreach (phases[position]) begin
      env.ctl_phase = phases[position];
      env.write_reg(ADDR_CNT_MAXWAIT, 0);
      started = completed_cycle(env);
      previous = 0;
      for (int interval = 0; interval < env.scaled(4, 12); interval++) begin
        env.cycles(MAXWAIT_PERIOD + 8);
        env.read_reg(ADDR_CNT_MAXWAIT, value);
        env.check(value > previous, $sformatf("no maxwait expiry in %0d cycles of phase %0d",
                                              MAXWAIT_PERIOD, env.ctl_phase));
        previous = value;
      end
      elapsed = completed_cycle(env) - started;
      env.note($sformatf("phase %0d: %0d expiries in %0d cycles (one per %0d)", env.ctl_phase,
                         value, elapsed, MAXWAIT_PERIOD));
      env.check(value >= elapsed / MAXWAIT_PERIOD - 1 && value <= elapsed / MAXWAIT_PERIOD, $sformatf(
                "%0d maxwait expiries in %0d cycles", value, elapsed));
    end

    // Status OK in DATA, then a replug takes the signal away for several maxwait periods
    env.ctl_phase = int'(PHASE_IDLE);
    env.cycles(4);
    fast_status(env);
    unity_gain(env);
    env.write_reg(ADDR_TIMERS, (2 << 16) | 1);
    adc.set_all(OVERRIDE_LEVELS);
    env.ctl_phase = int'(PHASE_DATA);
    wait_status(env, 1'b1, 4000, "DATA with the LEVELS signal", waited);
    env.write_reg(ADDR_CNT_MAXWAIT, 0);
    adc.set_all(OVERRIDE_ZERO);
    wait_status(env, 1'b0, 4000, "replug in DATA", waited);
    env.cycles(4 * MAXWAIT_PERIOD);
    env.expect_reg(ADDR_CNT_MAXWAIT, 0);
    env.expect_reg(ADDR_CNT_RETRAIN, 1);
    env.read_reg(REG_STATUS, value);
    env.check(field(value, 0, 2) == int'(PHASE_DATA), "STATUS.PHASE left DATA");
  endtask

  // Windup restart of the follower's frequency in SILENT
  localparam int WINDUP_HOLD_CYCLES = 4096;
  localparam longint WINDUP_MARGIN = 224;
  localparam int unsigned WINDUP_TARGET = 32'hFC18_FC18;
  localparam longint WINDUP_DETECTOR = 1000;
  localparam int unsigned WINDUP_AGC_BAND = 32'h0140_0000;
  localparam int WINDUP_WAIT_LIMIT = 20000;
  localparam int WINDUP_STAY_CYCLES = WINDUP_HOLD_CYCLES + 1000;
  localparam longint PHASE_MODULUS = longint'(1) << 23;

  // Windup rule of the reference model, looked at after the model stepped through cycle q: the
  // run of cycles in which I is wound, the cycles in which the rule fired, PHI and I before and
  // after each firing, the units reinitialized with it, and every maxwait expiry
  class windup_watch;
    bgt_tb_env env;
    longint wound_since;
    longint fire_cycles[$];
    longint fire_starts[$];
    longint phase_before[$];
    longint phase_after[$];
    longint freq_before[$];
    int fire_units[$];
    bit fire_expiry[$];
    longint expiry_cycles[$];
    longint last_phase;
    longint last_freq;

    function new(bgt_tb_env environment);
      env = environment;
      wound_since = -1;
      last_phase = 0;
      last_freq = 0;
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
      longint freq;
      longint limit;
      cycle = env.dut_cycle;
      model = env.scoreboard.reference;
      if (cycle < 0 || model == null) return;

      // Firing in cycle q, with the run that led to it
      if (model.seq.windup_clear) begin
        fire_cycles.push_back(cycle);
        fire_starts.push_back(wound_since);
        phase_before.push_back(last_phase);
        phase_after.push_back(model.timing.phase_acc);
        freq_before.push_back(last_freq);
        fire_units.push_back(model.seq.reinit_units);
        fire_expiry.push_back(model.seq.maxwait_event);
      end
      if (model.seq.maxwait_event) expiry_cycles.push_back(cycle);

      // I held in cycle q + 1 against the margin of the limit held in q
      freq  = model.timing.freq;
      limit = longint'(model.regs.field(ADDR_TIMING_LIMIT, 0, 23));
      if ((freq < 0 ? -freq : freq) > WINDUP_MARGIN * limit) begin
        if (wound_since < 0) wound_since = cycle + 1;
      end else begin
        wound_since = -1;
      end
      last_phase = model.timing.phase_acc;
      last_freq  = freq;
    endfunction
  endclass

  // Run until the model's windup run counter holds at least the given count
  task automatic wait_windup_run(bgt_tb_env env, int count, string label);
    int waited;
    waited = 0;
    while (env.scoreboard.reference.seq.windup_run < count && waited < WINDUP_WAIT_LIMIT) begin
      env.cycles(1);
      waited++;
    end
    env.note($sformatf(
             "%s: windup run %0d in cycle %0d",
             label,
             env.scoreboard.reference.seq.windup_run,
             env.current_dut_cycle()
             ));
    env.check(env.scoreboard.reference.seq.windup_run >= count, $sformatf(
              "%s: the model's windup run did not reach %0d within %0d cycles",
              label,
              count,
              WINDUP_WAIT_LIMIT
              ));
  endtask

  // Stay with I wound for longer than the hold and check that the rule never fires
  task automatic check_no_windup(bgt_tb_env env, windup_watch watch, string label, int role,
                                 int phase, longint clamped);
    int fires;
    int unsigned value;
    fires = watch.fire_cycles.size();
    env.cycles(WINDUP_STAY_CYCLES);
    env.read_reg(REG_STATUS, value);
    env.note($sformatf(
             "%s: STATUS 0x%08h, I wound since cycle %0d, %0d firings in %0d cycles",
             label,
             value,
             watch.wound_since,
             watch.fire_cycles.size() - fires,
             WINDUP_STAY_CYCLES
             ));
    env.check(
        field(value, 0, 2) == phase && field(value, 2, 1) == role, $sformatf(
        "%s: STATUS shows phase %0d and role %0d", label, field(value, 0, 2), field(value, 2, 1)));
    env.check(watch.wound_since >= 0 && completed_cycle(env
              ) - watch.wound_since >= longint'(WINDUP_HOLD_CYCLES), $sformatf(
              "%s: I was not wound for %0d cycles", label, WINDUP_HOLD_CYCLES));
    env.check(watch.fire_cycles.size() == fires, $sformatf("%s: the windup rule fired", label));
    env.read_reg(ADDR_TIMING_FREQ, value);
    env.note($sformatf("%s: TIMING_FREQ %0d, expected the clamp %0d", label, int'(value), clamped));
    env.check(longint'(int'(value)) == clamped, $sformatf("%s: I left its clamp", label));
  endtask

  // A silent partner with a nonzero TIMING_TARGET winds the follower's frequency to its clamp in
  // the acquisition step of SILENT. The rule must restart SILENT WINDUP_HOLD cycles later, and
  // never for the leader, in TRAINING or in software mode.
  task automatic test_windup_restart(bgt_tb_env env);
    windup_watch watch;
    coef_slot_list_t slots;
    int values[$];
    int unsigned value;
    int unsigned status_before;
    int unsigned mse_before;
    longint clamped;
    longint predicted;
    longint fire;
    longint completed;
    longint expected;
    longint step;
    int reads;
    int read_errors;
    int first_step;
    watch = new(env);
    fork
      watch.run();
    join_none
    slots = sample_coefficients();
    foreach (slots[index]) values.push_back(reset_word(slots[index].unit, slots[index].tap));
    clamped = 256 * longint'(TIMING_LIMIT_RESET);
    first_step = field(SCHED_START_RESET, 0, 4);

    // Follower in SILENT under the reset schedule, no signal, D = -TARGET = 1000 from zero
    // decisions in the training set
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_ZERO;
    env.ctl_role = 1'b0;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    env.write_reg(ADDR_TIMING_TARGET, WINDUP_TARGET);
    env.note($sformatf(
             "follower in SILENT with the partner silent, TIMING_TARGET 0x%08h, FREQ_LIMIT %0d, so I clamps at %0d and is wound above %0d",
             WINDUP_TARGET,
             TIMING_LIMIT_RESET,
             clamped,
             WINDUP_MARGIN * TIMING_LIMIT_RESET
             ));
    env.ctl_phase = int'(PHASE_SILENT);

    // Step 1 acquires and winds I; the gain loop of step 0 will not step again
    wait_windup_run(env, 500, "acquisition in step 1");
    env.note($sformatf("I wound from cycle %0d in the model", watch.wound_since));
    env.write_reg(ADDR_AGC_BAND, WINDUP_AGC_BAND);
    load_samples(env, slots, 'h1F, values);
    env.note($sformatf("%0d coefficients of every unit loaded while I is wound", slots.size()));
    wait_windup_run(env, WINDUP_HOLD_CYCLES - 200, "before the restart");
    env.read_reg(REG_STATUS, status_before);
    env.read_reg(ADDR_MSE, mse_before);
    env.note($sformatf(
             "before the restart: STATUS 0x%08h (step %0d, gain code %0d), MSE[0] 0x%08h",
             status_before,
             field(
                 status_before, STATUS_STEP_SHIFT, 4
             ),
             field(
                 status_before, STATUS_GAIN_CODE_SHIFT, 6
             ),
             mse_before
             ));
    env.check(field(status_before, STATUS_STEP_SHIFT, 4) == first_step + 1,
              "the follower is not in its acquisition step before the restart");
    env.check(field(status_before, STATUS_GAIN_CODE_SHIFT, 6) != AFE_GAIN_RESET,
              "the gain loop did not move the gain code, so keeping it cannot be told");

    // TIMING_FREQ read back to back across the restart that the model predicts
    wait_windup_run(env, WINDUP_HOLD_CYCLES - 12, "reads across the restart");
    predicted = env.current_dut_cycle() + longint'(WINDUP_HOLD_CYCLES - 1) -
        longint'(env.scoreboard.reference.seq.windup_run);
    env.note($sformatf("the model fires in cycle %0d", predicted));
    reads = 0;
    read_errors = 0;
    do begin
      env.read_reg(ADDR_TIMING_FREQ, value);
      completed = completed_cycle(env);
      expected  = (completed <= predicted) ? clamped : 0;
      reads++;
      if (longint'(int'(value)) != expected) begin
        read_errors++;
        env.fail(
            $sformatf(
            "TIMING_FREQ read in cycle %0d is %0d, expected %0d", completed, int'(value), expected
            ));
      end
    end while (completed < predicted + 8);
    env.note($sformatf(
             "%0d TIMING_FREQ reads in cycles %0d to %0d, %0d wrong",
             reads,
             predicted - 12,
             completed,
             read_errors
             ));

    // The restart comes exactly WINDUP_HOLD cycles after I is first wound
    env.check(watch.fire_cycles.size() == 1, $sformatf(
              "the windup rule fired %0d times", watch.fire_cycles.size()));
    if (watch.fire_cycles.size() > 0) begin
      fire = watch.fire_cycles[0];
      env.note($sformatf(
               "windup restart at the end of cycle %0d, I wound from cycle %0d, %0d cycles before the restart acts",
               fire,
               watch.fire_starts[0],
               fire + 1 - watch.fire_starts[0]
               ));
      env.check(fire == predicted, "the rule fired in another cycle than predicted");
      env.check(fire + 1 - watch.fire_starts[0] == longint'(WINDUP_HOLD_CYCLES), $sformatf(
                "the restart acts %0d cycles after I is first wound, expected %0d",
                fire + 1 - watch.fire_starts[0],
                WINDUP_HOLD_CYCLES
                ));

      // PHI takes the ACQUIRE update of that cycle: rnde(I, 8) + rnde(D * 256, KP)
      step = round_even(watch.freq_before[0], 8) +
          round_even(WINDUP_DETECTOR * 256, field(TIMING_GAIN_RESET, 0, 5));
      env.note($sformatf(
               "PHI %0d before the restart and %0d after it, step %0d expected",
               watch.phase_before[0],
               watch.phase_after[0],
               step
               ));
      env.check((watch.phase_before[0] + step) % PHASE_MODULUS == watch.phase_after[0],
                "PHI did not take its update in the cycle of the restart");
    end

    // Schedule, averages, frequency, gain code and counters after the restart
    env.read_reg(REG_STATUS, value);
    env.note($sformatf(
             "after the restart: STATUS 0x%08h (step %0d, gain code %0d, status %0d)",
             value,
             field(
                 value, STATUS_STEP_SHIFT, 4
             ),
             field(
                 value, STATUS_GAIN_CODE_SHIFT, 6
             ),
             field(
                 value, 3, 1
             )
             ));
    env.check(field(value, STATUS_STEP_SHIFT, 4) == first_step, $sformatf(
              "STATUS.STEP %0d after the restart, expected %0d",
              field(
                  value, STATUS_STEP_SHIFT, 4
              ),
              first_step
              ));
    env.check(field(value, STATUS_GAIN_CODE_SHIFT, 6) == field(
              status_before, STATUS_GAIN_CODE_SHIFT, 6), "the gain code changed");
    env.check(field(value, 3, 1) == 0, "Loc_rcvr_status is OK after the restart");
    env.read_reg(ADDR_TIMING_FREQ, value);
    env.note($sformatf("TIMING_FREQ %0d after the restart", int'(value)));
    env.check(value == 0, "TIMING_FREQ is not 0 after the restart");
    if (watch.fire_cycles.size() > 0) begin
      env.read_reg(ADDR_TIMING_PHASE, value);
      env.note($sformatf("TIMING_PHASE %0d held in step 0", value));
      env.check(longint'(value) == watch.phase_after[0], "PHI moved or was not kept");
    end
    env.read_reg(ADDR_MSE, value);
    env.note($sformatf("MSE[0] 0x%08h after the restart, 0x%08h before", value, mse_before));
    env.check(value > mse_before, "MSE[0] did not restart");
    env.read_reg(ADDR_CNT_MAXWAIT, value);
    env.note($sformatf("CNT_MAXWAIT %0d", value));
    env.check(value == 0, "the windup restart counted in CNT_MAXWAIT");
    env.read_reg(ADDR_CNT_FREQ_CLAMP, value);
    env.note($sformatf("CNT_FREQ_CLAMP %0d", value));
    env.check(value > 0, "no frequency clamp counted before the restart");
    check_restart(env, "coefficients after the windup restart", slots,
                  (1 << ADAPT_ECHO) | (1 << ADAPT_NEXT), 1'b1, FFE_MAIN_INIT_RESET, GAIN_INIT_RESET,
                  values);

    // The same windup under software ACQUIRE, in TRAINING and for the leader, each kept over
    // IDLE by a warm restart
    env.write_reg(REG_CTRL, CTRL_WARM_RESTART);
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE | TIMING_MODE_ACQUIRE);
    env.note("software ACQUIRE in SILENT winds I again");
    check_no_windup(env, watch, "follower in SILENT, software mode", 0, int'(PHASE_SILENT),
                    clamped);
    env.ctl_phase = int'(PHASE_TRAINING);
    env.cycles(4);
    env.write_reg(REG_ADAPT_CTRL, 0);
    check_no_windup(env, watch, "follower in TRAINING", 0, int'(PHASE_TRAINING), clamped);
    env.ctl_phase = int'(PHASE_IDLE);
    env.cycles(4);
    env.ctl_role  = 1'b1;
    env.ctl_phase = int'(PHASE_SILENT);
    check_no_windup(env, watch, "leader in SILENT", 1, int'(PHASE_SILENT), clamped);
    env.note($sformatf("%0d windup restarts in the whole run", watch.fire_cycles.size()));
  endtask

  // Windup restart met by a RETRAIN or a maxwait expiry
  localparam int unsigned MEET_TARGET = 32'h005A_005A;
  localparam longint MEET_DETECTOR = -90;
  localparam int unsigned MEET_LIMIT = 14;
  localparam int unsigned MEET_STEP_CTRL = 32'h0000_2200;
  localparam int unsigned MEET_AVERAGE = AVERAGE_RESET & ~32'h00F0_0000;
  localparam int unsigned MEET_AGC_CTRL = 32'h0000_0004;
  localparam int unsigned MEET_ADAPT_AGC = 32'h0000_0020;
  localparam int MEET_GAIN_TOP = 63;
  localparam int MEET_FREQ_READS = 6;

  // I held in cycle W + offset, with ACQUIRE from W + 1. The restart clears both detector
  // registers, so the updates at the end of W + 1 and W + 2 use D = 0.
  function automatic longint meet_freq(longint offset, longint clamped, longint integral_step);
    longint value;
    if (offset <= 0) return clamped;
    if (offset <= 3) return 0;
    value = (offset - 3) * integral_step;
    if ((value < 0 ? -value : value) > (clamped < 0 ? -clamped : clamped)) return clamped;
    return value;
  endfunction

  function automatic longint phase_wrap(longint value);
    return ((value % PHASE_MODULUS) + PHASE_MODULUS) % PHASE_MODULUS;
  endfunction

  // The follower winds I to its clamp in SILENT under a schedule in which every step acquires
  // and no unit adapts. A RETRAIN or a maxwait expiry then acts in the cycle W of the windup
  // restart, and both must take effect.
  task automatic test_windup_meet(bgt_tb_env env, bit retrain);
    windup_watch watch;
    coef_slot_list_t slots;
    int values[$];
    int unsigned value;
    int unsigned status_before;
    int unsigned mse_before;
    int unsigned phase_early;
    int unsigned freq_early;
    longint clamped;
    longint integral_step;
    longint phase_step;
    longint meet;
    longint fire;
    longint completed;
    longint expected;
    int maxwait_held;
    int maxwait;
    int first_step;
    int gain_code;
    int reinitialized;
    int read_errors;
    string event_name;
    watch = new(env);
    fork
      watch.run();
    join_none
    slots = sample_coefficients();
    foreach (slots[index]) values.push_back(reset_word(slots[index].unit, slots[index].tap));
    clamped = -256 * longint'(MEET_LIMIT);
    integral_step = round_even(MEET_DETECTOR * 256, field(TIMING_GAIN_RESET, 5, 5));
    phase_step = round_even(clamped, 8) +
        round_even(MEET_DETECTOR * 256, field(TIMING_GAIN_RESET, 0, 5));
    first_step = field(SCHED_START_RESET, 0, 4);
    event_name = retrain ? "RETRAIN" : "maxwait expiry";
    reinitialized = (1 << ADAPT_FFE) | (1 << ADAPT_DFE) | (1 << ADAPT_GAIN);
    if (retrain) reinitialized |= (1 << ADAPT_ECHO) | (1 << ADAPT_NEXT);

    // Reset into IDLE as the follower with the partner silent
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_ZERO;
    env.ctl_role = 1'b0;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);

    // Raise the gain code to its top in IDLE
    // The schedule below keeps the gain loop off, so only a code away from AFE.GAIN can show
    // that the restart keeps it.
    env.write_reg(ADDR_AGC_CTRL, MEET_AGC_CTRL);
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE | MEET_ADAPT_AGC);
    gain_code = 0;
    for (int attempt = 0; attempt < 40 && gain_code != MEET_GAIN_TOP; attempt++) begin
      env.cycles(64);
      env.read_reg(REG_STATUS, value);
      gain_code = field(value, STATUS_GAIN_CODE_SHIFT, 6);
    end
    env.cycles(64);
    env.write_reg(REG_ADAPT_CTRL, 0);
    env.note($sformatf("gain code %0d after the gain loop in IDLE, AFE.GAIN %0d", gain_code,
                       AFE_GAIN_RESET));
    env.check(gain_code == MEET_GAIN_TOP, "the gain code did not reach its top in IDLE");

    // Program the windup stimulus
    env.write_reg(REG_FREEZE, 0);
    env.write_reg(ADDR_TIMING_LIMIT, MEET_LIMIT);
    env.write_reg(ADDR_TIMING_TARGET, MEET_TARGET);
    env.write_reg(ADDR_AVERAGE, MEET_AVERAGE);
    for (int step = 0; step < SCHED_STEPS; step++)
      env.write_reg(ADDR_STEP_CTRL + 8 * step, MEET_STEP_CTRL);
    env.note($sformatf(
             "follower in SILENT, FREQ_LIMIT %0d, TIMING_TARGET 0x%08h, TIMING_PAIRS 0, every STEP_CTRL 0x%08h, so I clamps at %0d",
             MEET_LIMIT,
             MEET_TARGET,
             MEET_STEP_CTRL,
             clamped
             ));
    env.ctl_phase = int'(PHASE_SILENT);

    // Load every unit while I is wound
    wait_windup_run(env, 500, "acquisition in SILENT");
    env.note($sformatf("I wound from cycle %0d in the model", watch.wound_since));
    load_samples(env, slots, 'h1F, values);
    env.note($sformatf("%0d coefficients of every unit and pair loaded", slots.size()));
    wait_windup_run(env, WINDUP_HOLD_CYCLES - 200, "before the restart");
    env.read_reg(REG_STATUS, status_before);
    env.read_reg(ADDR_MSE, mse_before);
    env.note($sformatf("before the restart: STATUS 0x%08h, MSE[0] 0x%08h", status_before,
                       mse_before));
    env.check(field(status_before, STATUS_STEP_SHIFT, 4) == first_step, $sformatf(
              "STATUS.STEP %0d before the restart, expected %0d",
              field(status_before, STATUS_STEP_SHIFT, 4),
              first_step
              ));
    env.check(field(status_before, STATUS_GAIN_CODE_SHIFT, 6) == MEET_GAIN_TOP,
              "the gain code moved in SILENT");

    // Predict W from the model's windup run
    wait_windup_run(env, WINDUP_HOLD_CYCLES - 40, "approach to the restart");
    meet = env.current_dut_cycle() + longint'(WINDUP_HOLD_CYCLES) - 1 -
        longint'(env.scoreboard.reference.seq.windup_run);
    env.note($sformatf("the model's windup restart is due in cycle W = %0d", meet));
    env.cycles(int'(meet - 6 - env.current_dut_cycle()));

    // Read I and PHI held in W - 5 and W - 3
    env.read_reg(ADDR_TIMING_FREQ, freq_early);
    env.check(completed_cycle(env) == meet - 5, $sformatf(
              "TIMING_FREQ read completed in cycle %0d, expected W - 5", completed_cycle(env)));
    env.check(longint'(int'(freq_early)) == clamped, $sformatf(
              "TIMING_FREQ %0d in W - 5, expected the clamp %0d", int'(freq_early), clamped));
    env.read_reg(ADDR_TIMING_PHASE, phase_early);
    env.check(completed_cycle(env) == meet - 3, $sformatf(
              "TIMING_PHASE read completed in cycle %0d, expected W - 3", completed_cycle(env)));

    // Complete the write in W - 1, so that it acts in W
    if (retrain) begin
      env.write_reg(ADDR_RETRAIN, 1);
    end else begin
      // Lower MAXWAIT to the timer's count in W. The timer starts on the entry to SILENT and I is
      // first wound a few cycles later, so no MAXWAIT set beforehand expires exactly in W.
      maxwait_held = env.scoreboard.reference.seq.maxwait_count + 2;
      maxwait = maxwait_held / 256;
      env.note($sformatf("the model's maxwait timer holds %0d in W, so MAXWAIT %0d expires there",
                         maxwait_held, maxwait));
      env.check(maxwait > 0 && maxwait < field(TIMERS_RESET, 16, 16),
                "no MAXWAIT can expire in W and not before");
      env.write_reg(ADDR_TIMERS, (maxwait << 16) | field(TIMERS_RESET, 0, 16));
    end
    env.note($sformatf("%s write completed in cycle %0d", event_name, completed_cycle(env)));
    env.check(completed_cycle(env) == meet - 1, "the write did not complete in W - 1");

    // Read PHI and I after W
    // PHI held in W + 1 has taken the four updates at the end of W - 3 to W, each with I at its
    // clamp, so the restart kept it.
    env.read_reg(ADDR_TIMING_PHASE, value);
    completed = completed_cycle(env);
    expected  = phase_wrap(longint'(phase_early) + 4 * phase_step);
    env.note($sformatf("TIMING_PHASE %0d in W - 3 and %0d in W + %0d, expected %0d", phase_early,
                       value, completed - meet, expected));
    env.check(completed == meet + 1, "TIMING_PHASE read did not complete in W + 1");
    env.check(longint'(value) == expected, "PHI was not kept through the restart");
    read_errors = 0;
    for (int index = 0; index < MEET_FREQ_READS; index++) begin
      env.read_reg(ADDR_TIMING_FREQ, value);
      completed = completed_cycle(env);
      expected  = meet_freq(completed - meet, clamped, integral_step);
      if (longint'(int'(value)) != expected) begin
        read_errors++;
        env.fail($sformatf("TIMING_FREQ in W + %0d is %0d, expected %0d", completed - meet,
                           int'(value), expected));
      end
    end
    env.note($sformatf("%0d TIMING_FREQ reads up to W + %0d, %0d wrong", MEET_FREQ_READS,
                       completed - meet, read_errors));

    // Check the restart and its partner event in the model
    env.check(watch.fire_cycles.size() == 1, $sformatf(
              "the windup rule fired %0d times", watch.fire_cycles.size()));
    if (watch.fire_cycles.size() > 0) begin
      fire = watch.fire_cycles[0];
      env.note($sformatf(
               "model: windup restart in cycle %0d after %0d wound cycles, units 0x%02h reinitialized, maxwait expiry %0d",
               fire,
               fire + 1 - watch.fire_starts[0],
               watch.fire_units[0],
               watch.fire_expiry[0]
               ));
      env.check(fire == meet, "the rule fired in another cycle than predicted");
      env.check(fire + 1 - watch.fire_starts[0] == longint'(WINDUP_HOLD_CYCLES),
                "the restart did not act WINDUP_HOLD cycles after I was first wound");
      env.check(watch.fire_units[0] == reinitialized, $sformatf(
                "the model reinitialized units 0x%02h in W, expected 0x%02h", watch.fire_units[0],
                reinitialized));
      env.check(watch.fire_expiry[0] == !retrain, "maxwait expiry in W differs from the stimulus");
      env.check(phase_wrap(watch.phase_before[0] + phase_step) == watch.phase_after[0],
                "PHI did not take its update in W");
    end
    env.check(watch.expiry_cycles.size() == (retrain ? 0 : 1), $sformatf(
              "%0d maxwait expiries in the model", watch.expiry_cycles.size()));

    // Check status and counters after W
    env.read_reg(REG_STATUS, value);
    env.note($sformatf("after the restart: STATUS 0x%08h", value));
    env.check(field(value, STATUS_STEP_SHIFT, 4) == first_step, $sformatf(
              "STATUS.STEP %0d after the restart, expected %0d",
              field(value, STATUS_STEP_SHIFT, 4),
              first_step
              ));
    env.check(field(value, STATUS_GAIN_CODE_SHIFT, 6) == MEET_GAIN_TOP, "the gain code changed");
    env.check((value & STATUS_OK_MASK) == 0, "Loc_rcvr_status is OK after the restart");
    env.read_reg(ADDR_MSE, value);
    env.note($sformatf("MSE[0] 0x%08h after the restart, 0x%08h before", value, mse_before));
    env.check(value > mse_before, "MSE[0] did not restart");
    env.read_reg(ADDR_CNT_MAXWAIT, value);
    env.note($sformatf("CNT_MAXWAIT %0d", value));
    env.check(value == (retrain ? 0 : 1), "CNT_MAXWAIT does not match the stimulus");
    env.read_reg(REG_STICKY, value);
    env.check(((value & STICKY_MAXWAIT) != 0) == !retrain,
              "STICKY.MAXWAIT does not match the stimulus");
    env.read_reg(ADDR_CNT_RETRAIN, value);
    env.check(value == 0, "a retrain was counted outside DATA");
    env.read_reg(ADDR_CNT_FREQ_CLAMP, value);
    env.note($sformatf("CNT_FREQ_CLAMP %0d", value));
    env.check(value > 0, "no frequency clamp counted before the restart");

    // Read back every loaded coefficient
    check_restart(env, $sformatf("coefficients after the windup restart with a %s", event_name),
                  slots, 'h1F & ~reinitialized, 1'b1, FFE_MAIN_INIT_RESET, GAIN_INIT_RESET,
                  values);
    env.check(watch.fire_cycles.size() == 1, "the windup rule fired again during the reads");
  endtask

  // 64-symbol rail burst on one pair in DATA: no status drop, no update in the hold-off
  task automatic test_overload_burst(bgt_tb_env env);
    adc_override adc;
    status_watch watch;
    int unsigned value;
    int first[NUM_PAIRS];
    int second[NUM_PAIRS];
    longint capture[2];
    longint burst_first;
    longint burst_last;
    int pair;
    adc = new(env);
    watch = new(env);
    fork
      adc.run();
      watch.run();
    join_none
    bring_up_levels(env, adc, 1'b1);
    env.cycles(300);
    watch.armed = 1'b1;
    pair = env.rng.range(0, NUM_PAIRS - 1);

    // Burst of 32 cycles, two symbols each
    adc.burst_left[pair] = 32;
    burst_first = env.current_dut_cycle() + 1;
    burst_last = burst_first + 31;
    env.note($sformatf("rail burst on pair %0d in cycles %0d to %0d, hold-off to cycle %0d", pair,
                       burst_first, burst_last, burst_last + HOLDOFF_END));

    // DFE tap 1 of every pair captured early and late in the hold-off
    for (int read = 0; read < 2; read++) begin
      while (env.current_dut_cycle() < burst_first + ((read == 0) ? 5 : 36)) env.cycles(1);
      env.write_reg(REG_COEF_ADDR, coef_address(3, pair, 0, 0));
      env.write_reg(REG_COEF_CMD, 1);
      capture[read] = completed_cycle(env) + 1;
      env.read_reg(REG_COEF_RDATA, value);
      if (read == 0) first[pair] = int'(value);
      else second[pair] = int'(value);
      if (read == 0) begin
        env.read_reg(REG_STATUS, value);
        env.check(field(value, STATUS_HOLDOFF_SHIFT + pair, 1) == 1, $sformatf(
                  "STATUS 0x%08h: HOLDOFF of pair %0d not set during the burst", value, pair));
      end
    end
    env.note($sformatf("pair %0d DFE tap 1 captured in cycles %0d and %0d: %0d and %0d", pair,
                       capture[0], capture[1], first[pair], second[pair]));
    env.check(capture[0] >= burst_first + HOLDOFF_START &&
              capture[1] <= burst_last + HOLDOFF_END, "a capture fell outside the hold-off");
    env.check(first[pair] == second[pair], "a coefficient of the pair changed in the hold-off");

    // The same tap of another pair keeps adapting over the same span
    env.read_coef(3, (pair + 1) % NUM_PAIRS, 0, 0, first[0]);
    env.cycles(30);
    env.read_coef(3, (pair + 1) % NUM_PAIRS, 0, 0, second[0]);
    env.check(first[0] != second[0], "DFE tap 1 of the next pair did not adapt");

    env.cycles(200);
    watch.armed = 1'b0;
    env.note($sformatf("status low in %0d cycles around the burst", watch.low_cycles));
    env.check(watch.low_cycles == 0, "Loc_rcvr_status dropped on a 64-symbol burst");
    for (int other = 0; other < NUM_PAIRS; other++)
      env.expect_reg(ADDR_CNT_OVERLOAD + 4 * other, (other == pair) ? 1 : 0);
    env.expect_reg(ADDR_CNT_RETRAIN, 0);
  endtask

  // Rail burst on one pair while the follower's timing loop acquires, then while it is held
  task automatic test_overload_coast(bgt_tb_env env);
    adc_override adc;
    int unsigned phase_before;
    int unsigned phase_after;
    int unsigned frequency;
    int pair;
    adc = new(env);
    fork
      adc.run();
    join_none
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.ctl_role = 1'b0;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    software_control(env, TIMING_MODE_ACQUIRE);
    unity_gain(env);
    adc.set_all(OVERRIDE_LEVELS);
    env.ctl_phase = int'(PHASE_DATA);

    // Drive the detector off zero so that acquiring and coasting differ
    env.write_reg(ADDR_TIMING_TARGET, 32'h0000_8000);
    env.cycles(400);
    pair = env.rng.range(0, NUM_PAIRS - 1);

    for (int stage = 0; stage < 2; stage++) begin
      if (stage == 1) begin
        software_control(env);
        env.read_reg(ADDR_TIMING_FREQ, frequency);
        env.note($sformatf("timing loop held with frequency 0x%08h", frequency));
        env.check(frequency != 0, "frequency is zero, so a coasting loop would not move the phase");
      end
      env.read_reg(ADDR_TIMING_PHASE, phase_before);

      // Burst of 32 cycles, then wait out the hold-off
      adc.burst_left[pair] = 32;
      env.note($sformatf("rail burst on pair %0d with the loop %s", pair,
                         (stage == 0) ? "acquiring" : "held"));
      env.cycles(32 + HOLDOFF_END + 8);
      env.read_reg(ADDR_TIMING_PHASE, phase_after);
      env.read_reg(ADDR_TIMING_FREQ, frequency);
      env.note($sformatf("TIMING_PHASE 0x%06h before and 0x%06h after, TIMING_FREQ 0x%08h",
                         phase_before, phase_after, frequency));
      if (stage == 1) env.check(phase_after == phase_before, "the held loop moved its phase");
    end
    env.expect_reg(ADDR_CNT_OVERLOAD + 4 * pair, 2);
  endtask

  // Partner silent in DATA at 0 m, with the schedule and the reset averages and holds
  task automatic test_partner_silent(bgt_tb_env env);
    int waited;
    int unsigned value;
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
    wait_status(env, 1'b1, 40000, "partner sending PAM5", waited);
    env.expect_reg(ADDR_CNT_RETRAIN, 0);
    env.partner.mode = PARTNER_SILENT;
    wait_status(env, 1'b0, 10000, "partner silent", waited);
    env.cycles(4);
    env.expect_reg(ADDR_CNT_RETRAIN, 1);
    env.read_reg(ADDR_STICKY, value);
    env.check((value & STICKY_RETRAIN) != 0, "STICKY.RETRAIN not set");
  endtask

  // Round to nearest, ties to even, as the specification defines rnde
  function automatic longint round_even(longint value, int shift);
    longint odd;
    if (shift == 0) return value;
    odd = (value >>> shift) & 1;
    return (value + (longint'(1) << (shift - 1)) - 1 + odd) >>> shift;
  endfunction

  // Port streams of the drift test and the updates they imply, computed from the Update step
  // of the specification for the symbols whose updates fall in the adaptation window
  class drift_monitor;
    bgt_tb_env env;
    int unit;
    int shift;
    longint first_cycle;
    longint last_cycle;
    int tx[NUM_PAIRS][HISTORY];
    int adc[NUM_PAIRS][HISTORY];
    int decision[NUM_PAIRS][HISTORY];
    longint change[NUM_PAIRS][NEXT_FILTERS][EC_TAPS];
    real squares[NUM_PAIRS][NEXT_FILTERS][EC_TAPS];
    longint updates;
    longint moving;
    longint ties;

    function new(bgt_tb_env environment, int unit_index, int step_shift);
      env = environment;
      unit = unit_index;
      shift = step_shift;
      first_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
      last_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
      foreach (change[pair, filter, tap]) begin
        change[pair][filter][tap]  = 0;
        squares[pair][filter][tap] = 0.0;
      end
      foreach (tx[pair, index]) begin
        tx[pair][index] = 0;
        adc[pair][index] = 0;
        decision[pair][index] = 0;
      end
      updates = 0;
      moving = 0;
      ties = 0;
    endfunction

    function int stream(ref int values[NUM_PAIRS][HISTORY], input int pair, input longint symbol);
      if (symbol < 0) return 0;
      return values[pair][int'(symbol&HISTORY_MASK)];
    endfunction

    task run();
      forever begin
        @(negedge env.vif.clk);
        observe();
      end
    endtask

    function void add(int pair, int filter, int tap, longint product, int sign);
      longint delta;
      delta = round_even(product, shift);
      change[pair][filter][tap] += sign * delta;
      squares[pair][filter][tap] += real'(delta) * real'(delta);
      updates++;
      if (delta != 0) moving++;
      if (shift > 0 && (product & ((longint'(1) << shift) - 1)) == (longint'(1) << (shift - 1)))
        ties++;
    endfunction

    function void observe();
      longint cycle;
      longint symbol;
      int error;
      int soft_value;
      cycle = env.current_dut_cycle();
      if (cycle < 0) return;
      for (int lane = 0; lane < LANES; lane++) begin
        symbol = 2 * cycle + lane;
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          tx[pair][int'(symbol&HISTORY_MASK)] =
              sign_extend(longint'(env.vif.pcs_dsp_tx_code[pair][lane]), CODE_W);
          adc[pair][int'(symbol&HISTORY_MASK)] =
              sign_extend(longint'(env.vif.adc_dsp_sample[pair][lane]), ADC_W);
        end
      end
      if (cycle < RX_LATENCY) return;

      // Symbols on the RX port now made their updates in the previous cycle
      for (int lane = 0; lane < LANES; lane++) begin
        symbol = 2 * (cycle - RX_LATENCY) + lane;
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          soft_value = sign_extend(longint'(env.vif.dsp_dec_soft[pair][lane]), SOFT_W);
          decision[pair][int'(symbol&HISTORY_MASK)] =
              sign_extend(longint'(env.vif.dsp_dec_symbol[pair][lane]), CODE_W);
          error = soft_value - SOFT_LEVEL * stream(decision, pair, symbol);
          if (cycle - 1 >= first_cycle && cycle - 1 <= last_cycle) update(pair, symbol, error);
        end
      end
    endfunction

    function void update(int pair, longint symbol, int error);
      longint cancel_error;
      cancel_error = longint'(error) <<< 10;
      case (unit)
        0: begin
          for (int tap = int'(symbol % 4); tap < EC_TAPS; tap += 4)
            add(pair, 0, tap, cancel_error * stream(tx, pair, symbol - CANCEL_WINDOW_START - tap), 1);
        end
        1: begin
          for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
            for (int tap = int'(symbol % 4); tap < NEXT_TAPS; tap += 4)
              add(pair, filter, tap, cancel_error * stream(
                  tx, (pair + 1 + filter) % NUM_PAIRS, symbol - CANCEL_WINDOW_START - tap), 1);
          end
        end
        2: begin
          for (int tap = 0; tap < FFE_TAPS; tap++) begin
            if (tap != FFE_CURSOR)
              add(pair, 0, tap, longint'(error) * stream(adc, pair, symbol + FFE_CURSOR - tap), -1);
          end
        end
        3: begin
          for (int tap = 1; tap <= DFE_TAPS; tap++)
            add(pair, 0, tap - 1, cancel_error * stream(decision, pair, symbol - tap), 1);
        end
        default: add(pair, 0, 0, cancel_error * stream(decision, pair, symbol), -1);
      endcase
    endfunction
  endclass

  // Step shifts at which the rms update of the LEVELS stimulus is about one stored LSB or more
  function automatic int finest_step(int unit);
    case (unit)
      0, 1: return 16;
      2: return 14;
      default: return 15;
    endcase
  endfunction

  // Zero-mean error independent of every regressor, one unit adapting at its finest step, the
  // change of every coefficient checked against the drift bound of the specification
  task automatic test_drift(bgt_tb_env env, int unit);
    adc_override adc;
    drift_monitor monitor;
    coef_slot_list_t slots;
    int start_value[$];
    int end_value[$];
    real bound;
    real ratio;
    real worst;
    real rms;
    longint expected;
    int seen;
    int over;
    int inexact;
    int shift;
    int steps[5];
    coef_slot_t slot;
    shift = finest_step(unit);
    adc = new(env);
    monitor = new(env, unit, shift);
    fork
      adc.run();
      monitor.run();
    join_none
    env.adc_mode = ADC_ZERO;
    env.tx_mode = TX_PAM5;
    env.partner.mode = PARTNER_SILENT;
    env.ctl_role = 1'b0;
    env.ctl_phase = int'(PHASE_DATA);
    env.reset_dut(6);
    software_control(env);
    unity_gain(env);
    adc.noise = 127;
    adc.set_all(OVERRIDE_LEVELS);
    env.note($sformatf(
             "%s drift: levels -1, 0, +1 with uniform noise of +-%0d LSB on the ADC, step shift %0d",
             unit_name(
                 unit
             ),
             adc.noise,
             shift
             ));

    // Every coefficient of the unit at its reset value, the gain trim at 1.0
    slots = select_coefficients(1 << unit, 'hF);
    if (unit == 2) slots = slots.find(item) with (item.tap != FFE_CURSOR);
    read_coefficients(env, slots, start_value);
    foreach (slots[index]) begin
      env.check(start_value[index] == ((unit == 4) ? GAIN_UNITY_STORED : reset_word(
                slots[index].unit, slots[index].tap)), $sformatf(
                "%s pair %0d tap %0d starts at %0d", unit_name(unit), slots[index].pair,
                slots[index].tap, start_value[index]));
    end

    // Adapt the unit alone; every other shift at 31 and outside the mask
    foreach (steps[index]) steps[index] = 31;
    steps[unit] = shift;
    env.write_reg(REG_ADAPT_STEP, adapt_step_word(steps[0], steps[1], steps[2], steps[3], steps[4]
                  ));
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE | (1 << unit));
    monitor.first_cycle = completed_cycle(env) + 1;
    env.cycles(env.scaled(8000, 400000));
    env.write_reg(REG_ADAPT_CTRL, ADAPT_SOFTWARE);
    monitor.last_cycle = completed_cycle(env);
    env.cycles(4);
    read_coefficients(env, slots, end_value);

    // Bound 5 * sqrt(sum of squared updates) + 1 on every coefficient
    worst = 0.0;
    over = 0;
    inexact = 0;
    foreach (slots[index]) begin
      slot = slots[index];
      seen = end_value[index] - start_value[index];
      expected = monitor.change[slot.pair][slot.filter][slot.tap];
      bound = 5.0 * $sqrt(monitor.squares[slot.pair][slot.filter][slot.tap]) + 1.0;
      ratio = real'((seen < 0) ? -seen : seen) / bound;
      if (ratio > worst) worst = ratio;
      if (ratio > 1.0) begin
        over++;
        if (over <= 8)
          env.fail($sformatf(
                   "%s pair %0d filter %0d tap %0d drifted by %0d, bound %0.1f",
                   unit_name(
                       unit
                   ),
                   slot.pair,
                   slot.filter,
                   slot.tap,
                   seen,
                   bound
                   ));
      end
      if (seen != expected) begin
        inexact++;
        if (inexact <= 8)
          env.fail($sformatf(
                   "%s pair %0d filter %0d tap %0d changed by %0d, the updates at the ports sum to %0d",
                   unit_name(
                       unit
                   ),
                   slot.pair,
                   slot.filter,
                   slot.tap,
                   seen,
                   expected
                   ));
      end
    end
    rms = 0.0;
    foreach (slots[index])
      rms += monitor.squares[slots[index].pair][slots[index].filter][slots[index].tap];
    rms = $sqrt(rms / real'(monitor.updates > 0 ? monitor.updates : 1));
    env.note($sformatf(
             "%0d updates in cycles %0d to %0d: %0.1f %% nonzero, %0.2f %% ties, rms %0.2f stored LSB",
             monitor.updates,
             monitor.first_cycle,
             monitor.last_cycle,
             100.0 * real'(monitor.moving) / real'(monitor.updates > 0 ? monitor.updates : 1),
             100.0 * real'(monitor.ties) / real'(monitor.updates > 0 ? monitor.updates : 1),
             rms
             ));
    env.note($sformatf(
             "%0d coefficients: largest drift %0.3f of the bound, %0d over it, %0d differ from the summed updates",
             slots.size(),
             worst,
             over,
             inexact
             ));
    env.check(monitor.updates > 0 && monitor.moving > 0, "no update moved a coefficient");
  endtask
