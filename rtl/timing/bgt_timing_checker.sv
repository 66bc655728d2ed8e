// Timing recovery checker

module bgt_timing_checker
  import bgt_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input soft_symbol_t   [     NUM_PAIRS-1:0][LANES-1:0] pair_tr_residual,
    input pam_code_t      [     NUM_PAIRS-1:0][LANES-1:0] pair_tr_decision,
    input dfe_tap_t       [     NUM_PAIRS-1:0]            pair_tr_first_tap,
    input ffe_tap_t       [     NUM_PAIRS-1:0]            pair_tr_precursor_tap,
    input ffe_tap_t       [     NUM_PAIRS-1:0]            pair_tr_postcursor_tap,
    input logic                                           top_tr_training,
    input timing_mode_e                                   seq_tr_mode,
    input logic                                           seq_tr_reinit,
    input logic                                           seq_tr_windup_clear,
    input timing_config_t                                 reg_tr_config,
    input afe_phase_t                                     reg_tr_phase_init,
    input logic                                           reg_tr_phase_load,
    input afe_phase_t                                     tr_top_phase,
    input logic           [TIMING_PHASE_W-1:0]            tr_reg_phase,
    input logic signed    [ TIMING_FREQ_W-1:0]            tr_reg_freq,
    input logic                                           tr_reg_slip_forward,
    input logic                                           tr_reg_slip_backward,
    input logic                                           tr_reg_limit,
    input logic                                           tr_reg_freq_clamp,
    input logic signed    [DETECTOR_SUM_W-1:0]            detector_scale_sum,
    input logic signed    [DETECTOR_SUM_W-1:0]            detector_scale_sum_s1,
    input logic signed    [    DETECTOR_W-1:0]            detector_loop_error,
    input logic signed    [    DETECTOR_W-1:0]            detector_loop_error_s2
);

  localparam longint FREQ_MAX = (64'sd1 << (TIMING_FREQ_W - 1)) - 1;
  localparam longint DETECTOR_BOUND = 64'sd1 << (DETECTOR_W - 1);
  localparam longint SUM_BOUND = 64'sd1 << (DETECTOR_SUM_W - 1);
  localparam longint SCALED_BOUND = 64'sd1 << (DETECTOR_SCALED_W - 1);
  localparam longint TAP_BOUND = 64'sd1 << (DETECTOR_TAP_W - 1);
  localparam longint TAP_SUM_BOUND = 64'sd1 << (DETECTOR_TAP_SUM_W - 1);
  localparam afe_phase_t PHASE_LAST = '1;
  localparam int HALF_TURN = 1 << (AFE_PHASE_W - 1);
  localparam int TURN_W = 8;
  localparam int POSITION_W = TURN_W + AFE_PHASE_W;
  localparam int SETTLE_W = $clog2(HALF_TURN + 1);

  soft_symbol_t [NUM_PAIRS-1:0] residual_last;
  pam_code_t [NUM_PAIRS-1:0] decision_last;
  longint detector_sum;
  longint tap_term[NUM_PAIRS];
  longint tap_sum;
  longint difference_expected;
  longint difference_held;
  logic difference_valid;
  longint scaled_expected;
  longint detector_expected;
  longint detector_held;
  longint freq_limit;
  afe_phase_t phase_last;
  afe_phase_t phase_step;
  int loop_kp;
  int loop_ki;
  longint freq_expected;
  longint freq_run_expected;
  longint freq_still_expected;
  logic freq_clamp_expected;
  logic [TIMING_PHASE_W-1:0] phase_expected;
  logic [TIMING_PHASE_W-1:0] phase_coast_expected;
  afe_phase_t phase_gap;
  logic [TIMING_PHASE_W-1:0] phase_init;
  afe_phase_t phase_target;
  afe_phase_t target_last;
  afe_phase_t distance;
  logic history_valid;
  logic target_stable;
  logic [SETTLE_W-1:0] settle_cycles;
  logic [TURN_W-1:0] turns;
  logic [TURN_W-1:0] turns_now;
  logic [POSITION_W-1:0] position;
  logic [POSITION_W-1:0] position_now;

  // Keep the odd symbol of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_last <= '0;
      decision_last <= '0;
    end else begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        residual_last[p] <= pair_tr_residual[p][LANES-1];
        decision_last[p] <= pair_tr_decision[p][LANES-1];
      end
    end
  end

  // Recompute the detector output with integers
  always_comb begin
    detector_sum = 0;
    tap_sum = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      tap_term[p] = longint'(pair_tr_first_tap[p]) - longint'(pair_tr_precursor_tap[p]) +
          longint'(pair_tr_postcursor_tap[p]);
      if (reg_tr_config.pairs[p]) begin
        detector_sum += longint'(pair_tr_residual[p][0]) * longint'(decision_last[p]) -
            longint'(residual_last[p]) * longint'(pair_tr_decision[p][0]);
        detector_sum += longint'(pair_tr_residual[p][1]) * longint'(pair_tr_decision[p][0]) -
            longint'(pair_tr_residual[p][0]) * longint'(pair_tr_decision[p][1]);
        tap_sum += tap_term[p] * (longint'(decision_last[p]) * longint'(decision_last[p]) +
            longint'(pair_tr_decision[p][0]) * longint'(pair_tr_decision[p][0]));
      end
    end
    difference_expected = 8 * detector_sum - tap_sum;
  end

  // Scale the sum of the previous cycle with the symbol set of this cycle
  always_comb begin
    scaled_expected = difference_held * longint'(reg_tr_config.scale[top_tr_training]);
    detector_expected = (scaled_expected >>> TIMING_SCALE_SHIFT) -
        longint'($signed(reg_tr_config.target[top_tr_training]));
    if (!difference_valid) begin
      detector_expected = 0;
    end
  end

  // Hold the sum and D one cycle each, cleared with the loop and by a windup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      difference_held <= 0;
      difference_valid <= 1'b0;
      detector_held <= 0;
    end else if (seq_tr_reinit || seq_tr_windup_clear) begin
      difference_held <= 0;
      difference_valid <= 1'b0;
      detector_held <= 0;
    end else begin
      difference_held <= difference_expected;
      difference_valid <= 1'b1;
      detector_held <= detector_expected;
    end
  end

  assign freq_limit = longint'(reg_tr_config.freq_limit) <<< TIMING_FREQ_FRAC;

  // Round to nearest even
  function automatic longint round_even(longint value, int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (64'sd1 <<< (shift - 1)) - 1 + ((value >>> shift) & 1)) >>> shift;
  endfunction

  // Compute the loop update of a running loop
  always_comb begin
    longint freq_sum;
    if (seq_tr_mode == TIMING_ACQUIRE) begin
      loop_kp = int'(reg_tr_config.kp_acquire);
      loop_ki = int'(reg_tr_config.ki_acquire);
    end else begin
      loop_kp = int'(reg_tr_config.kp_track);
      loop_ki = int'(reg_tr_config.ki_track);
    end
    freq_sum = longint'(tr_reg_freq) + round_even(detector_held * 256, loop_ki);
    freq_expected = (freq_sum > freq_limit) ? freq_limit : (freq_sum < -freq_limit) ? -freq_limit :
        freq_sum;
    freq_clamp_expected = (freq_sum != freq_expected);
    phase_coast_expected = TIMING_PHASE_W
        '(longint'(tr_reg_phase) + round_even(longint'(tr_reg_freq), TIMING_FREQ_FRAC));
    phase_expected = phase_coast_expected +
        TIMING_PHASE_W'(round_even(detector_held * 256, loop_kp));
  end

  // Take I to 0 on a windup, in place of its update or hold
  assign freq_run_expected   = seq_tr_windup_clear ? 0 : freq_expected;
  assign freq_still_expected = seq_tr_windup_clear ? 0 : longint'(tr_reg_freq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_last <= '0;
    end else begin
      phase_last <= tr_top_phase;
    end
  end

  assign phase_step = tr_top_phase - phase_last;
  assign phase_target = tr_reg_phase[TIMING_PHASE_W-1-:AFE_PHASE_W];
  assign phase_gap = phase_target - tr_top_phase;
  assign phase_init = {reg_tr_phase_init, TIMING_FRAC'(0)};

  // Unwrap the command and count the slips into whole turns
  assign turns_now = turns + TURN_W'(tr_reg_slip_forward) - TURN_W'(tr_reg_slip_backward);
  assign position_now = position + POSITION_W'(signed'(phase_step));

  // Count the cycles for which the integer phase has not moved
  assign target_stable = history_valid && (phase_target == target_last);
  assign distance = (phase_gap > afe_phase_t'(HALF_TURN)) ? -phase_gap : phase_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid <= 1'b0;
      target_last <= '0;
      settle_cycles <= '0;
      turns <= '0;
      position <= '0;
    end else begin
      history_valid <= 1'b1;
      target_last <= phase_target;
      turns <= turns_now;
      position <= position_now;
      if (!target_stable) begin
        settle_cycles <= '0;
      end else if (settle_cycles < SETTLE_W'(HALF_TURN)) begin
        settle_cycles <= settle_cycles + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check the inputs and the detector
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      a_decision_level :
      assert property (pair_tr_decision[p][l] >= -3'sd2 && pair_tr_decision[p][l] <= 3'sd2);
    end
  end

  // Keep T, Q, 8 * Z - Q, its product with SCALE and D inside their widths
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_tap
    a_tap_term_bound :
    assert property (tap_term[p] < TAP_BOUND && tap_term[p] >= -TAP_BOUND);
  end

  a_tap_sum_bound :
  assert property (tap_sum < TAP_SUM_BOUND && tap_sum >= -TAP_SUM_BOUND);

  a_difference_bound :
  assert property (difference_expected < SUM_BOUND && difference_expected >= -SUM_BOUND);

  a_difference_value :
  assert property (longint'(detector_scale_sum) == difference_expected);

  a_difference_held :
  assert property (longint'(detector_scale_sum_s1) == difference_held);

  a_scaled_bound :
  assert property (scaled_expected < SCALED_BOUND && scaled_expected >= -SCALED_BOUND);

  a_detector_bound :
  assert property (detector_expected < DETECTOR_BOUND && detector_expected >= -DETECTOR_BOUND);

  a_detector_value :
  assert property (longint'(detector_loop_error) == detector_expected);

  a_detector_held :
  assert property (longint'(detector_loop_error_s2) == detector_held);

  // Clear both detector registers with the loop, and use D = 0 in the two updates after it
  a_detector_reinit :
  assert property (seq_tr_reinit |=> detector_scale_sum_s1 == '0 && detector_loop_error_s2 == '0);

  a_detector_reinit_next :
  assert property (seq_tr_reinit ##1 !seq_tr_reinit |=> detector_loop_error_s2 == '0);

  // Clear both detector registers on a windup, so the two updates after it use D = 0 as well
  a_detector_windup :
  assert property (seq_tr_windup_clear |=> detector_scale_sum_s1 == '0
      && detector_loop_error_s2 == '0);

  a_detector_windup_next :
  assert property (seq_tr_windup_clear ##1 !seq_tr_reinit && !seq_tr_windup_clear |=>
      detector_loop_error_s2 == '0);

  // Keep the frequency inside its clamp
  a_freq_range :
  assert property (longint'(tr_reg_freq) <= FREQ_MAX && longint'(tr_reg_freq) >= -FREQ_MAX);

  // Bring the frequency inside FREQ_LIMIT with every update
  // A limit lowered at the end of the update cycle is met only by the next update.
  a_freq_limit_used :
  assert property ((seq_tr_mode == TIMING_ACQUIRE || seq_tr_mode == TIMING_TRACK) |=>
                   longint'(tr_reg_freq) <= $past(
      freq_limit
  ) && longint'(tr_reg_freq) >= -$past(
      freq_limit
  ));

  a_freq_limit :
  assert property ((seq_tr_mode == TIMING_ACQUIRE || seq_tr_mode == TIMING_TRACK) |=>
                   freq_limit < $past(
      freq_limit
  ) || (longint'(tr_reg_freq) <= freq_limit && longint'(tr_reg_freq) >= -freq_limit));

  // Move the command by at most one code
  a_command_step :
  assert property (phase_step == '0 || phase_step == afe_phase_t'(1) || phase_step == PHASE_LAST);

  // Step toward the phase and flag the limit and slips
  a_command_toward :
  assert property (phase_gap != '0 |=> tr_top_phase != $past(tr_top_phase));

  a_command_still :
  assert property (phase_gap == '0 |=> $stable(tr_top_phase));

  a_command_up :
  assert property (phase_gap != '0 && phase_gap <= afe_phase_t'(HALF_TURN) |=>
                   phase_step == afe_phase_t'(1));

  a_command_down :
  assert property (phase_gap > afe_phase_t'(HALF_TURN) |=> phase_step == PHASE_LAST);

  // Count every wrap as one slip
  a_slip_turns :
  assert property (position_now == {turns_now, tr_top_phase});

  // Close the distance to a held phase by one code in every cycle
  a_settle :
  assert property (!target_stable || phase_gap == '0 ||
                   int'(distance) + int'(settle_cycles) < HALF_TURN);

  a_limit_event :
  assert property (tr_reg_limit == $past(
      phase_gap != '0 && phase_gap != afe_phase_t'(1) && phase_gap != PHASE_LAST
  ));

  a_slip_forward :
  assert property (tr_reg_slip_forward == ($past(
      tr_top_phase
  ) == PHASE_LAST && tr_top_phase == '0));

  a_slip_backward :
  assert property (tr_reg_slip_backward == ($past(
      tr_top_phase
  ) == '0 && tr_top_phase == PHASE_LAST));

  // Apply the reinitialization, the load and the hold
  a_reinit :
  assert property (seq_tr_reinit |=> tr_reg_phase == $past(phase_init) && tr_reg_freq == '0);

  a_load :
  assert property (!seq_tr_reinit && reg_tr_phase_load |=> tr_reg_phase == $past(phase_init));

  a_load_freq :
  assert property (!seq_tr_reinit && reg_tr_phase_load &&
                   (seq_tr_mode == TIMING_ACQUIRE || seq_tr_mode == TIMING_TRACK) |=>
                   longint'(tr_reg_freq) == $past(
      freq_run_expected
  ));

  a_load_still :
  assert property (!seq_tr_reinit && reg_tr_phase_load &&
                   (seq_tr_mode == TIMING_HOLD || seq_tr_mode == TIMING_COAST) |=>
                   longint'(tr_reg_freq) == $past(
      freq_still_expected
  ));

  a_hold :
  assert property (!seq_tr_reinit && !reg_tr_phase_load && seq_tr_mode == TIMING_HOLD |=> $stable(
      tr_reg_phase
  ) && longint'(tr_reg_freq) == $past(
      freq_still_expected
  ));

  a_coast :
  assert property (!seq_tr_reinit && !reg_tr_phase_load && seq_tr_mode == TIMING_COAST |=>
                   tr_reg_phase == $past(
      phase_coast_expected
  ) && longint'(tr_reg_freq) == $past(
      freq_still_expected
  ));

  a_track :
  assert property (!seq_tr_reinit && !reg_tr_phase_load &&
                   (seq_tr_mode == TIMING_ACQUIRE || seq_tr_mode == TIMING_TRACK) |=>
                   tr_reg_phase == $past(
      phase_expected
  ) && longint'(tr_reg_freq) == $past(
      freq_run_expected
  ));

  // Clear I on a windup in every mode
  a_windup_freq :
  assert property (seq_tr_windup_clear |=> tr_reg_freq == '0);

  // Count a clamp only from a running loop
  // The cycle before reset release still counts nothing, because the flag is held in reset
  // while the limit may already be low enough to clamp.
  a_freq_clamp :
  assert property (tr_reg_freq_clamp == $past(
      rst_n && (seq_tr_mode == TIMING_ACQUIRE || seq_tr_mode == TIMING_TRACK) && freq_clamp_expected
  ));

endmodule

bind bgt_timing bgt_timing_checker u_timing_checker (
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
    .tr_reg_freq_clamp     (tr_reg_freq_clamp),
    .detector_scale_sum    (detector_scale_sum),
    .detector_scale_sum_s1 (detector_scale_sum_s1),
    .detector_loop_error   (detector_loop_error),
    .detector_loop_error_s2(detector_loop_error_s2)
);
