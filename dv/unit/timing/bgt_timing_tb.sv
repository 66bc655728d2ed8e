// Timing recovery unit testbench

`include "bgt_timing_ref.svh"

module bgt_timing_tb;

  import bgt_pkg::*;

  localparam int PRINT_LIMIT = 10;
  localparam int CODES = 1 << AFE_PHASE_W;
  localparam int CODE_STEP = 1 << TIMING_FRAC;
  localparam int SOFT_MAX = (1 << (SOFT_W - 1)) - 1;
  localparam int TARGET_MAX = (1 << (TIMING_TARGET_W - 1)) - 1;
  localparam int GAIN_MAX = (1 << TIMING_GAIN_W) - 1;
  localparam int SCALE_MAX = (1 << TIMING_SCALE_W) - 1;
  localparam int TAP_MAX = (1 << (DFE_USED_W - 1)) - 1;
  localparam int FFE_TAP_MAX = (1 << (FFE_USED_W - 1)) - 1;
  localparam int WEIGHT_MAX = 8;
  localparam int TAP_SUM_MAX = NUM_PAIRS * (TAP_MAX + 2 * FFE_TAP_MAX) * WEIGHT_MAX;
  localparam int FREQ_LIMIT_W = 23;
  localparam int FREQ_LIMIT_MAX = (1 << FREQ_LIMIT_W) - 1;
  localparam int FREQ_LIMIT_RESET = 4096;
  localparam longint HALF_TURN = bgt_timing_ref::PHASE_TURN / 2;

  // Residual styles
  localparam int RESIDUAL_ZERO = 0;
  localparam int RESIDUAL_LEVELS = 1;
  localparam int RESIDUAL_FULL = 2;
  localparam int RESIDUAL_RAILS = 3;
  localparam int RESIDUAL_EXTREME = 4;

  // Tap styles
  localparam int TAP_ZERO = 0;
  localparam int TAP_STEADY = 1;
  localparam int TAP_RANDOM = 2;
  localparam int TAP_EXTREME = 3;

  // Mode styles
  localparam int MODE_FIXED = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_RUNS = 2;
  localparam int MODE_BURSTS = 3;

  typedef struct {
    int residual_style;
    int noise;
    int tap_style;
    int zero_percent;
    bit peak_decisions;
    bit training_levels;
    int mode_style;
    timing_mode_e fixed_mode;
    int run_length;
    int reinit_percent;
    int load_percent;
    int clear_percent;
    bit random_config;
    bit settings_change;
    bit mask_change;
  } stimulus_t;

  // DUT
  logic                                                clk;
  logic                                                rst_n = 0;
  soft_symbol_t   [     NUM_PAIRS-1:0][     LANES-1:0] pair_tr_residual = '0;
  pam_code_t      [     NUM_PAIRS-1:0][     LANES-1:0] pair_tr_decision = '0;
  dfe_tap_t       [     NUM_PAIRS-1:0]                 pair_tr_first_tap = '0;
  logic signed    [     NUM_PAIRS-1:0][FFE_USED_W-1:0] pair_tr_precursor_tap = '0;
  logic signed    [     NUM_PAIRS-1:0][FFE_USED_W-1:0] pair_tr_postcursor_tap = '0;
  logic                                                top_tr_training = 0;
  timing_mode_e                                        seq_tr_mode = TIMING_HOLD;
  logic                                                seq_tr_reinit = 0;
  logic                                                seq_tr_windup_clear = 0;
  timing_config_t                                      reg_tr_config = '0;
  afe_phase_t                                          reg_tr_phase_init = '0;
  logic                                                reg_tr_phase_load = 0;
  afe_phase_t                                          tr_top_phase;
  logic           [TIMING_PHASE_W-1:0]                 tr_reg_phase;
  logic signed    [ TIMING_FREQ_W-1:0]                 tr_reg_freq;
  logic                                                tr_reg_slip_forward;
  logic                                                tr_reg_slip_backward;
  logic                                                tr_reg_limit;
  logic                                                tr_reg_freq_clamp;

  bgt_timing dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pair_tr_residual      (pair_tr_residual),
      .pair_tr_decision      (pair_tr_decision),
      .pair_tr_first_tap     (pair_tr_first_tap),
      .pair_tr_precursor_tap (pair_tr_precursor_tap),
      .pair_tr_postcursor_tap(pair_tr_postcursor_tap),
      .top_tr_training       (top_tr_training),
      .seq_tr_mode           (seq_tr_mode),
      .seq_tr_reinit         (seq_tr_reinit),
      .seq_tr_windup_clear   (seq_tr_windup_clear),
      .reg_tr_config         (reg_tr_config),
      .reg_tr_phase_init     (reg_tr_phase_init),
      .reg_tr_phase_load     (reg_tr_phase_load),
      .tr_top_phase          (tr_top_phase),
      .tr_reg_phase          (tr_reg_phase),
      .tr_reg_freq           (tr_reg_freq),
      .tr_reg_slip_forward   (tr_reg_slip_forward),
      .tr_reg_slip_backward  (tr_reg_slip_backward),
      .tr_reg_limit          (tr_reg_limit),
      .tr_reg_freq_clamp     (tr_reg_freq_clamp)
  );

  initial begin
    clk = 0;
    forever #8 clk = ~clk;
  end

  // Reference and stimulus
  bgt_timing_ref reference = new();
  stimulus_t stimulus;
  timing_config_t config_value;
  int cycle;
  timing_mode_e mode_value;
  int run_left;
  int extreme_index;
  int extreme_sign;
  int decision_last[NUM_PAIRS];

  // Inputs of the current cycle
  int residual_in[NUM_PAIRS][LANES];
  int decision_in[NUM_PAIRS][LANES];
  int first_tap_in[NUM_PAIRS];
  int precursor_tap_in[NUM_PAIRS];
  int postcursor_tap_in[NUM_PAIRS];
  bit training_in;
  timing_mode_e mode_in;
  bit reinit_in;
  bit load_in;
  bit clear_in;
  int phase_init_in;

  // Coverage of the current test
  int mode_count[4];
  int reinit_count;
  int load_count;
  int meet_count;
  int slip_forward_count;
  int slip_backward_count;
  int limit_count;
  int clamp_high_count;
  int clamp_low_count;
  int tie_count;
  int exact_wrap_forward_count;
  int exact_wrap_backward_count;
  int detector_peak;
  int masked_tap_count;
  int used_tap_count;
  int tap_sum_high_count;
  int tap_sum_low_count;
  int clamp_zero_count;
  int above_limit_count;
  int clamp_inward_count;
  int zero_weight_count;
  int half_weight_count;
  int full_weight_count;
  int freq_tie_count;
  int coast_tie_count;
  int entry_hold_count;
  int entry_coast_count;
  int second_update_count;
  int exit_count;
  int cleared_reinit_count;
  int cleared_reset_count;
  int settings_count;
  int mask_count;
  int load_running_count;
  int load_cleared_count;
  int clear_count;
  int clear_mode_count[4];
  int clear_reinit_count;
  int clear_load_count;
  int clear_clamp_count;
  int cleared_clear_count;
  longint phase_before;
  longint freq_before;

  // Detector registers before the step, and the inputs and mode history of earlier cycles
  longint sum_held_before;
  longint tap_sum_held_before;
  bit cleared_before;
  timing_config_t config_last;
  bit training_last;
  timing_mode_e mode_last = TIMING_HOLD;
  timing_mode_e mode_before_last = TIMING_HOLD;
  int cleared_age = 0;
  bit cleared_by_reset = 1;
  bit cleared_by_clear = 0;

  // Results
  string test_name;
  int test_errors;
  int test_checks;
  int tests_passed = 0;
  int tests_failed = 0;

  // Random helpers
  function automatic int random_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic int random_decision(bit training_levels);
    if (random_range(1, 100) <= stimulus.zero_percent) return 0;
    if (stimulus.peak_decisions) return ($urandom_range(1, 0) == 0) ? -2 : 2;
    if (training_levels) return 2 * random_range(-1, 1);
    return random_range(-2, 2);
  endfunction

  // FREQ_LIMIT from 0, small values, the reset value, the full range and the widest
  function automatic int random_limit();
    case ($urandom_range(
        5, 0
    ))
      0: return 0;
      1: return random_range(1, 16);
      2: return random_range(FREQ_LIMIT_RESET - 64, FREQ_LIMIT_RESET + 64);
      3: return random_range(0, 65536);
      4: return FREQ_LIMIT_MAX;
      default: return random_range(0, FREQ_LIMIT_MAX);
    endcase
  endfunction

  // Configuration
  function automatic timing_config_t default_config();
    timing_config_t value;
    value.kp_acquire = TIMING_GAIN_W'(4);
    value.ki_acquire = TIMING_GAIN_W'(5);
    value.kp_track = TIMING_GAIN_W'(7);
    value.ki_track = TIMING_GAIN_W'(11);
    value.scale[0] = TIMING_SCALE_W'(16);
    value.scale[1] = TIMING_SCALE_W'(16);
    value.target[0] = '0;
    value.target[1] = '0;
    value.freq_limit = TIMING_LIMIT_W'(FREQ_LIMIT_RESET);
    value.pairs = '1;
    return value;
  endfunction

  function automatic timing_config_t random_config();
    timing_config_t value;
    value.kp_acquire = TIMING_GAIN_W'(random_range(0, GAIN_MAX));
    value.ki_acquire = TIMING_GAIN_W'(random_range(0, GAIN_MAX));
    value.kp_track   = TIMING_GAIN_W'(random_range(0, GAIN_MAX));
    value.ki_track   = TIMING_GAIN_W'(random_range(0, GAIN_MAX));
    for (int set = 0; set < 2; set++) begin
      value.scale[set]  = TIMING_SCALE_W'(random_range(0, SCALE_MAX));
      value.target[set] = TIMING_TARGET_W'(random_range(-TARGET_MAX - 1, TARGET_MAX));
    end
    value.freq_limit = TIMING_LIMIT_W'(random_limit());
    value.pairs = NUM_PAIRS'($urandom);
    return value;
  endfunction

  // Stimulus of one cycle
  function automatic int random_residual(int decision);
    int value;
    case (stimulus.residual_style)
      RESIDUAL_ZERO: value = 0;
      RESIDUAL_LEVELS:
      value = decision * SOFT_LEVEL + random_range(-stimulus.noise, stimulus.noise);
      RESIDUAL_RAILS: value = ($urandom_range(1, 0) == 0) ? -SOFT_MAX - 1 : SOFT_MAX;
      default: value = random_range(-SOFT_MAX - 1, SOFT_MAX);
    endcase
    if (value > SOFT_MAX) value = SOFT_MAX;
    if (value < -SOFT_MAX - 1) value = -SOFT_MAX - 1;
    return value;
  endfunction

  // Decisions +2, +2, -2, -2 and residuals at the rail with the sign of the previous decision
  // give every term of the detector its largest magnitude.
  function automatic void make_extreme(int p, int l);
    int symbol = extreme_index + l;
    decision_in[p][l] = ((symbol / 2) % 2 == 0) ? 2 : -2;
    if (extreme_sign * decision_last[p] > 0) begin
      residual_in[p][l] = SOFT_MAX;
    end else begin
      residual_in[p][l] = -SOFT_MAX - 1;
    end
  endfunction

  // One tap: an LMS-like walk with rare jumps, any value, or the bound of the given sign
  function automatic int next_tap(int value, int bound, int extreme);
    case (stimulus.tap_style)
      TAP_ZERO: value = 0;
      TAP_STEADY: begin
        if ($urandom_range(199, 0) == 0) value = random_range(-bound, bound);
        else value += random_range(-2, 2);
      end
      TAP_RANDOM: value = random_range(-bound, bound);
      default: value = extreme * bound;
    endcase
    if (value > bound) value = bound;
    if (value < -bound) value = -bound;
    return value;
  endfunction

  function automatic void make_inputs();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      first_tap_in[p] = next_tap(first_tap_in[p], TAP_MAX, -extreme_sign);
      precursor_tap_in[p] = next_tap(precursor_tap_in[p], FFE_TAP_MAX, extreme_sign);
      postcursor_tap_in[p] = next_tap(postcursor_tap_in[p], FFE_TAP_MAX, -extreme_sign);
      for (int l = 0; l < LANES; l++) begin
        decision_in[p][l] = random_decision(stimulus.training_levels);
        if (stimulus.residual_style == RESIDUAL_RAILS) begin
          decision_in[p][l] = ($urandom_range(1, 0) == 0) ? -2 : 2;
        end
        residual_in[p][l] = random_residual(decision_in[p][l]);
        if (stimulus.residual_style == RESIDUAL_EXTREME) make_extreme(p, l);
        decision_last[p] = decision_in[p][l];
      end
    end
    extreme_index += LANES;
    case (stimulus.mode_style)
      MODE_FIXED:  mode_in = stimulus.fixed_mode;
      MODE_RANDOM: mode_in = timing_mode_e'(random_range(0, 3));
      MODE_BURSTS: begin
        if (run_left <= 0) begin
          if (mode_value == TIMING_ACQUIRE || mode_value == TIMING_TRACK) begin
            mode_value = ($urandom_range(1, 0) == 0) ? TIMING_HOLD : TIMING_COAST;
            run_left   = random_range(1, 8);
          end else begin
            mode_value = ($urandom_range(1, 0) == 0) ? TIMING_ACQUIRE : TIMING_TRACK;
            run_left   = random_range(1, stimulus.run_length);
          end
        end
        run_left--;
        mode_in = mode_value;
      end
      default: begin
        if (run_left <= 0) begin
          mode_value = timing_mode_e'(random_range(0, 3));
          run_left   = random_range(1, stimulus.run_length);
        end
        run_left--;
        mode_in = mode_value;
      end
    endcase
    if (stimulus.mode_style == MODE_FIXED) begin
      training_in = stimulus.training_levels;
    end else begin
      training_in = 1'($urandom_range(1, 0));
    end
    reinit_in = random_range(1, 100) <= stimulus.reinit_percent;
    load_in = random_range(1, 100) <= stimulus.load_percent;

    // Draw a windup clear only where a test asks for one, so that the other tests draw no extra random numbers
    clear_in = stimulus.clear_percent > 0 && random_range(1, 100) <= stimulus.clear_percent;
    phase_init_in = random_range(0, CODES - 1);
    if (stimulus.random_config && $urandom_range(3, 0) == 0) config_value = random_config();
    if (stimulus.settings_change) begin
      for (int set = 0; set < 2; set++) begin
        config_value.scale[set]  = TIMING_SCALE_W'(random_range(0, SCALE_MAX));
        config_value.target[set] = TIMING_TARGET_W'(random_range(-TARGET_MAX - 1, TARGET_MAX));
      end
    end
    if (stimulus.mask_change && $urandom_range(1, 0) == 0) begin
      config_value.pairs = NUM_PAIRS'($urandom);
    end
  endfunction

  // Drive the inputs of one cycle
  task automatic drive_inputs();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        pair_tr_residual[p][l] = soft_symbol_t'(residual_in[p][l]);
        pair_tr_decision[p][l] = pam_code_t'(decision_in[p][l]);
      end
      pair_tr_first_tap[p] = dfe_tap_t'(first_tap_in[p]);
      pair_tr_precursor_tap[p] = FFE_USED_W'(precursor_tap_in[p]);
      pair_tr_postcursor_tap[p] = FFE_USED_W'(postcursor_tap_in[p]);
    end
    top_tr_training = training_in;
    seq_tr_mode = mode_in;
    seq_tr_reinit = reinit_in;
    seq_tr_windup_clear = clear_in;
    reg_tr_phase_load = load_in;
    reg_tr_phase_init = afe_phase_t'(phase_init_in);
    reg_tr_config = config_value;
  endtask

  // Comparison
  function automatic void compare(string what, longint expected, longint seen);
    test_checks++;
    if (expected == seen) return;
    test_errors++;
    if (test_errors <= PRINT_LIMIT) begin
      $display("  ERROR %s cycle %0d: %s expected %0d, seen %0d", test_name, cycle, what, expected,
               seen);
      $display(
          "        mode %0d, reinit %0d, load %0d, clear %0d, phase init %0d, D used %0d, D formed %0d, Q %0d",
          mode_in, reinit_in, load_in, clear_in, phase_init_in, reference.detector_used,
          reference.detector, reference.tap_sum);
      $display("        first taps %0d %0d %0d %0d, pairs %b, FREQ_LIMIT %0d", first_tap_in[0],
               first_tap_in[1], first_tap_in[2], first_tap_in[3], config_value.pairs,
               config_value.freq_limit);
      $display(
          "        FFE taps 3 and 5 %0d %0d, %0d %0d, %0d %0d, %0d %0d, weights %0d %0d %0d %0d",
          precursor_tap_in[0], postcursor_tap_in[0], precursor_tap_in[1], postcursor_tap_in[1],
          precursor_tap_in[2], postcursor_tap_in[2], precursor_tap_in[3], postcursor_tap_in[3],
          reference.weight[0], reference.weight[1], reference.weight[2], reference.weight[3]);
      $display("        I before the step %0d", freq_before);
    end
  endfunction

  function automatic void check_outputs();
    compare("tr_top_phase", longint'(reference.command), longint'(tr_top_phase));
    compare("tr_reg_phase", reference.phase, longint'(tr_reg_phase));
    compare("tr_reg_freq", reference.freq, longint'(tr_reg_freq));
    compare("tr_reg_slip_forward", longint'(reference.slip_forward), longint'(tr_reg_slip_forward));
    compare("tr_reg_slip_backward", longint'(reference.slip_backward),
            longint'(tr_reg_slip_backward));
    compare("tr_reg_limit", longint'(reference.limit), longint'(tr_reg_limit));
    compare("tr_reg_freq_clamp", longint'(reference.freq_clamp), longint'(tr_reg_freq_clamp));
  endfunction

  // Coverage of the cycle just stepped
  function automatic void count_cycle();
    longint magnitude = (reference.detector < 0) ? -reference.detector : reference.detector;
    int gain_ki;
    int gain_kp;
    bit running = (mode_in == TIMING_ACQUIRE || mode_in == TIMING_TRACK);
    longint limit_value = longint'(config_value.freq_limit);
    bit moving = !reinit_in && !load_in && mode_in != TIMING_HOLD;
    longint freq_magnitude = (freq_before < 0) ? -freq_before : freq_before;
    longint next_magnitude = (reference.freq < 0) ? -reference.freq : reference.freq;
    mode_count[int'(mode_in)]++;
    reinit_count += int'(reinit_in);
    load_count += int'(load_in);
    meet_count += int'(reinit_in && load_in);
    if (clear_in) begin
      clear_count++;
      clear_mode_count[int'(mode_in)]++;
      clear_reinit_count += int'(reinit_in);
      clear_load_count += int'(load_in);
      clear_clamp_count += int'(reference.freq_clamp);
    end
    slip_forward_count += int'(reference.slip_forward);
    slip_backward_count += int'(reference.slip_backward);
    limit_count += int'(reference.limit);
    if (reference.freq_clamp && reference.freq > 0) clamp_high_count++;
    if (reference.freq_clamp && reference.freq < 0) clamp_low_count++;
    if (magnitude > longint'(detector_peak)) detector_peak = int'(magnitude);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (reference.tap_term[p] == 0) continue;
      if (config_value.pairs[p]) used_tap_count++;
      else masked_tap_count++;
      if (!config_value.pairs[p]) continue;
      if (reference.weight[p] == 0) zero_weight_count++;
      else if (reference.weight[p] == WEIGHT_MAX) full_weight_count++;
      else if (reference.weight[p] <= 4) half_weight_count++;
    end
    if (moving && (freq_before & 255) == 128) begin
      freq_tie_count++;
      if (mode_in == TIMING_COAST) coast_tie_count++;
    end
    tap_sum_high_count += int'(reference.tap_sum == longint'(TAP_SUM_MAX));
    tap_sum_low_count += int'(reference.tap_sum == -longint'(TAP_SUM_MAX));
    clamp_zero_count += int'(reference.freq_clamp && limit_value == 0);
    if (running && !reinit_in && freq_magnitude > 256 * limit_value) begin
      above_limit_count++;
      if (reference.freq_clamp && next_magnitude < freq_magnitude) clamp_inward_count++;
    end
    gain_ki = (mode_in == TIMING_ACQUIRE) ? int'(config_value.ki_acquire) :
        int'(config_value.ki_track);
    gain_kp = (mode_in == TIMING_ACQUIRE) ? int'(config_value.kp_acquire) :
        int'(config_value.kp_track);
    if (running && gain_ki > 0 && gain_ki < 40 &&
        (reference.detector_used & ((64'sd1 << gain_ki) - 1)) == (64'sd1 << (gain_ki - 1))) begin
      tie_count++;
    end
    if (running && gain_kp > 8 && gain_kp < 40 &&
        (reference.detector_used & ((64'sd1 << (gain_kp - 8)) - 1)) ==
        (64'sd1 << (gain_kp - 9))) begin
      tie_count++;
    end
    if (!reinit_in && !load_in && reference.phase == 0 && phase_before > HALF_TURN) begin
      exact_wrap_forward_count++;
    end
    if (!reinit_in && !load_in && phase_before == 0 && reference.phase > HALF_TURN) begin
      exact_wrap_backward_count++;
    end
    count_pipeline(running);
  endfunction

  function automatic bit is_running(timing_mode_e mode);
    return mode == TIMING_ACQUIRE || mode == TIMING_TRACK;
  endfunction

  // Pipeline coverage: mode entries and exits, cleared updates, settings, masks and loads
  function automatic void count_pipeline(bit running);
    int set_last = training_last ? 1 : 0;
    longint other_sum = 0;
    longint other_tap_sum = 0;
    longint other_detector;

    // Mode entries with a nonzero D, and exits
    if (running && reference.detector_used != 0) begin
      if (mode_last == TIMING_HOLD) entry_hold_count++;
      if (mode_last == TIMING_COAST) entry_coast_count++;
      if (is_running(mode_last) && !is_running(mode_before_last)) second_update_count++;
    end
    if (!running && is_running(mode_last)) exit_count++;

    // Updates while the registers still hold their cleared values
    cleared_age++;
    if (running && cleared_age <= 2) begin
      if (cleared_by_reset) cleared_reset_count++;
      else if (cleared_by_clear) cleared_clear_count++;
      else cleared_reinit_count++;
    end

    // D that the settings of the previous cycle would have formed
    if (!cleared_before) begin
      other_detector = (((8 * sum_held_before - tap_sum_held_before) *
                         longint'(config_last.scale[set_last])) >>> 7) -
          longint'($signed(config_last.target[set_last]));
      if (other_detector != reference.detector) settings_count++;
    end

    // Sums that the mask of the previous cycle would have given
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!config_last.pairs[p]) continue;
      other_sum += reference.pair_sum[p];
      other_tap_sum += reference.pair_tap_sum[p];
    end
    if (other_sum != reference.sum || other_tap_sum != reference.tap_sum) mask_count++;

    // Loads while the loop runs on a nonzero D, and while the registers are cleared
    if (load_in && !reinit_in) begin
      if (running && reference.detector_used != 0) load_running_count++;
      if (cleared_age <= 2) load_cleared_count++;
    end
    if (reinit_in || clear_in) begin
      cleared_age = 0;
      cleared_by_reset = 0;
      cleared_by_clear = !reinit_in;
    end

    // Shift the history
    mode_before_last = mode_last;
    mode_last = mode_in;
    config_last = config_value;
    training_last = training_in;
  endfunction

  // Run cycles: check the registers, drive the next inputs, step the reference
  task automatic run_cycle(bit fresh = 1);
    @(negedge clk);
    check_outputs();
    if (fresh) make_inputs();
    drive_inputs();
    phase_before = reference.phase;
    freq_before = reference.freq;
    sum_held_before = reference.sum_held;
    tap_sum_held_before = reference.tap_sum_held;
    cleared_before = reference.sum_cleared;
    reference.step(residual_in, decision_in, first_tap_in, precursor_tap_in, postcursor_tap_in,
                   training_in, mode_in, reinit_in, load_in, phase_init_in, config_value, clear_in);
    count_cycle();
    cycle++;
  endtask

  task automatic run_cycles(int count);
    repeat (count) run_cycle();
  endtask

  // Drive one directed cycle with zero symbols, so that the taps have no weight
  task automatic run_directed(timing_mode_e mode, bit reinit = 0, bit load = 0, int phase_init = 0,
                              bit random_taps = 0, bit clear = 0);
    foreach (residual_in[p, l]) begin
      residual_in[p][l] = 0;
      decision_in[p][l] = 0;
    end
    foreach (first_tap_in[p]) begin
      first_tap_in[p] = random_taps ? random_range(-TAP_MAX, TAP_MAX) : 0;
      precursor_tap_in[p] = random_taps ? random_range(-FFE_TAP_MAX, FFE_TAP_MAX) : 0;
      postcursor_tap_in[p] = random_taps ? random_range(-FFE_TAP_MAX, FFE_TAP_MAX) : 0;
    end
    training_in = 0;
    mode_in = mode;
    reinit_in = reinit;
    load_in = load;
    clear_in = clear;
    phase_init_in = phase_init;
    run_cycle(0);
  endtask

  // Drive one traffic cycle with the given mode, reinitialization and load
  task automatic run_override(timing_mode_e mode, bit reinit = 0, bit load = 0, bit clear = 0);
    make_inputs();
    mode_in   = mode;
    reinit_in = reinit;
    load_in   = load;
    clear_in  = clear;
    run_cycle(0);
  endtask

  // Check the loop state after the next rising edge against values the specification gives
  // directly, without the reference
  task automatic check_state(string what, longint phase_expected, longint freq_expected);
    @(posedge clk);
    #1;
    compare({what, ": tr_reg_phase"}, phase_expected, longint'(tr_reg_phase));
    compare({what, ": tr_reg_freq"}, freq_expected, longint'(tr_reg_freq));
  endtask

  // Reset, asserted away from the clock edge, held for the given number of cycles
  task automatic apply_reset(int hold_cycles);
    @(negedge clk);
    #3 rst_n = 0;
    reference.reset();
    cleared_age = 0;
    cleared_by_reset = 1;
    cleared_by_clear = 0;
    mode_last = TIMING_HOLD;
    mode_before_last = TIMING_HOLD;
    repeat (hold_cycles) begin
      @(negedge clk);
      check_outputs();
    end
    @(negedge clk);
    check_outputs();
    // Release after a rising edge, so that the inputs of cycle 0 are driven at the next falling
    // edge and the rising edge after it ends cycle 0.
    @(posedge clk);
    #2 rst_n = 1;
    cycle = 0;
  endtask

  // Test framing
  function automatic void set_stimulus(int residual_style, int noise, int mode_style,
                                       timing_mode_e fixed_mode = TIMING_TRACK,
                                       int reinit_percent = 0, int load_percent = 0);
    stimulus.residual_style = residual_style;
    stimulus.noise = noise;
    stimulus.tap_style = TAP_STEADY;
    stimulus.zero_percent = 0;
    stimulus.peak_decisions = 0;
    stimulus.training_levels = 0;
    stimulus.mode_style = mode_style;
    stimulus.fixed_mode = fixed_mode;
    stimulus.run_length = 40;
    stimulus.reinit_percent = reinit_percent;
    stimulus.load_percent = load_percent;
    stimulus.clear_percent = 0;
    stimulus.random_config = 0;
    stimulus.settings_change = 0;
    stimulus.mask_change = 0;
    run_left = 0;
    extreme_index = 0;
    extreme_sign = 1;
  endfunction

  function automatic void clear_coverage();
    foreach (mode_count[m]) mode_count[m] = 0;
    reinit_count = 0;
    load_count = 0;
    meet_count = 0;
    slip_forward_count = 0;
    slip_backward_count = 0;
    limit_count = 0;
    clamp_high_count = 0;
    clamp_low_count = 0;
    tie_count = 0;
    exact_wrap_forward_count = 0;
    exact_wrap_backward_count = 0;
    detector_peak = 0;
    masked_tap_count = 0;
    used_tap_count = 0;
    tap_sum_high_count = 0;
    tap_sum_low_count = 0;
    clamp_zero_count = 0;
    above_limit_count = 0;
    clamp_inward_count = 0;
    zero_weight_count = 0;
    half_weight_count = 0;
    full_weight_count = 0;
    freq_tie_count = 0;
    coast_tie_count = 0;
    entry_hold_count = 0;
    entry_coast_count = 0;
    second_update_count = 0;
    exit_count = 0;
    cleared_reinit_count = 0;
    cleared_reset_count = 0;
    settings_count = 0;
    mask_count = 0;
    load_running_count = 0;
    load_cleared_count = 0;
    clear_count = 0;
    foreach (clear_mode_count[m]) clear_mode_count[m] = 0;
    clear_reinit_count = 0;
    clear_load_count = 0;
    clear_clamp_count = 0;
    cleared_clear_count = 0;
  endfunction

  task automatic begin_test(string name, int seed);
    test_name   = name;
    test_errors = 0;
    test_checks = 0;
    void'($urandom(seed));
    clear_coverage();
    foreach (first_tap_in[p]) begin
      first_tap_in[p] = 0;
      precursor_tap_in[p] = 0;
      postcursor_tap_in[p] = 0;
    end
    $display("test %s: seed %0d", name, seed);
    config_value = default_config();
    set_stimulus(RESIDUAL_LEVELS, 64, MODE_FIXED);
    apply_reset(2);
  endtask

  function automatic void require(bit condition, string what);
    if (condition) return;
    test_errors++;
    $display("  ERROR %s: coverage not reached: %s", test_name, what);
  endfunction

  task automatic end_test();
    $display(
        "  cycles in hold %0d, acquire %0d, track %0d, coast %0d; reinit %0d, load %0d, both %0d",
        mode_count[TIMING_HOLD], mode_count[TIMING_ACQUIRE], mode_count[TIMING_TRACK],
        mode_count[TIMING_COAST], reinit_count, load_count, meet_count);
    $display(
        "  slips %0d forward %0d backward, limits %0d, clamps %0d high %0d low, ties %0d, exact wraps %0d forward %0d backward, largest |D| %0d",
        slip_forward_count, slip_backward_count, limit_count, clamp_high_count, clamp_low_count,
        tie_count, exact_wrap_forward_count, exact_wrap_backward_count, detector_peak);
    $display(
        "  first taps %0d used %0d masked, Q at +-%0d in %0d and %0d cycles, %0d clamps at limit 0, %0d updates above the limit (%0d clamped inward)",
        used_tap_count, masked_tap_count, TAP_SUM_MAX, tap_sum_high_count, tap_sum_low_count,
        clamp_zero_count, above_limit_count, clamp_inward_count);
    $display(
        "  weights of the used tap terms: %0d zero, %0d up to 4, %0d at 8; I on a half phase LSB in %0d cycles (%0d in coast)",
        zero_weight_count, half_weight_count, full_weight_count, freq_tie_count, coast_tie_count);
    $display(
        "  pipeline: first updates after HOLD %0d and after COAST %0d, second updates %0d, exits %0d; updates on cleared registers %0d after a reinitialization and %0d after a reset",
        entry_hold_count, entry_coast_count, second_update_count, exit_count, cleared_reinit_count,
        cleared_reset_count);
    $display(
        "  pipeline: D changed by the settings of its own cycle in %0d cycles, the sums by the mask in %0d; loads %0d on a running loop, %0d on cleared registers",
        settings_count, mask_count, load_running_count, load_cleared_count);
    $display(
        "  windup clears %0d (hold %0d, acquire %0d, track %0d, coast %0d), with a reinitialization %0d, with a load %0d, on a clamping update %0d; updates on registers cleared by it %0d",
        clear_count, clear_mode_count[TIMING_HOLD], clear_mode_count[TIMING_ACQUIRE],
        clear_mode_count[TIMING_TRACK], clear_mode_count[TIMING_COAST], clear_reinit_count,
        clear_load_count, clear_clamp_count, cleared_clear_count);
    if (test_errors == 0 && test_checks > 0) begin
      tests_passed++;
      $display("PASS  %s (%0d checks)", test_name, test_checks);
    end else begin
      tests_failed++;
      $display("FAIL  %s (%0d errors in %0d checks)", test_name, test_errors, test_checks);
    end
  endtask

  // Tests
  task automatic test_power_up();
    test_name   = "power_up";
    test_errors = 0;
    test_checks = 0;
    clear_coverage();
    $display("test power_up: random initial state, reset from time 0");
    config_value = default_config();
    set_stimulus(RESIDUAL_LEVELS, 64, MODE_RANDOM);
    repeat (3) begin
      @(negedge clk);
      check_outputs();
    end
    @(posedge clk);
    #2 rst_n = 1;
    run_cycles(200);
    end_test();
  endtask

  task automatic test_track_levels();
    begin_test("track_levels", 11);
    for (int round = 0; round < 4; round++) begin
      set_stimulus(RESIDUAL_LEVELS, 32 << round, MODE_FIXED,
                   (round % 2 == 0) ? TIMING_ACQUIRE : TIMING_TRACK);
      stimulus.training_levels = (round >= 2);
      run_cycles(1500);
    end
    require(mode_count[TIMING_ACQUIRE] > 0 && mode_count[TIMING_TRACK] > 0, "acquire and track");
    require(tie_count > 0, "rounding ties");
    end_test();
  endtask

  task automatic test_random_full();
    begin_test("random_full", 12);
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.random_config = 1;
    run_cycles(8000);
    require(slip_forward_count > 0 && slip_backward_count > 0, "slips both ways");
    require(tie_count > 100, "rounding ties");
    end_test();
  endtask

  task automatic test_detector_extremes();
    begin_test("detector_extremes", 13);
    set_stimulus(RESIDUAL_RAILS, 0, MODE_RANDOM, TIMING_TRACK, 1, 1);
    for (int round = 0; round < 8; round++) begin
      config_value = random_config();
      config_value.pairs = '1;
      config_value.scale[0] = TIMING_SCALE_W'(SCALE_MAX);
      config_value.scale[1] = TIMING_SCALE_W'(SCALE_MAX);
      config_value.target[0] = TIMING_TARGET_W'((round % 2 == 0) ? TARGET_MAX : -TARGET_MAX - 1);
      config_value.target[1] = TIMING_TARGET_W'((round % 2 == 0) ? -TARGET_MAX - 1 : TARGET_MAX);
      run_cycles(500);
    end
    set_stimulus(RESIDUAL_EXTREME, 0, MODE_RANDOM, TIMING_TRACK, 1, 1);
    for (int round = 0; round < 8; round++) begin
      extreme_sign = (round % 2 == 0) ? 1 : -1;
      config_value.target[0] = TIMING_TARGET_W'((round % 2 == 0) ? -TARGET_MAX - 1 : TARGET_MAX);
      config_value.target[1] = config_value.target[0];
      run_cycles(500);
    end
    require(detector_peak > 159000, "detector near its bound");
    end_test();
  endtask

  // Integrate a steady detector output into both frequency clamps
  task automatic test_freq_clamp();
    begin_test("freq_clamp", 18);
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK);
    stimulus.run_length = 300;
    for (int round = 0; round < 6; round++) begin
      config_value = random_config();
      config_value.ki_acquire = TIMING_GAIN_W'(round % 3);
      config_value.ki_track = TIMING_GAIN_W'(round % 2);
      config_value.pairs = NUM_PAIRS'(round);
      if (round < 2) config_value.freq_limit = TIMING_LIMIT_W'(FREQ_LIMIT_MAX);
      config_value.target[0] = TIMING_TARGET_W'((round % 2 == 0) ? -20000 : 20000);
      config_value.target[1] = config_value.target[0];
      run_cycles(3000);
    end
    require(clamp_high_count > 100 && clamp_low_count > 100, "frequency clamps at both limits");
    end_test();
  endtask

  // First DFE taps and FFE taps 3 and 5 of any value, in and out of TIMING_PAIRS
  task automatic test_first_tap_random();
    begin_test("first_tap_random", 19);
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.tap_style = TAP_RANDOM;
    stimulus.random_config = 1;
    run_cycles(3000);
    set_stimulus(RESIDUAL_LEVELS, 64, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.random_config = 1;
    stimulus.run_length = 200;
    stimulus.zero_percent = 30;
    run_cycles(3000);
    require(used_tap_count > 1000 && masked_tap_count > 1000, "taps in and out of the mask");
    require(clamp_high_count > 0 && clamp_low_count > 0, "frequency clamps at both limits");
    require(zero_weight_count > 100 && half_weight_count > 1000 && full_weight_count > 1000,
            "tap terms with weights 0, up to 4 and 8");
    end_test();
  endtask

  // Decisions that are often 0, so that whole pairs or one of the two weights drop out of Q
  task automatic test_tap_weights();
    begin_test("tap_weights", 22);
    set_stimulus(RESIDUAL_LEVELS, 100, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.tap_style = TAP_RANDOM;
    stimulus.random_config = 1;
    for (int round = 0; round < 6; round++) begin
      stimulus.zero_percent = 20 * round;
      stimulus.training_levels = (round % 2) == 1;
      run_cycles(1000);
    end

    // Every decision 0: D = -TARGET whatever the taps
    stimulus.zero_percent = 100;
    run_cycles(1000);
    require(zero_weight_count > 2000, "tap terms of zero weight");
    require(half_weight_count > 2000 && full_weight_count > 500, "tap terms of nonzero weight");
    end_test();
  endtask

  // I on half a phase LSB, held in COAST, with random taps that zero decisions leave unused
  task automatic test_coast_rounding();
    int targets[10] = '{1, -1, 3, -3, 5, -7, 255, -255, TARGET_MAX, -TARGET_MAX - 1};
    begin_test("coast_rounding", 23);
    config_value.freq_limit = TIMING_LIMIT_W'(FREQ_LIMIT_MAX);
    config_value.ki_acquire = TIMING_GAIN_W'(1);
    foreach (targets[index]) begin
      config_value.kp_acquire = TIMING_GAIN_W'(random_range(0, GAIN_MAX));
      config_value.target[0]  = TIMING_TARGET_W'(targets[index]);
      run_directed(TIMING_HOLD, 1, 0, random_range(0, CODES - 1), 1);

      // Hold until D = -TARGET reaches the update, two cycles behind the detector
      repeat (2) run_directed(TIMING_HOLD, 0, 0, 0, 1);
      run_directed(TIMING_ACQUIRE, 0, 0, 0, 1);
      repeat (20) run_directed(TIMING_COAST, 0, 0, 0, 1);
      repeat (3) run_directed(TIMING_HOLD, 0, 0, 0, 1);
    end

    // Integral gains above 8 leave any pattern in the low byte of I
    set_stimulus(RESIDUAL_LEVELS, 200, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.tap_style  = TAP_RANDOM;
    stimulus.run_length = 20;
    for (int round = 0; round < 20; round++) begin
      config_value = random_config();
      config_value.ki_acquire = TIMING_GAIN_W'(random_range(8, 20));
      config_value.ki_track = TIMING_GAIN_W'(random_range(8, 20));
      config_value.freq_limit = TIMING_LIMIT_W'(FREQ_LIMIT_MAX);
      run_cycles(500);
    end
    require(coast_tie_count >= 150, "COAST with I on half a phase LSB");
    require(freq_tie_count > coast_tie_count, "ACQUIRE and TRACK with I on half a phase LSB");
    end_test();
  endtask

  // Q at both extremes, alone and with the detector sum at its bound
  task automatic test_first_tap_extremes();
    begin_test("first_tap_extremes", 20);
    set_stimulus(RESIDUAL_ZERO, 0, MODE_RANDOM, TIMING_TRACK, 1, 1);
    stimulus.tap_style = TAP_EXTREME;
    stimulus.peak_decisions = 1;
    for (int round = 0; round < 8; round++) begin
      extreme_sign = (round % 2 == 0) ? 1 : -1;
      config_value = random_config();
      config_value.pairs = (round < 4) ? '1 : NUM_PAIRS'($urandom);
      run_cycles(300);
    end
    set_stimulus(RESIDUAL_EXTREME, 0, MODE_RANDOM, TIMING_TRACK, 1, 1);
    stimulus.tap_style = TAP_EXTREME;
    config_value = random_config();
    config_value.pairs = '1;
    config_value.scale[0] = TIMING_SCALE_W'(SCALE_MAX);
    config_value.scale[1] = TIMING_SCALE_W'(SCALE_MAX);
    for (int round = 0; round < 8; round++) begin
      extreme_sign = (round % 2 == 0) ? 1 : -1;
      config_value.target[0] = TIMING_TARGET_W'((round % 2 == 0) ? -TARGET_MAX - 1 : TARGET_MAX);
      config_value.target[1] = config_value.target[0];
      run_cycles(500);
    end
    require(tap_sum_high_count > 100 && tap_sum_low_count > 100, "Q at both extremes");
    require(detector_peak > 349000, "detector with Q near its bound");
    end_test();
  endtask

  // FREQ_LIMIT at 0, lowered under a running frequency, and changed in traffic
  task automatic test_freq_limit();
    longint magnitude;
    begin_test("freq_limit", 21);

    // Limit 0 holds I at zero and flags every nonzero update
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK);
    stimulus.tap_style = TAP_RANDOM;
    config_value = random_config();
    config_value.ki_acquire = TIMING_GAIN_W'(random_range(0, 6));
    config_value.ki_track = TIMING_GAIN_W'(random_range(0, 6));
    config_value.freq_limit = '0;
    run_cycles(1500);
    require(clamp_zero_count > 100, "clamps at limit 0");

    // Wind I up, lower the limit under it in hold and coast, then update toward and away from 0
    set_stimulus(RESIDUAL_ZERO, 0, MODE_FIXED, TIMING_ACQUIRE);
    for (int round = 0; round < 8; round++) begin
      config_value = default_config();
      config_value.freq_limit = TIMING_LIMIT_W'(FREQ_LIMIT_MAX);
      config_value.ki_acquire = TIMING_GAIN_W'(2);
      config_value.ki_track = TIMING_GAIN_W'(random_range(0, 6));
      config_value.target[0] = TIMING_TARGET_W'((round % 2 == 0) ? -30000 : 30000);
      stimulus.fixed_mode = TIMING_ACQUIRE;
      run_cycles(100);
      stimulus.fixed_mode = TIMING_HOLD;
      run_cycles(5);
      magnitude = (reference.freq < 0) ? -reference.freq : reference.freq;
      config_value.freq_limit = TIMING_LIMIT_W'(random_range(0, int'(magnitude / 256) - 1));
      stimulus.fixed_mode = TIMING_COAST;
      run_cycles(28);

      // Turn the target two cycles early, so that the first TRACK update already uses it
      if (round % 4 >= 2) config_value.target[0] = -config_value.target[0];
      run_cycles(2);
      stimulus.fixed_mode = TIMING_TRACK;
      run_cycles(50);
    end
    require(above_limit_count >= 8, "updates with |I| above a lowered limit");
    require(clamp_inward_count >= 2, "clamps of an update toward zero");

    // Limit changed every few cycles in traffic
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.tap_style = TAP_RANDOM;
    config_value = random_config();
    config_value.ki_acquire = TIMING_GAIN_W'(random_range(0, 4));
    config_value.ki_track = TIMING_GAIN_W'(random_range(0, 4));
    for (int burst = 0; burst < 500; burst++) begin
      config_value.freq_limit = TIMING_LIMIT_W'(random_range(0, 8192));
      run_cycles(random_range(1, 8));
    end
    require(clamp_high_count > 50 && clamp_low_count > 50, "frequency clamps at both limits");
    end_test();
  endtask

  task automatic test_mode_changes();
    begin_test("mode_changes", 14);
    set_stimulus(RESIDUAL_LEVELS, 200, MODE_RANDOM, TIMING_TRACK, 2, 2);
    config_value = random_config();
    run_cycles(3000);
    set_stimulus(RESIDUAL_LEVELS, 200, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.run_length = 5;
    run_cycles(3000);
    stimulus.run_length = 100;
    stimulus.random_config = 1;
    run_cycles(3000);
    foreach (mode_count[m]) require(mode_count[m] > 1000, "every mode");
    end_test();
  endtask

  task automatic test_reinit_load();
    begin_test("reinit_load", 15);
    set_stimulus(RESIDUAL_FULL, 0, MODE_RANDOM, TIMING_TRACK, 20, 20);
    config_value = random_config();
    run_cycles(4000);
    stimulus.reinit_percent = 50;
    stimulus.load_percent   = 50;
    run_cycles(1000);
    require(meet_count > 200, "reinitialization and load in one cycle");
    end_test();
  endtask

  // Phase stepping one code per cycle onto exact code boundaries, across the wrap both ways
  task automatic test_phase_wrap();
    begin_test("phase_wrap", 16);
    config_value.freq_limit = TIMING_LIMIT_W'(FREQ_LIMIT_MAX);
    config_value.pairs = '0;
    config_value.kp_acquire = '0;
    config_value.ki_acquire = TIMING_GAIN_W'(GAIN_MAX);

    // Step forward by one code, then backward
    for (int direction = 0; direction < 2; direction++) begin
      config_value.target[0] = TIMING_TARGET_W'((direction == 0) ? -256 : 256);
      run_directed(TIMING_HOLD, 1, 0, (direction == 0) ? 120 : 6);
      repeat (3) run_directed(TIMING_HOLD);
      repeat (300) run_directed(TIMING_ACQUIRE);
      repeat (5) run_directed(TIMING_HOLD);
    end

    // Build a frequency of a quarter code per cycle and coast across the wrap both ways
    config_value.kp_acquire = TIMING_GAIN_W'(GAIN_MAX);
    config_value.ki_acquire = '0;
    for (int direction = 0; direction < 2; direction++) begin
      config_value.target[0] = TIMING_TARGET_W'((direction == 0) ? -(CODE_STEP / 4) :
                                                (CODE_STEP / 4));
      run_directed(TIMING_HOLD, 1, 0, 64);
      repeat (2) run_directed(TIMING_HOLD);
      run_directed(TIMING_ACQUIRE);
      repeat (1200) run_directed(TIMING_COAST);
      repeat (3) run_directed(TIMING_HOLD);
    end

    // Jump the phase by 64 and 65 codes, the tie and the first backward gap
    for (int jump = 63; jump <= 66; jump++) begin
      run_directed(TIMING_HOLD, 0, 1, (reference.command + jump) % CODES);
      repeat (80) run_directed(TIMING_HOLD);
    end
    run_directed(TIMING_HOLD, 1, 0, 100);
    repeat (80) run_directed(TIMING_HOLD);
    run_directed(TIMING_HOLD, 0, 1, 10);
    repeat (80) run_directed(TIMING_HOLD);
    run_directed(TIMING_HOLD, 0, 1, 110);
    repeat (80) run_directed(TIMING_HOLD);

    require(slip_forward_count >= 4 && slip_backward_count >= 4, "slips both ways");
    require(exact_wrap_forward_count >= 3 && exact_wrap_backward_count >= 3,
            "phase landing exactly on the wrap");
    require(limit_count > 100, "slew-limited cycles");
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset_in_traffic", 17);
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.random_config = 1;
    for (int round = 0; round < 6; round++) begin
      run_cycles(random_range(50, 400));
      apply_reset(round % 3);
    end
    run_cycles(100);
    end_test();
  endtask

  // Nonzero targets in both symbol sets, so that a cleared D differs from -TARGET
  function automatic void random_targets(int low, int high);
    for (int set = 0; set < 2; set++) begin
      int value = random_range(low, high);
      config_value.target[set] = TIMING_TARGET_W'(($urandom_range(1, 0) == 0) ? value : -value);
    end
  endfunction

  // Short ACQUIRE and TRACK bursts between HOLD and COAST runs
  task automatic test_mode_entries();
    begin_test("mode_entries", 24);
    set_stimulus(RESIDUAL_LEVELS, 200, MODE_BURSTS);
    stimulus.tap_style  = TAP_RANDOM;
    stimulus.run_length = 4;
    random_targets(100, 3000);
    run_cycles(3000);

    // Random gains and limits as well
    stimulus.random_config = 1;
    run_cycles(3000);

    // Single-cycle bursts, so that the second update comes from a new entry
    stimulus.random_config = 0;
    stimulus.run_length = 1;
    config_value = default_config();
    random_targets(100, 3000);
    run_cycles(2000);
    require(entry_hold_count > 300 && entry_coast_count > 300,
            "first updates after HOLD and after COAST");
    require(second_update_count > 200 && exit_count > 600, "second updates and exits");
    end_test();
  endtask

  // Reinitialization and reset after a lock, with TARGET nonzero and the loop running on
  task automatic test_cleared_pipeline();
    int phase_init;
    timing_mode_e mode;
    begin_test("cleared_pipeline", 25);
    for (int round = 0; round < 12; round++) begin
      config_value = default_config();
      config_value.freq_limit = TIMING_LIMIT_W'(FREQ_LIMIT_MAX);
      random_targets(500, 20000);

      // Run into lock on levels with noise
      set_stimulus(RESIDUAL_LEVELS, 64, MODE_FIXED, TIMING_ACQUIRE);
      stimulus.training_levels = round % 2;
      run_cycles(200);
      stimulus.fixed_mode = TIMING_TRACK;
      run_cycles(100);
      mode = (round % 4 < 2) ? TIMING_ACQUIRE : TIMING_TRACK;

      // Reset on rounds 2, 5, 8 and 11: PHI and I stay 0 over the two updates after it
      if (round % 3 == 2) begin
        apply_reset(round % 2);
        run_override(mode);
        run_override(mode);
        check_state("two updates after a reset", 0, 0);
        run_cycles(50);
        continue;
      end

      // Reinitialization, then two updates that keep PHASE and I = 0
      run_override(mode, 1, round % 4 == 3);
      phase_init = phase_init_in;
      run_override(mode);
      run_override((round % 2 == 0) ? TIMING_ACQUIRE : TIMING_TRACK);
      check_state("two updates after a reinitialization", longint'(phase_init) << TIMING_FRAC, 0);
      run_cycles(50);

      // Reinitialization with an AFE load in the next cycle
      run_override(mode, 1);
      run_override(mode, 0, 1);
      phase_init = phase_init_in;
      run_override(mode);
      check_state("a load after a reinitialization", longint'(phase_init) << TIMING_FRAC, 0);
      run_cycles(50);
    end
    require(cleared_reinit_count >= 32 && cleared_reset_count >= 8,
            "updates on cleared registers after reinitializations and resets");
    end_test();
  endtask

  // SCALE, TARGET and the symbol set changed in the cycle in which D is formed
  task automatic test_settings_change();
    begin_test("settings_change", 26);
    set_stimulus(RESIDUAL_LEVELS, 100, MODE_RUNS, TIMING_TRACK);
    stimulus.tap_style = TAP_RANDOM;
    stimulus.settings_change = 1;
    run_cycles(3000);

    // Symbol set alone, with its own scale and target
    stimulus.settings_change = 0;
    config_value.scale[0] = TIMING_SCALE_W'(16);
    config_value.scale[1] = TIMING_SCALE_W'(SCALE_MAX);
    config_value.target[0] = TIMING_TARGET_W'(-500);
    config_value.target[1] = TIMING_TARGET_W'(700);
    run_cycles(2000);
    require(settings_count > 3000, "D changed by the settings of its own cycle");
    end_test();
  endtask

  // AFE loads in traffic, on a running loop and on cleared registers
  task automatic test_load_pipeline();
    int phase_init;
    begin_test("load_pipeline", 27);
    set_stimulus(RESIDUAL_LEVELS, 100, MODE_BURSTS, TIMING_TRACK, 3, 15);
    stimulus.tap_style  = TAP_RANDOM;
    stimulus.run_length = 20;
    random_targets(100, 5000);
    run_cycles(4000);

    // Loads in the two cycles after a reinitialization and after an entry from HOLD
    set_stimulus(RESIDUAL_LEVELS, 100, MODE_FIXED, TIMING_TRACK);
    for (int round = 0; round < 20; round++) begin
      run_override(TIMING_TRACK, 1);
      run_override(TIMING_TRACK, 0, 1);
      phase_init = phase_init_in;
      run_override(TIMING_TRACK, 0, round % 2);
      if (round % 2 == 1) phase_init = phase_init_in;
      check_state("loads on cleared registers", longint'(phase_init) << TIMING_FRAC, 0);
      run_cycles(10);
      repeat (3) run_override(TIMING_HOLD);
      run_override(TIMING_ACQUIRE, 0, 1);
      run_override(TIMING_ACQUIRE, 0, 1);
      run_cycles(10);
    end
    require(load_running_count > 200, "loads on a running loop");
    require(load_cleared_count >= 30, "loads on cleared registers");
    end_test();
  endtask

  // TIMING_PAIRS changed in traffic, seen by the sums of its own cycle
  task automatic test_mask_change();
    begin_test("mask_change", 28);
    set_stimulus(RESIDUAL_LEVELS, 100, MODE_RUNS, TIMING_TRACK);
    stimulus.tap_style   = TAP_RANDOM;
    stimulus.mask_change = 1;
    random_targets(0, 2000);
    run_cycles(3000);
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK);
    stimulus.tap_style   = TAP_STEADY;
    stimulus.mask_change = 1;
    run_cycles(2000);
    require(mask_count > 1500, "sums changed by the mask of their own cycle");
    end_test();
  endtask

  // Loop registers and the clamp flag after the next rising edge, against values worked out from
  // the specification
  task automatic check_clear(string what, longint phase_expected, longint freq_expected,
                             bit clamp_expected);
    @(posedge clk);
    #1;
    compare({what, ": tr_reg_phase"}, phase_expected, longint'(tr_reg_phase));
    compare({what, ": tr_reg_freq"}, freq_expected, longint'(tr_reg_freq));
    compare({what, ": tr_reg_freq_clamp"}, longint'(clamp_expected), longint'(tr_reg_freq_clamp));
  endtask

  function automatic longint phase_plus(longint phase, longint step);
    return (phase + step + bgt_timing_ref::PHASE_TURN) % bgt_timing_ref::PHASE_TURN;
  endfunction

  // Windup clears on a clamped frequency in every mode, with a reinitialization and with a load.
  // Zero decisions give D = -TARGET = 1000, so ACQUIRE adds rnde(256000, 5) = 8000 to I and
  // rnde(256000, 4) = 16000 to the phase, TRACK 2000 to the phase, and I clamps at 256 * 100.
  task automatic test_freq_clear_directed();
    localparam int LIMIT = 100;
    localparam longint FREQ_CLAMPED = 256 * LIMIT;
    localparam longint PHASE_ACQUIRE = 16000;
    localparam longint PHASE_TRACK = 2000;
    timing_mode_e modes[4] = '{TIMING_ACQUIRE, TIMING_TRACK, TIMING_COAST, TIMING_HOLD};
    longint steps[4] = '{
        FREQ_CLAMPED / 256 + PHASE_ACQUIRE,
        FREQ_CLAMPED / 256 + PHASE_TRACK,
        FREQ_CLAMPED / 256,
        0
    };
    longint phase;
    int phase_init;
    begin_test("freq_clear_directed", 29);
    config_value.freq_limit = TIMING_LIMIT_W'(LIMIT);
    config_value.target[0]  = TIMING_TARGET_W'(-1000);
    run_directed(TIMING_HOLD, 1, 0, random_range(0, CODES - 1), 1);
    repeat (2) run_directed(TIMING_HOLD, 0, 0, 0, 1);

    for (int round = 0; round < 8; round++) begin
      // Wind I into its clamp on a steady D
      repeat (8) run_directed(TIMING_ACQUIRE, 0, 0, 0, 1);

      // Clear in each mode; the phase takes the update of that mode, the clamp is still flagged
      run_directed(modes[round%4], 0, 0, 0, 1, 1);
      phase = longint'(tr_reg_phase);
      phase = phase_plus(phase, steps[round%4]);
      check_clear($sformatf("clear in mode %0d", modes[round%4]), phase, 0,
                  modes[round%4] == TIMING_ACQUIRE || modes[round%4] == TIMING_TRACK);

      // The next two updates use the cleared D = 0, the third one D = 1000 again
      repeat (2) run_directed(TIMING_ACQUIRE, 0, 0, 0, 1);
      check_clear("two updates after a clear", phase, 0, 0);
      run_directed(TIMING_ACQUIRE, 0, 0, 0, 1);
      check_clear("third update after a clear", phase_plus(phase, PHASE_ACQUIRE), 8000, 0);

      // Clear with a reinitialization (round 4 on also with a load), which sets the phase
      repeat (8) run_directed(TIMING_ACQUIRE, 0, 0, 0, 1);
      phase_init = random_range(0, CODES - 1);
      run_directed(TIMING_ACQUIRE, 1, round >= 4, phase_init, 1, 1);
      check_clear("clear with a reinitialization", longint'(phase_init) << TIMING_FRAC, 0, 1);
      repeat (2) run_directed(TIMING_TRACK, 0, 0, 0, 1);
      check_clear("two updates after a clear with a reinitialization",
                  longint'(phase_init) << TIMING_FRAC, 0, 0);

      // Clear with a load, which keeps the loaded phase over the two updates on D = 0
      repeat (8) run_directed(TIMING_ACQUIRE, 0, 0, 0, 1);
      phase_init = random_range(0, CODES - 1);
      run_directed(TIMING_ACQUIRE, 0, 1, phase_init, 1, 1);
      check_clear("clear with a load", longint'(phase_init) << TIMING_FRAC, 0, 1);
      repeat (2) run_directed(TIMING_ACQUIRE, 0, 0, 0, 1);
      check_clear("two updates after a clear with a load", longint'(phase_init) << TIMING_FRAC, 0,
                  0);
    end
    require(clear_count == 24 && clear_reinit_count == 8 && clear_load_count == 12,
            "clears alone, with a reinitialization and with a load");
    foreach (clear_mode_count[m]) require(clear_mode_count[m] >= 2, "clears in every mode");
    require(clear_clamp_count == 20, "clears on a clamping update");
    end_test();
  endtask

  // Windup clears in random traffic, among reinitializations, loads and frequency clamps
  task automatic test_freq_clear_random();
    begin_test("freq_clear_random", 30);
    set_stimulus(RESIDUAL_LEVELS, 200, MODE_RUNS, TIMING_TRACK, 2, 2);
    stimulus.tap_style = TAP_RANDOM;
    stimulus.random_config = 1;
    stimulus.run_length = 20;
    stimulus.clear_percent = 3;
    random_targets(100, 5000);
    run_cycles(4000);

    // A steady target with small integral gains drives I into both clamps between clears
    set_stimulus(RESIDUAL_FULL, 0, MODE_RUNS, TIMING_TRACK, 1, 1);
    stimulus.run_length = 300;
    stimulus.clear_percent = 1;
    for (int round = 0; round < 4; round++) begin
      config_value = random_config();
      config_value.ki_acquire = TIMING_GAIN_W'(round % 3);
      config_value.ki_track = TIMING_GAIN_W'(round % 2);
      config_value.target[0] = TIMING_TARGET_W'((round % 2 == 0) ? -20000 : 20000);
      config_value.target[1] = config_value.target[0];
      run_cycles(2000);
    end

    // Clears, reinitializations and loads in a third of the cycles, often together
    set_stimulus(RESIDUAL_LEVELS, 200, MODE_RANDOM, TIMING_TRACK, 30, 30);
    stimulus.clear_percent = 30;
    config_value = random_config();
    random_targets(100, 5000);
    run_cycles(2000);
    require(clear_count > 600, "windup clears");
    foreach (clear_mode_count[m]) require(clear_mode_count[m] > 50, "clears in every mode");
    require(clear_reinit_count > 100 && clear_load_count > 100,
            "clears with a reinitialization and with a load");
    require(clear_clamp_count > 20, "clears on a clamping update");
    require(cleared_clear_count > 300, "updates on registers cleared by a windup clear");
    end_test();
  endtask

  initial begin
    $display("bgt_timing_tb: start");
    test_power_up();
    test_track_levels();
    test_random_full();
    test_detector_extremes();
    test_mode_changes();
    test_reinit_load();
    test_freq_clamp();
    test_first_tap_random();
    test_first_tap_extremes();
    test_freq_limit();
    test_tap_weights();
    test_coast_rounding();
    test_phase_wrap();
    test_reset_in_traffic();
    test_mode_entries();
    test_cleared_pipeline();
    test_settings_change();
    test_load_pipeline();
    test_mask_change();
    test_freq_clear_directed();
    test_freq_clear_random();
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
