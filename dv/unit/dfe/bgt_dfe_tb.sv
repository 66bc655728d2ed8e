// DFE and slicer unit testbench

module bgt_dfe_tb;

  import bgt_pkg::*;
  import bgt_model_pkg::*;

  localparam int PRINT_LIMIT = 10;
  localparam int COEF_GAP = 3;
  localparam int FFE_MAX = (1 << (FFE_OUT_W - 1)) - 1;
  localparam int ECHO_MAX = (1 << (EC_EST_W - 1)) - 1;
  localparam int NEXT_MAX = (1 << (NEXT_EST_W - 1)) - 1;
  localparam int TAP_MAX = int'(DFE_COEF_MAX);

  // NEXT input cancels the echo input down to a residual of this width
  localparam int RESIDUAL_BITS = 9;

  // Level styles
  localparam int LEVEL_RANDOM = 0;
  localparam int LEVEL_FIXED = 1;
  localparam int LEVEL_FULL = 2;
  localparam int LEVEL_RAIL = 3;
  localparam int LEVEL_THRESHOLD = 4;

  // Symbol set styles
  localparam int SET_PAM5 = 0;
  localparam int SET_TRAINING = 1;
  localparam int SET_RANDOM = 2;
  localparam int SET_RUNS = 3;

  // Adaptation styles
  localparam int LMS_OFF = 0;
  localparam int LMS_ON = 1;
  localparam int LMS_TOGGLE = 2;
  localparam int LMS_RANDOM = 3;

  // Largest distance of a converged used tap from the channel, in used LSBs
  localparam int CONVERGE_LIMIT = 32;

  typedef struct {
    int level_style;
    int fixed_level;
    int rail_sign;
    int noise;
    int cancel_bits;
    int set_style;
    int run_length;
    bit isi;
    bit fixed_channel;
  } stimulus_t;

  // DUT
  logic                             clk;
  logic                             rst_n = 0;
  ffe_out_t       [      LANES-1:0] ffe_dfe_out = '0;
  ec_estimate_t   [      LANES-1:0] ec_dfe_estimate = '0;
  next_estimate_t [      LANES-1:0] nx_dfe_estimate = '0;
  logic                             reg_dfe_training = 0;
  coef_req_t                        reg_dfe_coef_req = '0;
  logic           [COEF_DATA_W-1:0] dfe_reg_coef_rdata;
  soft_symbol_t   [      LANES-1:0] dfe_dsk_soft;
  pam_code_t      [      LANES-1:0] dfe_dsk_decision;
  slicer_error_t  [      LANES-1:0] dfe_lms_error;
  soft_symbol_t   [      LANES-1:0] dfe_lms_residual;
  dfe_tap_t                         dfe_tr_first_tap;
  logic           [      LANES-1:0] dfe_reg_sat;
  logic                             reg_dfe_adapt_enable = 0;
  step_t                            reg_dfe_adapt_step = '0;
  logic           [      LANES-1:0] dfe_reg_clamp;

  bgt_dfe_slicer #(
      .TAPS(DFE_TAPS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ffe_dfe_out         (ffe_dfe_out),
      .ec_dfe_estimate     (ec_dfe_estimate),
      .nx_dfe_estimate     (nx_dfe_estimate),
      .reg_dfe_training    (reg_dfe_training),
      .reg_dfe_coef_req    (reg_dfe_coef_req),
      .dfe_reg_coef_rdata  (dfe_reg_coef_rdata),
      .dfe_dsk_soft        (dfe_dsk_soft),
      .dfe_dsk_decision    (dfe_dsk_decision),
      .dfe_lms_error       (dfe_lms_error),
      .dfe_lms_residual    (dfe_lms_residual),
      .dfe_tr_first_tap    (dfe_tr_first_tap),
      .dfe_reg_sat         (dfe_reg_sat),
      .reg_dfe_adapt_enable(reg_dfe_adapt_enable),
      .reg_dfe_adapt_step  (reg_dfe_adapt_step),
      .dfe_reg_clamp       (dfe_reg_clamp),
      .seq_dfe_reinit      (1'b0)
  );

  initial begin
    clk = 0;
    forever #8 clk = ~clk;
  end

  // Reference state
  bgt_dfe_ref reference = new();
  int         stored            [         DFE_TAPS];
  int         cycle;
  int         last_request;
  coef_req_t  requests          [                $];
  stimulus_t  stimulus;
  int         lms_style;
  int         lms_step;
  int         channel           [       DFE_TAPS+1];

  // Inputs of the current cycle
  int         ffe_in            [                2];
  longint     echo_in           [                2];
  longint     next_in           [                2];
  bit         training_in;
  coef_req_t  request_in;
  bit         adapt_enable_in;
  int         adapt_step_in;

  // Outputs expected in the current cycle
  int         expected_soft     [                2];
  int         expected_decision [                2];
  int         expected_error    [                2];
  int         expected_residual [                2];
  bit         expected_sat      [                2];
  bit         expected_clamp    [                2];
  int         expected_rdata;

  // Inputs of recent symbols, for error reports
  int         ffe_history       [bgt_dfe_ref::RING];
  longint     echo_history      [bgt_dfe_ref::RING];
  longint     next_history      [bgt_dfe_ref::RING];
  bit         training_history  [bgt_dfe_ref::RING];
  int         tap_history       [       DFE_TAPS+1];
  bit         enable_history    [bgt_dfe_ref::RING];
  int         step_history      [bgt_dfe_ref::RING];

  // Sent levels, for interference that the loaded taps cancel
  int         sent_level        [bgt_dfe_ref::RING];

  // Coverage of the current test
  int         level_count       [                2] [5];
  int         rail_count        [                2];
  int         tie_count;
  int         load_count;
  int         read_count;
  int         update_count;
  int         clamp_count       [                2];
  int         limit_count       [                2];
  int         meet_count;
  int         toggle_count;
  bit         last_enable;
  int         steps_seen;

  // Results
  string      test_name;
  int         test_errors;
  int         test_checks;
  int         tests_passed = 0;
  int         tests_failed = 0;

  // Random helpers
  function automatic int random_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic longint random_signed(int bits);
    if (bits <= 0) return 0;
    return longint'(int'($urandom)) >>> (32 - bits);
  endfunction

  function automatic int random_tap(int magnitude);
    return random_range(-magnitude, magnitude);
  endfunction

  // Reference of one unit cycle
  function automatic void used_taps(output int taps[DFE_TAPS+1]);
    taps[0] = 0;
    for (int k = 1; k <= DFE_TAPS; k++) taps[k] = int'(rnd(longint'(stored[k-1]), DFE_DROP));
  endfunction

  function automatic void clear_expected();
    for (int lane = 0; lane < LANES; lane++) begin
      expected_soft[lane] = 0;
      expected_decision[lane] = 0;
      expected_error[lane] = 0;
      expected_residual[lane] = 0;
      expected_sat[lane] = 0;
      expected_clamp[lane] = 0;
    end
    expected_rdata = 0;
  endfunction

  function automatic void reset_reference();
    reference.reset();
    foreach (stored[tap]) stored[tap] = 0;
    requests.delete();
    clear_expected();
    cycle = 0;
    last_request = -COEF_GAP;
  endfunction

  function automatic void count_symbol(int lane);
    int value = expected_soft[lane];
    level_count[training_in][expected_decision[lane]+2]++;
    if (expected_sat[lane]) rail_count[value>0]++;
    if (!training_in && (value == 128 || value == 384 || value == -128 || value == -384))
      tie_count++;
    if (training_in && (value == 256 || value == -256)) tie_count++;
  endfunction

  function automatic void clear_coverage();
    foreach (level_count[symbol_set, level]) level_count[symbol_set][level] = 0;
    rail_count[0] = 0;
    rail_count[1] = 0;
    tie_count = 0;
    load_count = 0;
    read_count = 0;
    update_count = 0;
    clamp_count[0] = 0;
    clamp_count[1] = 0;
    limit_count[0] = 0;
    limit_count[1] = 0;
    meet_count = 0;
    toggle_count = 0;
    last_enable = 0;
    steps_seen = 0;
  endfunction

  // A test fails when it did not reach what it was written for
  function automatic void require(bit condition, string what);
    test_checks++;
    if (condition) return;
    test_errors++;
    $display("  ERROR %s: coverage not reached: %s", test_name, what);
  endfunction

  function automatic bit all_levels(int symbol_set);
    for (int level = 0; level < 5; level++) begin
      if ((symbol_set == 0 || level % 2 == 0) && level_count[symbol_set][level] == 0) return 0;
    end
    return 1;
  endfunction

  // Serial LMS update of the pair whose errors are in registers, even symbol first
  function automatic void adapt_pair(int n);
    for (int lane = 0; lane < LANES; lane++) begin
      int symbol = 2 * n + lane;
      expected_clamp[lane] = 0;
      enable_history[reference.slot(symbol)] = adapt_enable_in;
      step_history[reference.slot(symbol)] = adapt_step_in;
      if (!adapt_enable_in || symbol < 0) continue;
      for (int k = 1; k <= DFE_TAPS; k++) begin
        bit hit;
        longint delta = lms_delta(
            ADAPT_DFE, reference.error_at(symbol), reference.decision_at(symbol - k), adapt_step_in
        );
        stored[k-1] = coef_update(COEF_UNIT_DFE, stored[k-1], delta, hit);
        if (hit) limit_count[stored[k-1]>0]++;
        expected_clamp[lane] |= hit;
      end
      update_count++;
      clamp_count[lane] += int'(expected_clamp[lane]);
    end
    if (adapt_enable_in) steps_seen[adapt_step_in] = 1;
    if (adapt_enable_in != last_enable) toggle_count++;
    last_enable = adapt_enable_in;
  endfunction

  function automatic void model_cycle();
    int     taps[DFE_TAPS+1];
    longint ffe [         2];

    // Taps held in this cycle serve both stages
    used_taps(taps);
    for (int lane = 0; lane < LANES; lane++) begin
      int index = reference.slot(2 * cycle + lane);
      ffe[lane] = longint'(ffe_in[lane]);
      ffe_history[index] = ffe_in[lane];
      echo_history[index] = echo_in[lane];
      next_history[index] = next_in[lane];
    end
    if (cycle >= 1) begin
      training_history[reference.slot(2*cycle-2)] = training_in;
      training_history[reference.slot(2*cycle-1)] = training_in;
    end
    tap_history = taps;
    reference.early(cycle, ffe, echo_in, next_in, taps);
    if (cycle >= 1) begin
      reference.close(cycle - 1, taps, training_in);
      for (int lane = 0; lane < LANES; lane++) begin
        int symbol = 2 * (cycle - 1) + lane;
        expected_soft[lane] = reference.soft_at(symbol);
        expected_decision[lane] = reference.decision_at(symbol);
        expected_error[lane] = reference.error_at(symbol);
        expected_residual[lane] = reference.residual_at(symbol);
        expected_sat[lane] = reference.saturated_at(symbol);
        count_symbol(lane);
      end
    end

    // Read before the update, load after it so that the load wins
    load_count += int'(request_in.load);
    read_count += int'(request_in.read);
    if (request_in.read) expected_rdata = stored[int'(request_in.tap)];
    adapt_pair(cycle - 2);
    if (request_in.load && adapt_enable_in) meet_count++;
    if (request_in.load) begin
      stored[int'(request_in.tap)] = coef_clamp(COEF_UNIT_DFE, longint'(request_in.data));
    end
  endfunction

  // Comparison, age counts the cycles since the inputs of the symbol pair
  function automatic void compare(string what, int lane, int expected, int seen, int age = 2);
    test_checks++;
    if (expected == seen) return;
    test_errors++;
    if (test_errors <= PRINT_LIMIT) begin
      int symbol = 2 * (cycle - age) + lane;
      $display("  ERROR %s cycle %0d lane %0d symbol %0d: %s expected %0d, seen %0d", test_name,
               cycle, lane, symbol, what, expected, seen);
      if (rst_n && symbol >= 0) begin
        int index = reference.slot(symbol);
        $display(
            "        inputs f %0d, E %0d, N %0d, training %0d, LMS enable %0d step %0d, taps %p",
            ffe_history[index], echo_history[index], next_history[index], training_history[index],
            enable_history[index], step_history[index], tap_history);
      end
    end
  endfunction

  function automatic void check_outputs();
    int taps[DFE_TAPS+1];

    used_taps(taps);
    for (int lane = 0; lane < LANES; lane++) begin
      compare("dfe_dsk_soft", lane, rst_n ? expected_soft[lane] : 0, int'(dfe_dsk_soft[lane]));
      compare("dfe_dsk_decision", lane, rst_n ? expected_decision[lane] : 0,
              int'(dfe_dsk_decision[lane]));
      compare("dfe_lms_error", lane, rst_n ? expected_error[lane] : 0, int'(dfe_lms_error[lane]));
      compare("dfe_lms_residual", lane, rst_n ? expected_residual[lane] : 0,
              int'(dfe_lms_residual[lane]));
      compare("dfe_reg_sat", lane, rst_n ? int'(expected_sat[lane]) : 0, int'(dfe_reg_sat[lane]));
      compare("dfe_reg_clamp", lane, rst_n ? int'(expected_clamp[lane]) : 0,
              int'(dfe_reg_clamp[lane]), 3);
    end
    compare("dfe_reg_coef_rdata", 0, rst_n ? expected_rdata : 0, int'(signed'(dfe_reg_coef_rdata)));
    compare("dfe_tr_first_tap", 0, rst_n ? taps[1] : 0, int'(dfe_tr_first_tap), 0);
  endfunction

  // Stimulus of one cycle
  function automatic int symbol_level(bit training);
    if (training) return 2 * random_range(-1, 1);
    return random_range(-2, 2);
  endfunction

  // Trailing interference of the sent levels through the channel or the stored taps
  function automatic int interference(int symbol);
    int     taps    [DFE_TAPS+1];
    longint sum = 0;
    if (stimulus.fixed_channel) taps = channel;
    else used_taps(taps);
    for (int k = 1; k <= DFE_TAPS; k++) begin
      if (symbol - k >= 0) sum += longint'(taps[k]) * sent_level[reference.slot(symbol-k)];
    end
    return int'(rnd(sum, SUM_EXTRA_FRAC));
  endfunction

  function automatic void make_stimulus();
    int threshold[8] = '{128, 256, 384, 2047, -128, -256, -384, -2048};

    case (stimulus.set_style)
      SET_PAM5:     training_in = 0;
      SET_TRAINING: training_in = 1;
      SET_RANDOM:   training_in = $urandom_range(1, 0) == 1;
      default:      training_in = ((cycle / stimulus.run_length) % 2) == 1;
    endcase

    // A disabled unit gets random steps, which it must ignore
    adapt_step_in = $urandom_range(31, 0);
    case (lms_style)
      LMS_OFF: adapt_enable_in = 0;
      LMS_ON: begin
        adapt_enable_in = 1;
        adapt_step_in   = lms_step;
      end
      LMS_TOGGLE: begin
        if ($urandom_range(3, 0) == 0) adapt_enable_in = !adapt_enable_in;
        adapt_step_in = lms_step;
      end
      default: adapt_enable_in = $urandom_range(1, 0) == 1;
    endcase

    for (int lane = 0; lane < LANES; lane++) begin
      int level;
      int sign;
      echo_in[lane] = random_signed(stimulus.cancel_bits);
      next_in[lane] = random_signed(stimulus.cancel_bits);
      case (stimulus.level_style)
        LEVEL_RANDOM, LEVEL_FIXED: begin
          int symbol = 2 * cycle + lane;
          level = stimulus.level_style == LEVEL_FIXED ? stimulus.fixed_level :
              symbol_level(training_in);
          sent_level[reference.slot(symbol)] = level;
          ffe_in[lane] = SOFT_LEVEL * level + random_range(-stimulus.noise, stimulus.noise);
          if (stimulus.isi) begin
            ffe_in[lane] += interference(symbol);
            next_in[lane] = -echo_in[lane] + random_signed(RESIDUAL_BITS);
          end
        end
        LEVEL_FULL: begin
          ffe_in[lane]  = int'(random_signed(FFE_OUT_W));
          echo_in[lane] = random_signed(EC_EST_W);
          next_in[lane] = random_signed(NEXT_EST_W);
        end
        LEVEL_RAIL: begin
          sign = stimulus.rail_sign != 0 ?
              stimulus.rail_sign : ($urandom_range(1, 0) == 1 ? 1 : -1);
          ffe_in[lane] = sign > 0 ? FFE_MAX : -FFE_MAX - 1;
          echo_in[lane] = sign > 0 ? -longint'(ECHO_MAX) - 1 : longint'(ECHO_MAX);
          next_in[lane] = sign > 0 ? -longint'(NEXT_MAX) - 1 : longint'(NEXT_MAX);
        end
        default: begin
          ffe_in[lane]  = threshold[$urandom_range(7, 0)] + random_range(-1, 1);
          echo_in[lane] = longint'(random_range(-7, 7));
          next_in[lane] = 0;
        end
      endcase
      if (ffe_in[lane] > FFE_MAX) ffe_in[lane] = FFE_MAX;
      if (ffe_in[lane] < -FFE_MAX - 1) ffe_in[lane] = -FFE_MAX - 1;
    end
  endfunction

  // One clock cycle: drive after the edge, check at the falling edge, then model
  task automatic run_cycle(bit release_reset = 0);
    make_stimulus();
    request_in = '0;
    if (requests.size() > 0 && cycle - last_request >= COEF_GAP && (rst_n || release_reset)) begin
      request_in   = requests.pop_front();
      last_request = cycle;
    end

    @(posedge clk);
    #1;
    if (release_reset) rst_n = 1;
    for (int lane = 0; lane < LANES; lane++) begin
      ffe_dfe_out[lane] = ffe_out_t'(ffe_in[lane]);
      ec_dfe_estimate[lane] = ec_estimate_t'(echo_in[lane]);
      nx_dfe_estimate[lane] = next_estimate_t'(next_in[lane]);
    end
    reg_dfe_training = training_in;
    reg_dfe_coef_req = request_in;
    reg_dfe_adapt_enable = adapt_enable_in;
    reg_dfe_adapt_step = step_t'(adapt_step_in);

    @(negedge clk);
    check_outputs();
    if (rst_n) begin
      model_cycle();
      cycle++;
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) run_cycle();
  endtask

  // Assert reset inside a cycle, hold it and release it after an edge
  task automatic apply_reset(int hold);
    @(posedge clk);
    #3;
    rst_n = 0;
    reset_reference();
    @(negedge clk);
    check_outputs();
    repeat (hold) run_cycle();
    run_cycle(1);
  endtask

  // Coefficient requests, spaced as the register block spaces them
  function automatic coef_req_t make_request(bit read, int tap, int data);
    coef_req_t request = '0;
    request.read = read;
    request.load = !read;
    request.unit = COEF_UNIT_DFE;
    request.pair = PAIR_IDX_W'($urandom_range(3, 0));
    request.tap  = COEF_TAP_W'(tap);
    request.data = COEF_DATA_W'(data);
    return request;
  endfunction

  function automatic void queue_load(int tap, int data);
    requests.push_back(make_request(0, tap, data));
  endfunction

  function automatic void queue_read(int tap);
    requests.push_back(make_request(1, tap, 0));
  endfunction

  task automatic drain_requests();
    while (requests.size() > 0) run_cycle();
    run_cycles(COEF_GAP);
  endtask

  task automatic load_all_taps(int magnitude);
    for (int tap = 0; tap < DFE_TAPS; tap++) queue_load(tap, random_tap(magnitude));
    drain_requests();
  endtask

  task automatic read_all_taps();
    for (int tap = 0; tap < DFE_TAPS; tap++) begin
      queue_read(tap);
      drain_requests();
    end
  endtask

  function automatic void set_stimulus(int level_style, int noise, int cancel_bits, int set_style);
    stimulus.level_style = level_style;
    stimulus.fixed_level = 0;
    stimulus.rail_sign = 0;
    stimulus.noise = noise;
    stimulus.cancel_bits = cancel_bits;
    stimulus.set_style = set_style;
    stimulus.run_length = 50;
    stimulus.isi = 1;
    stimulus.fixed_channel = 0;
  endfunction

  function automatic void set_adaptation(int style, int step = 0);
    lms_style = style;
    lms_step  = step;
  endfunction

  // Random channel taps within magnitude, in used LSBs
  function automatic void make_channel(int magnitude);
    channel[0] = 0;
    for (int k = 1; k <= DFE_TAPS; k++) channel[k] = random_tap(magnitude);
    stimulus.fixed_channel = 1;
  endfunction

  function automatic int channel_distance();
    int taps[DFE_TAPS+1];
    int distance = 0;
    used_taps(taps);
    for (int k = 1; k <= DFE_TAPS; k++) begin
      int difference = taps[k] > channel[k] ? taps[k] - channel[k] : channel[k] - taps[k];
      if (difference > distance) distance = difference;
    end
    return distance;
  endfunction

  // Test framing
  task automatic begin_test(string name, int seed);
    test_name   = name;
    test_errors = 0;
    test_checks = 0;
    void'($urandom(seed));
    clear_coverage();
    $display("test %s: seed %0d", name, seed);
    set_stimulus(LEVEL_RANDOM, 64, 12, SET_PAM5);
    set_adaptation(LMS_OFF);
    apply_reset(2);
  endtask

  task automatic end_test();
    $display(
        "  PAM5 levels %0d %0d %0d %0d %0d, training levels %0d %0d %0d, rails %0d low %0d high, ties %0d, loads %0d, reads %0d",
        level_count[0][0], level_count[0][1], level_count[0][2], level_count[0][3],
        level_count[0][4], level_count[1][0], level_count[1][2], level_count[1][4], rail_count[0],
        rail_count[1], tie_count, load_count, read_count);
    if (update_count > 0) begin
      $display(
          "  LMS updates %0d, clamps %0d even %0d odd, clamped at the low limit %0d, high %0d, loads meeting an update %0d, enable toggles %0d, steps used %0d",
          update_count, clamp_count[0], clamp_count[1], limit_count[0], limit_count[1], meet_count,
          toggle_count, $countones(steps_seen));
    end
    if (test_errors == 0 && test_checks > 0) begin
      tests_passed++;
      $display("PASS  %s (%0d checks)", test_name, test_checks);
    end else begin
      tests_failed++;
      $display("FAIL  %s (%0d errors in %0d checks)", test_name, test_errors, test_checks);
    end
  endtask

  // Tests
  task automatic test_random_small();
    begin_test("random_small", 11);
    load_all_taps(TAP_MAX / 8);
    set_stimulus(LEVEL_RANDOM, 100, 24, SET_PAM5);
    run_cycles(2000);
    set_stimulus(LEVEL_RANDOM, 100, 24, SET_TRAINING);
    run_cycles(2000);
    read_all_taps();
    require(all_levels(0) && all_levels(1), "every level of both sets");
    end_test();
  endtask

  task automatic test_random_full();
    begin_test("random_full", 12);
    load_all_taps(TAP_MAX);
    set_stimulus(LEVEL_FULL, 0, 0, SET_RANDOM);
    run_cycles(3000);
    require(rail_count[0] > 0 && rail_count[1] > 0, "saturation at both rails");
    end_test();
  endtask

  task automatic test_tap_limits();
    begin_test("tap_limits", 13);
    set_stimulus(LEVEL_RANDOM, 0, 0, SET_PAM5);
    for (int tap = 0; tap < DFE_TAPS; tap++) begin
      queue_load(tap, TAP_MAX);
      queue_read(tap);
      drain_requests();
      run_cycles(40);
      queue_load(tap, 'h7F_FFFF);
      queue_read(tap);
      queue_load(tap, -TAP_MAX);
      queue_read(tap);
      drain_requests();
      run_cycles(40);
      queue_load(tap, 'h80_0000);
      queue_read(tap);
      queue_load(tap, TAP_MAX + 1);
      queue_read(tap);
      queue_load(tap, 0);
      drain_requests();
    end
    for (int sign = -1; sign <= 1; sign += 2) begin
      for (int tap = 0; tap < DFE_TAPS; tap++) queue_load(tap, sign * TAP_MAX);
      drain_requests();
      set_stimulus(LEVEL_RANDOM, 0, 0, SET_PAM5);
      run_cycles(200);
      set_stimulus(LEVEL_RAIL, 0, 0, SET_RANDOM);
      run_cycles(100);
      set_stimulus(LEVEL_FULL, 0, 0, SET_RANDOM);
      run_cycles(100);
    end
    for (int tap = 0; tap < DFE_TAPS; tap++) queue_load(tap, tap % 2 == 0 ? TAP_MAX : -TAP_MAX);
    drain_requests();
    set_stimulus(LEVEL_RANDOM, 0, 0, SET_PAM5);
    run_cycles(200);
    read_all_taps();
    require(load_count >= 6 * DFE_TAPS && read_count >= 5 * DFE_TAPS,
            "loads and reads of every tap");
    require(rail_count[0] > 0 && rail_count[1] > 0, "saturation at both rails");
    end_test();
  endtask

  task automatic test_level_runs();
    begin_test("level_runs", 14);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) load_all_taps(TAP_MAX / 16);
      for (int symbol_set = SET_PAM5; symbol_set <= SET_TRAINING; symbol_set++) begin
        for (int level = -2; level <= 2; level++) begin
          set_stimulus(LEVEL_FIXED, 0, 0, symbol_set);
          stimulus.fixed_level = level;
          run_cycles(150);
          stimulus.noise = 60;
          run_cycles(150);
        end
      end
    end
    require(all_levels(0) && all_levels(1), "runs of every level of both sets");
    end_test();
  endtask

  task automatic test_saturation();
    begin_test("saturation", 15);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) load_all_taps(TAP_MAX);
      set_stimulus(LEVEL_RAIL, 0, 0, SET_PAM5);
      stimulus.rail_sign = 1;
      run_cycles(100);
      stimulus.rail_sign = -1;
      run_cycles(100);
      stimulus.rail_sign = 0;
      stimulus.set_style = SET_RANDOM;
      run_cycles(300);
      set_stimulus(LEVEL_FIXED, 0, 0, SET_PAM5);
      stimulus.fixed_level = 2;
      stimulus.noise = FFE_MAX;
      run_cycles(300);
    end
    require(rail_count[0] > 100 && rail_count[1] > 100, "long saturation at both rails");
    end_test();
  endtask

  task automatic test_set_switching();
    begin_test("set_switching", 16);
    load_all_taps(TAP_MAX / 8);
    set_stimulus(LEVEL_RANDOM, 200, 10, SET_RANDOM);
    run_cycles(1500);
    set_stimulus(LEVEL_RANDOM, 200, 10, SET_RUNS);
    stimulus.run_length = 7;
    run_cycles(1000);
    set_stimulus(LEVEL_THRESHOLD, 0, 0, SET_RANDOM);
    run_cycles(500);
    require(all_levels(0) && all_levels(1), "every level of both sets");
    end_test();
  endtask

  task automatic test_thresholds();
    begin_test("thresholds", 17);
    for (int symbol_set = SET_PAM5; symbol_set <= SET_RANDOM; symbol_set++) begin
      set_stimulus(LEVEL_THRESHOLD, 0, 0, symbol_set);
      run_cycles(600);
    end
    require(tie_count > 100, "soft symbols exactly on a threshold");
    end_test();
  endtask

  task automatic test_loads_in_traffic();
    begin_test("loads_in_traffic", 18);
    set_stimulus(LEVEL_RANDOM, 60, 24, SET_RUNS);
    stimulus.run_length = 400;
    for (int index = 0; index < 4000; index++) begin
      if (requests.size() == 0 && $urandom_range(3, 0) == 0) begin
        int tap = $urandom_range(DFE_TAPS - 1, 0);
        if ($urandom_range(4, 0) == 0) queue_read(tap);
        else queue_load(tap, random_tap(TAP_MAX / 8));
      end
      run_cycle();
    end
    drain_requests();
    read_all_taps();
    require(load_count > 300 && read_count > 50, "loads and reads in traffic");
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset_in_traffic", 19);
    for (int round = 0; round < 4; round++) begin
      load_all_taps(TAP_MAX / 4);
      set_stimulus(LEVEL_RANDOM, 120, 12, SET_RANDOM);
      for (int index = 0; index < random_range(50, 400); index++) begin
        if (requests.size() == 0 && $urandom_range(5, 0) == 0) begin
          queue_load($urandom_range(DFE_TAPS - 1, 0), random_tap(TAP_MAX / 4));
        end
        run_cycle();
      end
      apply_reset(round % 3);
      run_cycles(20);
      read_all_taps();
    end
    end_test();
  endtask

  // LMS from zero taps on a fixed channel, in each symbol set, with falling steps
  task automatic test_adapt_converge();
    begin_test("adapt_converge", 20);
    for (int symbol_set = SET_PAM5; symbol_set <= SET_TRAINING; symbol_set++) begin
      for (int tap = 0; tap < DFE_TAPS; tap++) queue_load(tap, 0);
      drain_requests();
      set_stimulus(LEVEL_RANDOM, 40, 12, symbol_set);
      make_channel(TAP_MAX / 2048);
      set_adaptation(LMS_ON, 6);
      run_cycles(500);
      set_adaptation(LMS_ON, 9);
      run_cycles(1000);
      set_adaptation(LMS_ON, 11);
      run_cycles(1000);
      $display("  symbol set %0d: largest tap distance from the channel %0d used LSBs", symbol_set,
               channel_distance());
      require(channel_distance() <= CONVERGE_LIMIT, "taps converged to the channel");
      read_all_taps();
    end
    end_test();
  endtask

  // Every step value with the unit adapting, reads of adapting taps
  task automatic test_adapt_steps();
    begin_test("adapt_steps", 21);
    set_stimulus(LEVEL_RANDOM, 80, 12, SET_RANDOM);
    make_channel(TAP_MAX / 1024);
    for (int step = 0; step < 32; step++) begin
      set_adaptation(LMS_ON, step);
      for (int index = 0; index < 80; index++) begin
        if (requests.size() == 0 && index % 8 == 0) queue_read($urandom_range(DFE_TAPS - 1, 0));
        run_cycle();
      end
      if (step < 6) begin
        for (int tap = 0; tap < DFE_TAPS; tap++) queue_load(tap, 0);
      end
    end
    drain_requests();
    read_all_taps();
    require(steps_seen == '1, "every step value");
    require(clamp_count[0] > 0 && clamp_count[1] > 0, "clamps on both lanes");
    end_test();
  endtask

  // Large errors with small steps drive the taps into both limits
  task automatic test_adapt_clamps();
    begin_test("adapt_clamps", 22);
    for (int step = 0; step <= 2; step++) begin
      set_adaptation(LMS_ON, step);
      set_stimulus(LEVEL_FULL, 0, 0, SET_RANDOM);
      run_cycles(400);
      set_stimulus(LEVEL_RAIL, 0, 0, SET_PAM5);
      stimulus.rail_sign = 1;
      run_cycles(100);
      stimulus.rail_sign = -1;
      run_cycles(100);
      set_stimulus(LEVEL_THRESHOLD, 0, 0, SET_RANDOM);
      run_cycles(200);
      read_all_taps();
    end
    require(limit_count[0] > 100 && limit_count[1] > 100, "clamps at both limits");
    require(clamp_count[0] > 100 && clamp_count[1] > 100, "clamps on both lanes");
    end_test();
  endtask

  // Loads at every allowed cycle while every tap adapts, limits and words that clamp included
  task automatic test_adapt_loads();
    int words[6] = '{0, TAP_MAX, -TAP_MAX, 'h7F_FFFF, 'h80_0000, TAP_MAX / 4};
    begin_test("adapt_loads", 23);
    set_stimulus(LEVEL_RANDOM, 60, 12, SET_RUNS);
    stimulus.run_length = 300;
    make_channel(TAP_MAX / 1024);
    for (int index = 0; index < 3000; index++) begin
      if (index % 500 == 0) set_adaptation(LMS_ON, $urandom_range(12, 0));
      if (requests.size() == 0) begin
        int tap = $urandom_range(DFE_TAPS - 1, 0);
        if ($urandom_range(3, 0) == 0) queue_read(tap);
        else if ($urandom_range(1, 0) == 0) queue_load(tap, words[$urandom_range(5, 0)]);
        else queue_load(tap, random_tap(TAP_MAX));
      end
      run_cycle();
    end
    drain_requests();
    read_all_taps();
    require(meet_count > 500, "loads meeting an update");
    require(limit_count[0] > 0 && limit_count[1] > 0, "clamps at both limits");
    end_test();
  endtask

  // Enable toggled in traffic, random steps, loads, set switching and reset while adapting
  task automatic test_adapt_toggle();
    begin_test("adapt_toggle", 24);
    for (int round = 0; round < 4; round++) begin
      set_stimulus(LEVEL_RANDOM, 100, 12, SET_RANDOM);
      make_channel(TAP_MAX / 1024);
      set_adaptation(LMS_TOGGLE, 4 + round);
      for (int index = 0; index < 600; index++) begin
        if (requests.size() == 0 && $urandom_range(4, 0) == 0) begin
          int tap = $urandom_range(DFE_TAPS - 1, 0);
          if ($urandom_range(2, 0) == 0) queue_read(tap);
          else queue_load(tap, random_tap(TAP_MAX / 8));
        end
        run_cycle();
      end
      set_adaptation(LMS_RANDOM);
      set_stimulus(LEVEL_FULL, 0, 0, SET_RANDOM);
      run_cycles(300);
      apply_reset(round % 3);
      read_all_taps();
    end
    require(toggle_count > 400, "enable toggled in traffic");
    require(steps_seen == '1, "every step value");
    end_test();
  endtask

  initial begin
    $display("bgt_dfe_tb: start");
    reset_reference();
    set_stimulus(LEVEL_RANDOM, 64, 12, SET_PAM5);
    set_adaptation(LMS_OFF);

    // Power-up reset with random initial state
    test_name   = "power_up";
    test_errors = 0;
    test_checks = 0;
    repeat (3) begin
      @(negedge clk);
      check_outputs();
    end
    run_cycle(1);
    run_cycles(50);
    end_test();

    test_random_small();
    test_random_full();
    test_tap_limits();
    test_level_runs();
    test_saturation();
    test_set_switching();
    test_thresholds();
    test_loads_in_traffic();
    test_reset_in_traffic();
    test_adapt_converge();
    test_adapt_steps();
    test_adapt_clamps();
    test_adapt_loads();
    test_adapt_toggle();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
