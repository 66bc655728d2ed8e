// Timing recovery

module bgt_timing
  import bgt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  soft_symbol_t   [     NUM_PAIRS-1:0][LANES-1:0] pair_tr_residual,
    input  pam_code_t      [     NUM_PAIRS-1:0][LANES-1:0] pair_tr_decision,
    input  dfe_tap_t       [     NUM_PAIRS-1:0]            pair_tr_first_tap,
    input  ffe_tap_t       [     NUM_PAIRS-1:0]            pair_tr_precursor_tap,
    input  ffe_tap_t       [     NUM_PAIRS-1:0]            pair_tr_postcursor_tap,
    input  logic                                           top_tr_training,
    input  timing_mode_e                                   seq_tr_mode,
    input  logic                                           seq_tr_reinit,
    input  logic                                           seq_tr_windup_clear,
    input  timing_config_t                                 reg_tr_config,
    input  afe_phase_t                                     reg_tr_phase_init,
    input  logic                                           reg_tr_phase_load,
    output afe_phase_t                                     tr_top_phase,
    output logic           [TIMING_PHASE_W-1:0]            tr_reg_phase,
    output logic signed    [ TIMING_FREQ_W-1:0]            tr_reg_freq,
    output logic                                           tr_reg_slip_forward,
    output logic                                           tr_reg_slip_backward,
    output logic                                           tr_reg_limit,
    output logic                                           tr_reg_freq_clamp
);

  localparam int TERM_W = SOFT_W + CODE_W;
  localparam int TERM_SHIFT = 3;
  localparam int LOOP_STEP_SHIFT = 8;
  localparam int LOOP_STEP_W = DETECTOR_W + LOOP_STEP_SHIFT;
  localparam int FREQ_SUM_W = TIMING_FREQ_W + 1;
  localparam int FREQ_EXCESS_W = FREQ_SUM_W + 1;
  localparam int HALF_TURN = 1 << (AFE_PHASE_W - 1);

  localparam afe_phase_t PHASE_LAST = '1;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [FREQ_SUM_W-1:0] freq_sum_t;
  typedef logic signed [FREQ_EXCESS_W-1:0] freq_excess_t;
  typedef logic signed [DETECTOR_SUM_W-1:0] detector_sum_t;
  typedef logic signed [DETECTOR_W-1:0] detector_t;
  typedef logic signed [LOOP_STEP_W-1:0] loop_step_t;
  typedef logic [TIMING_PHASE_W-1:0] loop_phase_t;

  localparam int ROUND_SHIFT_W = $clog2(LOOP_STEP_W + 1);

  typedef struct packed {
    loop_step_t floor;
    logic       up;
  } loop_round_t;
  typedef logic signed [TIMING_FREQ_W-1:0] loop_freq_t;

  // Taps of T in the order d[1], c[P-1], c[P+1]
  localparam int TAP_TERMS = 3;
  localparam logic [TAP_TERMS-1:0] TAP_MINUS = 3'b101;

  soft_symbol_t [NUM_PAIRS-1:0] pair_tr_residual_s1;
  pam_code_t [NUM_PAIRS-1:0] pair_tr_decision_s1;

  term_t [NUM_PAIRS-1:0][LANES-1:0][1:0] detector_sum_term;
  logic [NUM_PAIRS-1:0][LANES-1:0][1:0] detector_sum_carry;
  detector_sum_t [NUM_PAIRS-1:0][TAP_TERMS-1:0] detector_tap_value;
  detector_sum_t [NUM_PAIRS-1:0][1:0][TAP_TERMS-1:0] detector_tap_term;
  logic [NUM_PAIRS-1:0][1:0][TAP_TERMS-1:0] detector_tap_carry;
  detector_sum_t detector_scale_sum;
  detector_sum_t detector_scale_sum_s1;
  logic detector_scale_valid_s1;
  // The scaled sum keeps its bits above the scale fraction only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DETECTOR_SCALED_W-1:0] detector_error_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  detector_t detector_loop_error;
  detector_t detector_loop_error_s2;
  logic detector_load;
  logic detector_clear;
  logic [TIMING_SCALE_W-1:0] set_scale;
  logic signed [TIMING_TARGET_W-1:0] set_target;

  logic loop_active;
  logic loop_acquire;
  logic [TIMING_GAIN_W-1:0] loop_kp;
  logic [TIMING_GAIN_W-1:0] loop_ki;
  loop_step_t loop_step_error;
  loop_step_t loop_integral_floor;
  logic loop_integral_up;
  // Only the bits below one turn of codes reach the phase.
  /* verilator lint_off UNUSEDSIGNAL */
  loop_step_t loop_proportional_floor;
  loop_freq_t loop_freq_floor;
  /* verilator lint_on UNUSEDSIGNAL */
  logic loop_proportional_up;
  logic loop_freq_up;
  freq_sum_t loop_freq_limit;
  freq_sum_t loop_freq_high_offset;
  freq_sum_t loop_freq_low_offset;
  freq_excess_t loop_freq_high_excess;
  freq_excess_t loop_freq_low_excess;
  logic loop_freq_high;
  logic loop_freq_low;
  freq_sum_t loop_freq_sum;
  loop_freq_t loop_freq_clamped;
  logic loop_freq_clamp;
  loop_phase_t loop_phase_coast;
  loop_phase_t loop_phase_track;
  loop_phase_t loop_phase_init;
  loop_phase_t loop_phase_next;
  loop_freq_t loop_freq_next;
  logic loop_phase_enable;
  logic loop_freq_enable;

  afe_phase_t command_gap;
  logic command_up;
  logic command_down;
  logic command_limit;
  logic command_slip_forward;
  logic command_slip_backward;

  // Hold the odd symbol of every pair for the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_tr_residual_s1 <= '0;
      pair_tr_decision_s1 <= '0;
    end else begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        pair_tr_residual_s1[p] <= pair_tr_residual[p][LANES-1];
        pair_tr_decision_s1[p] <= pair_tr_decision[p][LANES-1];
      end
    end
  end

  // Select r or 2r by the magnitude of a and invert it when the term is subtracted
  // The increment that completes the negation is added as a separate bit, so the whole sum
  // maps onto one carry-save tree.
  function automatic term_t select_term(soft_symbol_t residual, pam_code_t decision, logic minus,
                                        logic selected);
    term_t magnitude;
    case (decision)
      3'sd1, -3'sd1: magnitude = term_t'(residual);
      3'sd2, -3'sd2: magnitude = term_t'(residual) <<< 1;
      default:       magnitude = '0;
    endcase
    if (!selected) begin
      return '0;
    end
    return (decision[CODE_W-1] ^ minus) ? ~magnitude : magnitude;
  endfunction

  function automatic logic select_carry(pam_code_t decision, logic minus, logic selected);
    return selected && (decision[CODE_W-1] ^ minus);
  endfunction

  // Weigh a tap by a**2, a shift by 0 or 2, and invert it when it is subtracted
  function automatic detector_sum_t weigh_tap(detector_sum_t tap, pam_code_t decision, logic minus,
                                              logic selected);
    detector_sum_t weighted;
    case (decision)
      3'sd1, -3'sd1: weighted = tap;
      3'sd2, -3'sd2: weighted = tap <<< 2;
      default:       weighted = '0;
    endcase
    if (!selected) begin
      return '0;
    end
    return minus ? ~weighted : weighted;
  endfunction

  // Round to nearest even by a variable shift
  // The rounding is kept in this module, because a submodule on the loop path would be mapped
  // against the full clock period on each side of its boundary. The increment is returned as a
  // bit, so the caller folds it into its own adder.
  function automatic loop_round_t round_step(loop_step_t value, logic [TIMING_GAIN_W-1:0] shift);
    logic [ROUND_SHIFT_W-1:0] limited;
    logic signed [LOOP_STEP_W:0] extended;
    logic [LOOP_STEP_W:0] below_half_mask;
    logic half;
    logic odd;
    loop_round_t result;
    limited = (32'(shift) > LOOP_STEP_W) ? ROUND_SHIFT_W'(LOOP_STEP_W) : ROUND_SHIFT_W'(shift);
    extended = (LOOP_STEP_W + 1)'(value);
    below_half_mask = ~({(LOOP_STEP_W + 1) {1'b1}} << limited) >> 1;
    half = (limited == '0) ? 1'b0 : extended[limited-ROUND_SHIFT_W'(1)];
    odd = extended[limited];
    result.floor = LOOP_STEP_W'(extended >>> limited);
    result.up = half && (odd || ((extended & below_half_mask) != '0));
    return result;
  endfunction

  // Form the Mueller-Muller terms of both symbols
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      detector_sum_term[p][0][0] =
          select_term(pair_tr_residual[p][0], pair_tr_decision_s1[p], 1'b0, reg_tr_config.pairs[p]);
      detector_sum_carry[p][0][0] =
          select_carry(pair_tr_decision_s1[p], 1'b0, reg_tr_config.pairs[p]);
      detector_sum_term[p][0][1] =
          select_term(pair_tr_residual_s1[p], pair_tr_decision[p][0], 1'b1, reg_tr_config.pairs[p]);
      detector_sum_carry[p][0][1] =
          select_carry(pair_tr_decision[p][0], 1'b1, reg_tr_config.pairs[p]);
      detector_sum_term[p][1][0] =
          select_term(pair_tr_residual[p][1], pair_tr_decision[p][0], 1'b0, reg_tr_config.pairs[p]);
      detector_sum_carry[p][1][0] =
          select_carry(pair_tr_decision[p][0], 1'b0, reg_tr_config.pairs[p]);
      detector_sum_term[p][1][1] =
          select_term(pair_tr_residual[p][0], pair_tr_decision[p][1], 1'b1, reg_tr_config.pairs[p]);
      detector_sum_carry[p][1][1] =
          select_carry(pair_tr_decision[p][1], 1'b1, reg_tr_config.pairs[p]);
    end
  end

  // Weigh the taps of T by the decisions that z pairs them with
  // Q is subtracted, so d[1] and c[P+1] are inverted and c[P-1] enters as it is.
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      detector_tap_value[p][0] = DETECTOR_SUM_W'(pair_tr_first_tap[p]);
      detector_tap_value[p][1] = DETECTOR_SUM_W'(pair_tr_precursor_tap[p]);
      detector_tap_value[p][2] = DETECTOR_SUM_W'(pair_tr_postcursor_tap[p]);
      for (int t = 0; t < TAP_TERMS; t++) begin
        detector_tap_term[p][0][t] = weigh_tap(detector_tap_value[p][t], pair_tr_decision_s1[p],
                                               TAP_MINUS[t], reg_tr_config.pairs[p]);
        detector_tap_term[p][1][t] = weigh_tap(detector_tap_value[p][t], pair_tr_decision[p][0],
                                               TAP_MINUS[t], reg_tr_config.pairs[p]);
        detector_tap_carry[p][0][t] = reg_tr_config.pairs[p] && TAP_MINUS[t];
        detector_tap_carry[p][1][t] = reg_tr_config.pairs[p] && TAP_MINUS[t];
      end
    end
  end

  // Add 8 * Z and -Q in one tree
  // The taps go into the same tree as the Mueller-Muller terms, so Q adds no adder to the loop
  // path.
  always_comb begin
    detector_scale_sum = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < 2; k++) begin
          detector_scale_sum = detector_scale_sum +
              (DETECTOR_SUM_W'(detector_sum_term[p][l][k]) <<< TERM_SHIFT) +
              (DETECTOR_SUM_W'(detector_sum_carry[p][l][k]) <<< TERM_SHIFT);
        end
      end
      for (int w = 0; w < 2; w++) begin
        for (int t = 0; t < TAP_TERMS; t++) begin
          detector_scale_sum = detector_scale_sum + detector_tap_term[p][w][t] +
              DETECTOR_SUM_W'(detector_tap_carry[p][w][t]);
        end
      end
    end
  end

  // Load both detector registers in every cycle, whatever the mode
  assign detector_load  = 1'b1;
  assign detector_clear = seq_tr_reinit || seq_tr_windup_clear;

  // Register 8 * Z - Q
  // The valid flag is cleared with the sum, so a cleared sum gives D = 0 and not -TARGET.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detector_scale_sum_s1   <= '0;
      detector_scale_valid_s1 <= 1'b0;
    end else if (detector_clear) begin
      detector_scale_sum_s1   <= '0;
      detector_scale_valid_s1 <= 1'b0;
    end else if (detector_load) begin
      detector_scale_sum_s1   <= detector_scale_sum;
      detector_scale_valid_s1 <= 1'b1;
    end
  end

  // Scale and offset by the symbol set of the cycle after the sum
  // The target is subtracted before the scale fraction is dropped, which gives the same
  // result because it is a whole multiple of the fraction, and saves one adder.
  assign set_scale = reg_tr_config.scale[top_tr_training];
  assign set_target = reg_tr_config.target[top_tr_training];

  assign detector_error_scaled = DETECTOR_SCALED_W'(detector_scale_sum_s1) * $signed(
      {1'b0, set_scale}
  ) - (DETECTOR_SCALED_W'(set_target) <<< TIMING_SCALE_SHIFT);
  assign detector_loop_error = detector_scale_valid_s1 ?
      DETECTOR_W'(detector_error_scaled >>> TIMING_SCALE_SHIFT) : '0;

  // Register D for the loop update of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detector_loop_error_s2 <= '0;
    end else if (detector_clear) begin
      detector_loop_error_s2 <= '0;
    end else if (detector_load) begin
      detector_loop_error_s2 <= detector_loop_error;
    end
  end

  // Pick the gains of the mode
  assign loop_active = (seq_tr_mode == TIMING_ACQUIRE) || (seq_tr_mode == TIMING_TRACK);
  assign loop_acquire = (seq_tr_mode == TIMING_ACQUIRE);
  assign loop_kp = loop_acquire ? reg_tr_config.kp_acquire : reg_tr_config.kp_track;
  assign loop_ki = loop_acquire ? reg_tr_config.ki_acquire : reg_tr_config.ki_track;

  // Round the integral and proportional steps of D * 256
  assign loop_step_error = LOOP_STEP_W'(detector_loop_error_s2) <<< LOOP_STEP_SHIFT;
  assign {loop_integral_floor, loop_integral_up} = round_step(loop_step_error, loop_ki);
  assign {loop_proportional_floor, loop_proportional_up} = round_step(loop_step_error, loop_kp);

  // Integrate the frequency
  assign loop_freq_sum = FREQ_SUM_W'(tr_reg_freq) + FREQ_SUM_W'(loop_integral_floor) +
      FREQ_SUM_W'(loop_integral_up);

  // Offset the frequency by the limit ahead of the step
  // I + step > 256 * L is the sign of I - 256 * L - 1 + step, and I + step < -256 * L that of
  // I + 256 * L + step. Both offsets come from registers, so each test is one adder like the sum
  // itself, with no comparator behind it.
  assign loop_freq_limit = FREQ_SUM_W'({1'b0, reg_tr_config.freq_limit, TIMING_FREQ_FRAC'(0)});
  assign loop_freq_high_offset = FREQ_SUM_W'(tr_reg_freq) + ~loop_freq_limit;
  assign loop_freq_low_offset = FREQ_SUM_W'(tr_reg_freq) + loop_freq_limit;

  assign loop_freq_high_excess = FREQ_EXCESS_W'(loop_freq_high_offset) +
      FREQ_EXCESS_W'(loop_integral_floor) + FREQ_EXCESS_W'(loop_integral_up);
  assign loop_freq_low_excess = FREQ_EXCESS_W'(loop_freq_low_offset) +
      FREQ_EXCESS_W'(loop_integral_floor) + FREQ_EXCESS_W'(loop_integral_up);
  assign loop_freq_high = !loop_freq_high_excess[FREQ_EXCESS_W-1];
  assign loop_freq_low = loop_freq_low_excess[FREQ_EXCESS_W-1];

  // Clamp to the limit
  always_comb begin
    loop_freq_clamp = 1'b1;
    if (loop_freq_high) begin
      loop_freq_clamped = TIMING_FREQ_W'(loop_freq_limit);
    end else if (loop_freq_low) begin
      loop_freq_clamped = TIMING_FREQ_W'(-loop_freq_limit);
    end else begin
      loop_freq_clamped = TIMING_FREQ_W'(loop_freq_sum);
      loop_freq_clamp   = 1'b0;
    end
  end

  // Round the frequency to the phase LSB
  assign loop_freq_floor = tr_reg_freq >>> TIMING_FREQ_FRAC;
  assign loop_freq_up = tr_reg_freq[TIMING_FREQ_FRAC-1] &&
      (tr_reg_freq[TIMING_FREQ_FRAC] || (tr_reg_freq[TIMING_FREQ_FRAC-2:0] != '0));

  // Advance the phase modulo one turn of codes
  assign loop_phase_coast = tr_reg_phase + loop_phase_t'(loop_freq_floor) +
      loop_phase_t'(loop_freq_up);
  assign loop_phase_track = loop_phase_coast + loop_phase_t'(loop_proportional_floor) +
      loop_phase_t'(loop_proportional_up);
  assign loop_phase_init = {reg_tr_phase_init, TIMING_FRAC'(0)};

  // Reinitialize, else load the phase, else run the loop
  // A load replaces the phase update only, and the frequency takes its update as usual.
  always_comb begin
    loop_phase_next   = tr_reg_phase;
    loop_phase_enable = 1'b1;
    if (seq_tr_reinit || reg_tr_phase_load) begin
      loop_phase_next = loop_phase_init;
    end else if (loop_active) begin
      loop_phase_next = loop_phase_track;
    end else if (seq_tr_mode == TIMING_COAST) begin
      loop_phase_next = loop_phase_coast;
    end else begin
      loop_phase_enable = 1'b0;
    end
  end

  // Clear the frequency on a reinitialization or a windup, else run the loop
  // A windup clears I in every mode, and the phase takes its update as usual.
  always_comb begin
    loop_freq_next   = loop_freq_clamped;
    loop_freq_enable = 1'b1;
    if (seq_tr_reinit || seq_tr_windup_clear) begin
      loop_freq_next = '0;
    end else if (!loop_active) begin
      loop_freq_enable = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_reg_phase <= '0;
    end else if (loop_phase_enable) begin
      tr_reg_phase <= loop_phase_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_reg_freq <= '0;
    end else if (loop_freq_enable) begin
      tr_reg_freq <= loop_freq_next;
    end
  end

  // Slew the command one code toward the phase, the shorter way round
  assign command_gap = tr_reg_phase[TIMING_PHASE_W-1-:AFE_PHASE_W] - tr_top_phase;
  assign command_up = (command_gap != '0) && (command_gap <= afe_phase_t'(HALF_TURN));
  assign command_down = (command_gap > afe_phase_t'(HALF_TURN));
  assign command_limit = (command_gap != '0) && (command_gap != afe_phase_t'(1)) &&
      (command_gap != PHASE_LAST);
  assign command_slip_forward = command_up && (tr_top_phase == PHASE_LAST);
  assign command_slip_backward = command_down && (tr_top_phase == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_top_phase <= '0;
    end else if (command_up || command_down) begin
      tr_top_phase <= command_up ? tr_top_phase + afe_phase_t'(1) : tr_top_phase - afe_phase_t'(1);
    end
  end

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_reg_slip_forward <= 1'b0;
      tr_reg_slip_backward <= 1'b0;
      tr_reg_limit <= 1'b0;
      tr_reg_freq_clamp <= 1'b0;
    end else begin
      tr_reg_slip_forward <= command_slip_forward;
      tr_reg_slip_backward <= command_slip_backward;
      tr_reg_limit <= command_limit;
      tr_reg_freq_clamp <= loop_active && loop_freq_clamp;
    end
  end

endmodule
