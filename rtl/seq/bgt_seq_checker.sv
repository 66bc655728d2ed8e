// Sequencer checker

module bgt_seq_checker
  import bgt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input phase_e phs_seq_phase,
    input role_e phs_seq_role,
    input logic top_seq_training,
    input slicer_error_t [NUM_PAIRS-1:0][LANES-1:0] pair_seq_error,
    input soft_symbol_t [NUM_PAIRS-1:0][LANES-1:0] pair_seq_residual,
    input pam_code_t [NUM_PAIRS-1:0][LANES-1:0] pair_seq_decision,
    input adc_sample_t [NUM_PAIRS-1:0][LANES:0] pair_seq_regressor,
    input adc_sample_t [NUM_PAIRS-1:0][LANES-1:0] adc_seq_sample,
    input logic signed [TIMING_FREQ_W-1:0] tr_seq_freq,
    input seq_config_t reg_seq_config,
    input logic [TIMING_LIMIT_W-1:0] reg_seq_freq_limit,
    input logic reg_seq_retrain,
    input adapt_ctrl_t [NUM_PAIRS-1:0] seq_pair_adapt_ctrl,
    input logic [ADAPT_UNITS-1:0] seq_pair_reinit,
    input logic [NUM_PAIRS-1:0][ADAPT_UNITS-1:0] seq_pair_own_reinit,
    input timing_mode_e seq_tr_mode,
    input logic seq_tr_reinit,
    input logic seq_tr_windup_clear,
    input agc_mode_e seq_agc_mode,
    input logic seq_agc_reinit,
    input logic seq_ctl_loc_rcvr_status,
    input pair_average_t [NUM_PAIRS-1:0] seq_reg_average,
    input seq_status_t seq_reg_status,
    input logic seq_reg_retrain,
    input logic seq_reg_maxwait,
    input logic [NUM_PAIRS-1:0] seq_reg_overload,
    input logic schedule_restart,
    input logic status_force,
    input logic status_hold,
    input step_ctrl_t step_ctrl,
    input logic [NUM_PAIRS-1:0] overloaded,
    input logic minwait_elapsed,
    input logic [NUM_PAIRS-1:0] fail_held,
    input logic [STEP_DURATION_W+TIMER_TICK_SHIFT-1:0] step_timer,
    input logic step_advance,
    input logic step_jump,
    input logic [STEP_DURATION_W+TIMER_TICK_SHIFT-1:0] minwait_timer,
    input logic [STEP_DURATION_W+TIMER_TICK_SHIFT-1:0] maxwait_timer,
    input hold_time_t good_run,
    input logic all_good,
    input hold_time_t [NUM_PAIRS-1:0] fail_run,
    input logic [NUM_PAIRS-1:0] pair_failing,
    input hold_time_t far_end_run,
    input logic all_far_end,
    input hold_time_t [NUM_PAIRS-1:0] active_run,
    input logic [NUM_PAIRS-1:0] negated,
    input hold_time_t [NUM_PAIRS-1:0] negated_run,
    input hold_time_t windup_run,
    input logic [NUM_PAIRS-1:0] collapse
);

  localparam int TIMER_W = STEP_DURATION_W + TIMER_TICK_SHIFT;
  localparam int HISTORY = OVERLOAD_START + OVERLOAD_CYCLES - 1;
  localparam int KINDS = 3;
  localparam int KIND_MSE = 0;
  localparam int KIND_SIGNAL = 1;
  localparam int KIND_RESIDUAL = 2;

  localparam logic [ADAPT_UNITS-1:0] CANCEL_UNITS =
      ADAPT_UNITS'((1 << ADAPT_ECHO) | (1 << ADAPT_NEXT));
  localparam logic [ADAPT_UNITS-1:0] EQUALIZER_UNITS = ~CANCEL_UNITS;

  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;
  localparam hold_time_t RUN_MAX = '1;
  localparam adc_sample_t RAIL_LOW = adc_sample_t'(1 << (ADC_W - 1));
  localparam adc_sample_t RAIL_HIGH = ~RAIL_LOW;
  localparam longint POLARITY_BOUND = longint'(CODE_MAX) * (longint'(1) << ADC_W) << POLARITY_FRAC;
  localparam longint WINDUP_SCALE = 224;

  typedef int unsigned count_t;

  logic edge_seen;
  logic [NUM_PAIRS-1:0] port_rail;
  logic [HISTORY:1][NUM_PAIRS-1:0] rail_history;
  logic [NUM_PAIRS-1:0] holdoff_expected;
  logic [NUM_PAIRS-1:0] gate_expected;
  logic [NUM_PAIRS-1:0][KINDS-1:0][AVERAGE_W-1:0] average_expected;
  logic [NUM_PAIRS-1:0][KINDS-1:0] average_in_range;
  logic [NUM_PAIRS-1:0][KINDS-1:0][AVERAGE_W-1:0] average_held;
  logic [NUM_PAIRS-1:0] average_enable;
  longint polarity_held[NUM_PAIRS];
  logic [NUM_PAIRS-1:0][POLARITY_W-1:0] polarity_expected;
  logic [NUM_PAIRS-1:0] polarity_in_range;
  phase_e phase_previous;
  logic phase_change;
  logic idle_entry;
  logic cold_expected;
  logic [ADAPT_UNITS-1:0] reinit_expected;
  logic follower_training;
  logic [1:0] holdoff_history;
  logic run_restart_expected;
  logic force_expected;
  logic hold_expected;
  logic restart_expected;
  logic average_restart_expected;
  set_threshold_t threshold;
  logic [NUM_PAIRS-1:0] good_expected;
  logic [NUM_PAIRS-1:0] failing_expected;
  logic [NUM_PAIRS-1:0] far_end_expected;
  logic all_good_expected;
  logic counted_holdoff;
  logic good_pause_expected;
  logic all_far_end_expected;
  count_t good_count;
  count_t far_end_count;
  count_t fail_count[NUM_PAIRS];
  count_t active_count[NUM_PAIRS];
  logic good_fire_expected;
  logic far_end_fire_expected;
  logic [NUM_PAIRS-1:0] fail_fire_expected;
  logic [NUM_PAIRS-1:0] negative_expected;
  logic [NUM_PAIRS-1:0] negated_expected;
  logic [NUM_PAIRS-1:0] negated_restart_expected;
  count_t negated_count[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] overloaded_expected;
  count_t minwait_count;
  logic minwait_expected;
  count_t maxwait_count;
  logic maxwait_counting;
  logic expiry_expected;
  logic status_expected;
  logic far_end_flag_expected;
  timing_mode_e timing_source;
  logic timing_holdoff;
  logic timing_failing;
  timing_mode_e timing_expected;
  longint freq_magnitude;
  logic wound_expected;
  logic windup_acts;
  logic windup_expected;
  logic windup_restart_expected;
  sched_index_t start_expected;
  count_t windup_count;

  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Apply one symbol to an average, in full precision
  function automatic longint average_step(longint average, longint square, int shift);
    return average + ((square - average) >>> shift);
  endfunction

  // Decide whether a run fires, with a length of 0 acting as 1
  function automatic logic run_fires(logic condition, logic pause, count_t count,
                                     hold_time_t length);
    return condition && !pause && (count + 1 >= ((length == 0) ? 1 : count_t'(length)));
  endfunction

  // Advance a run count, stopping at the top of the register
  function automatic count_t run_next(logic restart, logic pause, logic condition, count_t count);
    if (restart) begin
      return 0;
    end else if (pause) begin
      return count;
    end else if (!condition) begin
      return 0;
    end
    return (count < count_t'(RUN_MAX)) ? count + 1 : count;
  endfunction

  // Flag the rail samples on the port
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      port_rail[p] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        port_rail[p] |= (adc_seq_sample[p][l] == RAIL_LOW) || (adc_seq_sample[p][l] == RAIL_HIGH);
      end
    end
  end

  // Keep the rail flags of the last cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_history <= '0;
    end else begin
      rail_history <= {rail_history[HISTORY-1:1], port_rail};
    end
  end

  always_comb begin
    holdoff_expected = '0;
    for (int k = OVERLOAD_START; k <= HISTORY; k++) begin
      holdoff_expected |= rail_history[k];
    end
  end

  // Form the averages of the next cycle from the symbols of this one
  always_comb begin
    longint value;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      average_held[p][KIND_MSE] = seq_reg_average[p].mse;
      average_held[p][KIND_SIGNAL] = seq_reg_average[p].signal;
      average_held[p][KIND_RESIDUAL] = seq_reg_average[p].residual;
      for (int k = 0; k < KINDS; k++) begin
        value = longint'(average_held[p][k]);
        average_in_range[p][k] = 1'b1;
        for (int l = 0; l < LANES; l++) begin
          case (k)
            KIND_MSE:
            value = average_step(
              value,
              longint'(pair_seq_error[p][l]) * pair_seq_error[p][l] * 256,
              int'(reg_seq_config.mse_shift)
            );
            KIND_SIGNAL:
            value = average_step(
              value,
              longint'(pair_seq_decision[p][l]) * pair_seq_decision[p][l] * 65536 * 256,
              int'(reg_seq_config.signal_shift)
            );
            default:
            value = average_step(
              value,
              longint'(pair_seq_residual[p][l]) * pair_seq_residual[p][l] * 256,
              int'(reg_seq_config.residual_shift)
            );
          endcase
          average_in_range[p][k] &= (value >= 0) && (value <= longint'(AVERAGE_MAX));
        end
        average_expected[p][k] = AVERAGE_W'(value);
      end
      average_enable[p] = (phs_seq_phase != PHASE_IDLE) && !seq_reg_status.holdoff[p];
    end
  end

  // Form the polarity averages of the next cycle from a[m] times x[m] + x[m + 1]
  always_comb begin
    longint weighted;
    longint value;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      polarity_held[p] = longint'($signed(seq_reg_average[p].polarity));
      value = polarity_held[p];
      polarity_in_range[p] = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        weighted = longint'(pair_seq_decision[p][l])
            * (longint'(pair_seq_regressor[p][l]) + longint'(pair_seq_regressor[p][l+1]));
        value = average_step(value, weighted * 256, POLARITY_SHIFT);
        polarity_in_range[p] &= (value >= -POLARITY_BOUND) && (value <= POLARITY_BOUND);
      end
      polarity_expected[p] = POLARITY_W'(value);
    end
  end

  // Track the phase changes and the restarts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_previous <= PHASE_IDLE;
    end else begin
      phase_previous <= phs_seq_phase;
    end
  end

  assign phase_change = (phs_seq_phase != phase_previous);
  assign idle_entry = phase_change && (phs_seq_phase == PHASE_IDLE);
  assign force_expected = (phs_seq_phase == PHASE_IDLE) || reg_seq_retrain || expiry_expected
      || windup_expected
      || (phase_change && (phs_seq_phase == PHASE_TRAINING) && (phs_seq_role == ROLE_FOLLOWER));
  assign hold_expected = !reg_seq_config.software && step_ctrl.status_hold;
  assign restart_expected = phase_change || expiry_expected || windup_expected || reg_seq_retrain;
  assign run_restart_expected = force_expected || restart_expected;
  assign average_restart_expected = (phase_change
      && ((phs_seq_phase == PHASE_SILENT) || (phs_seq_phase == PHASE_TRAINING)))
      || expiry_expected || windup_expected || reg_seq_retrain;

  // Reinitialize the timing loop and gain code only at a cold IDLE entry
  assign cold_expected = idle_entry && !reg_seq_config.warm_restart;
  assign reinit_expected = ((cold_expected || reg_seq_retrain
      || (expiry_expected && (phs_seq_phase == PHASE_TRAINING))) ?
      ~reg_seq_config.freeze & ~(follower_training ? EQUALIZER_UNITS : '0) : '0)
      | (windup_expected ? EQUALIZER_UNITS & ~reg_seq_config.freeze : '0);
  assign follower_training = (phs_seq_phase == PHASE_TRAINING) && (phs_seq_role == ROLE_FOLLOWER);

  // Qualify the pairs from the averages
  assign threshold = reg_seq_config.threshold[top_seq_training];

  always_comb begin
    all_good_expected = 1'b1;
    all_far_end_expected = 1'b1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      overloaded_expected[p] =
          run_fires(seq_reg_status.holdoff[p], 1'b0, active_count[p], reg_seq_config.overload_fail);
      good_expected[p] = (seq_reg_average[p].signal >= threshold.signal)
          && (seq_reg_average[p].mse < threshold.mse_ok) && (polarity_held[p] > 0);
      failing_expected[p] = (seq_reg_average[p].mse > threshold.mse_fail)
          || (seq_reg_average[p].signal < threshold.signal) || (polarity_held[p] < 0)
          || overloaded_expected[p];
      far_end_expected[p] = (seq_reg_average[p].residual >= reg_seq_config.far_end_level);
      fail_fire_expected[p] = reg_seq_config.status_pairs[p] &&
          run_fires(failing_expected[p], hold_expected, fail_count[p], reg_seq_config.fail_hold);
      negative_expected[p] = (polarity_held[p] < 0);
      negated_expected[p] = !reg_seq_config.software && (phs_seq_phase != PHASE_IDLE) && run_fires(
          negative_expected[p], hold_expected, negated_count[p], reg_seq_config.fail_hold);
      negated_restart_expected[p] = run_restart_expected || reg_seq_config.software
          || negated_expected[p] || collapse[p];
      if (reg_seq_config.status_pairs[p]) begin
        all_good_expected &= good_expected[p];
        all_far_end_expected &= far_end_expected[p];
      end
    end
    counted_holdoff = (seq_reg_status.holdoff & reg_seq_config.status_pairs) != '0;
    good_pause_expected = hold_expected || counted_holdoff;
    good_fire_expected =
        run_fires(all_good_expected, good_pause_expected, good_count, reg_seq_config.ok_hold);
    far_end_fire_expected =
        run_fires(all_far_end_expected, 1'b0, far_end_count, reg_seq_config.far_end_hold);
  end

  // Count the runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_count <= 0;
      far_end_count <= 0;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        fail_count[p]    <= 0;
        active_count[p]  <= 0;
        negated_count[p] <= 0;
      end
    end else begin
      good_count <= run_next(
          run_restart_expected || (|collapse), good_pause_expected, all_good_expected, good_count
      );
      far_end_count <= run_next(!step_ctrl.exit_far_end, 1'b0, all_far_end_expected, far_end_count);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        fail_count[p] <= run_next(
            run_restart_expected, hold_expected, failing_expected[p], fail_count[p]
        );
        active_count[p] <= run_next(
            !seq_reg_status.holdoff[p], 1'b0, seq_reg_status.holdoff[p], active_count[p]
        );
        negated_count[p] <= run_next(
            negated_restart_expected[p], hold_expected, negative_expected[p], negated_count[p]
        );
      end
    end
  end

  // Time minwait and maxwait
  assign minwait_expected = (minwait_count >= 256 * count_t'(reg_seq_config.minwait));
  assign maxwait_counting = ((phs_seq_phase == PHASE_SILENT) || (phs_seq_phase == PHASE_TRAINING))
      && !phase_change && !seq_ctl_loc_rcvr_status;
  assign expiry_expected = maxwait_counting && (reg_seq_config.maxwait != 0)
      && (maxwait_count >= 256 * count_t'(reg_seq_config.maxwait));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      minwait_count <= 0;
      maxwait_count <= 0;
    end else begin
      if ((phs_seq_phase == PHASE_IDLE) || reg_seq_retrain) begin
        minwait_count <= 0;
      end else if (minwait_count < count_t'(TIMER_MAX)) begin
        minwait_count <= minwait_count + 1;
      end
      if (!maxwait_counting || expiry_expected) begin
        maxwait_count <= 0;
      end else if (maxwait_count < count_t'(TIMER_MAX)) begin
        maxwait_count <= maxwait_count + 1;
      end
    end
  end

  // Count the follower's wound-up run in SILENT
  assign freq_magnitude = (tr_seq_freq < 0) ? -longint'(tr_seq_freq) : longint'(tr_seq_freq);
  assign wound_expected = freq_magnitude > WINDUP_SCALE * longint'(reg_seq_freq_limit);
  assign windup_acts = (phs_seq_role == ROLE_FOLLOWER) && (phs_seq_phase == PHASE_SILENT)
      && !reg_seq_config.software;
  assign windup_expected = windup_acts && run_fires(
      wound_expected, 1'b0, windup_count, hold_time_t'(WINDUP_HOLD)
  );
  assign windup_restart_expected = !windup_acts || restart_expected;
  assign start_expected = reg_seq_config.start[phs_seq_role][phs_seq_phase];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windup_count <= 0;
    end else begin
      windup_count <= run_next(windup_restart_expected, 1'b0, wound_expected, windup_count);
    end
  end

  // Decide the status and the far-end flag
  always_comb begin
    status_expected = seq_ctl_loc_rcvr_status;
    if (force_expected) begin
      status_expected = 1'b0;
    end else if ((phs_seq_phase != PHASE_IDLE) && !hold_expected) begin
      if (|fail_fire_expected) begin
        status_expected = 1'b0;
      end else if (good_fire_expected && minwait_expected) begin
        status_expected = 1'b1;
      end
    end
    far_end_flag_expected = seq_reg_status.far_end;
    if (restart_expected) begin
      far_end_flag_expected = 1'b0;
    end else if (far_end_fire_expected) begin
      far_end_flag_expected = 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair

    // Hold off the updates of cycles 7 to 21 after a rail sample
    a_holdoff_cycles :
    assert property (seq_reg_status.holdoff[p] == holdoff_expected[p]);

    a_idle_no_adapt :
    assert property (phs_seq_phase == PHASE_IDLE && !phase_change && !reg_seq_config.software |->
        seq_pair_adapt_ctrl[p].enable == '0);

    // Take the adaptation from the step copy, also in the first cycle of a phase
    assign gate_expected[p] = !reg_seq_config.software && step_ctrl.gate
        && (seq_reg_average[p].mse >= reg_seq_config.mse_gate);

    a_adapt_from_step :
    assert property (!reg_seq_config.software |-> seq_pair_adapt_ctrl[p].enable == (step_ctrl.adapt
        & ~reg_seq_config.freeze & ~{ADAPT_UNITS{seq_reg_status.holdoff[p]}}
        & ~({ADAPT_UNITS{gate_expected[p]}} & EQUALIZER_UNITS)));

    // Hold a gated pair's FFE, DFE and gain trim, and leave its cancellers alone
    a_gate_holds_equalizer :
    assert property (gate_expected[p] |-> (seq_pair_adapt_ctrl[p].enable & EQUALIZER_UNITS) == '0);

    a_gate_keeps_cancellers :
    assert property ((seq_pair_adapt_ctrl[p].enable & CANCEL_UNITS) == (
        (reg_seq_config.software ? reg_seq_config.software_adapt.enable : step_ctrl.adapt)
        & ~reg_seq_config.freeze & ~{ADAPT_UNITS{seq_reg_status.holdoff[p]}} & CANCEL_UNITS));

    // Gate nothing in software mode
    a_software_ungated :
    assert property (reg_seq_config.software |-> seq_pair_adapt_ctrl[p].enable == (
        reg_seq_config.software_adapt.enable & ~reg_seq_config.freeze
        & ~{ADAPT_UNITS{seq_reg_status.holdoff[p]}}));

    a_no_update_in_holdoff :
    assert property (seq_reg_status.holdoff[p] |-> seq_pair_adapt_ctrl[p].enable == '0);

    a_overload_event :
    assert property (edge_seen |-> seq_reg_overload[p] == (seq_reg_status.holdoff[p] && !$past(
        seq_reg_status.holdoff[p]
    )));

    // Keep the averages within range and follow the update rule
    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      a_average_in_range :
      assert property (average_enable[p] |-> average_in_range[p][k]);

      // The negated-pair rule restarts A_mse alone of the three, and a collapse restart A_mse and
      // A_sig
      localparam bit PAIR_RESTARTS = (k == KIND_MSE);
      localparam bit COLLAPSE_RESTARTS = (k != KIND_RESIDUAL);

      a_average_update :
      assert property (average_enable[p] && !average_restart_expected
          && !(PAIR_RESTARTS && negated[p]) && !(COLLAPSE_RESTARTS && collapse[p])
          |=> average_held[p][k] == $past(
          average_expected[p][k]
      ));

      a_average_hold :
      assert property (!average_enable[p] && !average_restart_expected
          && !(PAIR_RESTARTS && negated[p]) && !(COLLAPSE_RESTARTS && collapse[p]) |=> $stable(
          average_held[p][k]
      ));
    end

    a_average_clear :
    assert property (average_restart_expected |=> seq_reg_average[p].mse == AVERAGE_MAX
        && seq_reg_average[p].signal == '0 && seq_reg_average[p].residual == '0
        && seq_reg_average[p].polarity == '0);

    // Keep the polarity average within the range of the scaled product, and update and hold it
    // as the squared averages
    a_polarity_in_range :
    assert property (average_enable[p] |-> polarity_in_range[p]);

    a_polarity_update :
    assert property (average_enable[p] && !average_restart_expected && !negated[p] && !collapse[p]
        |=>
        seq_reg_average[p].polarity == $past(
        polarity_expected[p]
    ));

    a_polarity_hold :
    assert property (!average_enable[p] && !average_restart_expected && !negated[p] && !collapse[p]
        |=> $stable(
        seq_reg_average[p].polarity
    ));

    // Never wrap the run counters
    a_fail_run_saturates :
    assert property (fail_run[p] == RUN_MAX |=> fail_run[p] == RUN_MAX || $past(
        status_force || schedule_restart || phs_seq_phase == PHASE_IDLE || status_hold
        || !pair_failing[p]
    ));

    a_active_run_saturates :
    assert property (active_run[p] == RUN_MAX |=> active_run[p] == RUN_MAX || $past(
        !seq_reg_status.holdoff[p]
    ));

    // Mark a pair overloaded by its own run
    a_overloaded :
    assert property (overloaded[p] == overloaded_expected[p]);

    // Fire the negated-pair rule on its own run, counted pair or not
    a_negated_rule :
    assert property (negated[p] == negated_expected[p]);

    a_negated_run :
    assert property (count_t'(negated_run[p]) == ((negated_count[p] < count_t'(RUN_MAX)) ?
        negated_count[p] : count_t'(RUN_MAX)));

    a_negated_run_saturates :
    assert property (negated_run[p] == RUN_MAX |=> negated_run[p] == RUN_MAX || $past(
        status_force || schedule_restart || phs_seq_phase == PHASE_IDLE || status_hold
        || reg_seq_config.software || negated[p] || !negative_expected[p] || collapse[p]
    ));

    // Reinitialize the pair's unfrozen FFE, DFE and gain trim, and never its cancellers
    a_negated_reinit :
    assert property (seq_pair_own_reinit[p] == ((negated[p] || collapse[p]) ?
        EQUALIZER_UNITS & ~reg_seq_config.freeze : '0));

    a_negated_cancellers :
    assert property ((seq_pair_own_reinit[p] & CANCEL_UNITS) == '0);

    // Restart the pair's A_pol and A_mse, with the same values as every average
    a_negated_restart :
    assert property (negated[p] |=> seq_reg_average[p].polarity == '0
        && seq_reg_average[p].mse == AVERAGE_MAX);

    // Leave the rule alone in software mode
    a_negated_software :
    assert property (reg_seq_config.software |-> !negated[p] && seq_pair_own_reinit[p] == '0);

    a_negated_software_restart :
    assert property (reg_seq_config.software |=> negated_run[p] == '0);
  end

  for (genvar u = 0; u < ADAPT_UNITS; u++) begin : g_unit

    // Give a frozen unit no enable and no reinitialization
    a_frozen_no_reinit :
    assert property (reg_seq_config.freeze[u] |-> !seq_pair_reinit[u]);

    for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
      a_frozen_no_enable :
      assert property (reg_seq_config.freeze[u] |-> !seq_pair_adapt_ctrl[p].enable[u]);
    end
  end

  // Run the idle step after the first IDLE cycle
  a_idle_no_modes :
  assert property (phs_seq_phase == PHASE_IDLE && !phase_change && !reg_seq_config.software |->
      seq_tr_mode == TIMING_HOLD && seq_agc_mode == (reg_seq_config.freeze[ADAPT_GAIN] ? AGC_FROZEN
      : AGC_OFF));

  a_idle_step :
  assert property (phs_seq_phase == PHASE_IDLE && !phase_change |-> step_ctrl == '0);

  // Keep the index of the last step started through IDLE
  a_idle_keeps_index :
  assert property (phs_seq_phase == PHASE_IDLE |=> seq_reg_status.step == $past(
      seq_reg_status.step
  ));

  // Stop the gain loop with the gain trim frozen
  a_agc_frozen :
  assert property ((seq_agc_mode == AGC_FROZEN) == reg_seq_config.freeze[ADAPT_GAIN]);

  // Reinitialize exactly at the restarts, and keep timing and gain over a retrain
  a_unit_reinit :
  assert property (seq_pair_reinit == reinit_expected);

  a_timing_reinit :
  assert property (seq_tr_reinit == cold_expected);

  a_agc_reinit :
  assert property (seq_agc_reinit == cold_expected);

  // Never hold the status in software mode
  a_software_no_hold :
  assert property (reg_seq_config.software |-> !status_hold);

  // Change the step only at a restart, a collapse jump or the end of a step
  a_step_change :
  assert property (edge_seen && seq_reg_status.step != $past(
      seq_reg_status.step
  ) |-> $past(
      schedule_restart || step_jump || step_advance
  ));

  // Hold the timing loop of the leader
  a_leader_holds :
  assert property (phs_seq_role == ROLE_LEADER |-> seq_tr_mode == TIMING_HOLD);

  // Recompute the timing mode from the step, the hold-offs and the failing pairs
  assign timing_source = reg_seq_config.software ? reg_seq_config.software_ctrl.timing :
      step_ctrl.timing;
  // Take the hold-off of two cycles earlier, as the detector delays its sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_history <= '0;
    end else begin
      holdoff_history <= {holdoff_history[0], |(holdoff_expected & reg_seq_config.timing_pairs)};
    end
  end

  assign timing_holdoff = holdoff_history[1];
  assign timing_failing = ((reg_seq_config.timing_pairs & reg_seq_config.status_pairs) != '0)
      && ((~failing_expected & reg_seq_config.timing_pairs & reg_seq_config.status_pairs) == '0)
      && (phs_seq_phase != PHASE_IDLE);

  always_comb begin
    timing_expected = timing_source;
    if (phs_seq_role == ROLE_LEADER) begin
      timing_expected = TIMING_HOLD;
    end else if (timing_holdoff
        && (timing_source == TIMING_ACQUIRE || timing_source == TIMING_TRACK)) begin
      timing_expected = TIMING_COAST;
    end else if (timing_failing && timing_source == TIMING_TRACK) begin
      timing_expected = TIMING_COAST;
    end
  end

  a_timing_mode :
  assert property (seq_tr_mode == timing_expected);

  // Coast a follower in TRACK while a timing pair fails, and never force ACQUIRE for it
  a_track_failing_coasts :
  assert property (phs_seq_role == ROLE_FOLLOWER && timing_source == TIMING_TRACK
      && timing_failing |-> seq_tr_mode == TIMING_COAST);

  a_acquire_not_failing :
  assert property (phs_seq_role == ROLE_FOLLOWER && timing_source == TIMING_ACQUIRE
      && !timing_holdoff |-> seq_tr_mode == TIMING_ACQUIRE);

  // Force the status in IDLE, at an expiry and on a retrain command
  a_expiry_not_ok :
  assert property (seq_reg_maxwait |=> !seq_ctl_loc_rcvr_status);

  a_idle_not_ok :
  assert property (phs_seq_phase == PHASE_IDLE |=> !seq_ctl_loc_rcvr_status);

  a_retrain_not_ok :
  assert property (reg_seq_retrain |=> !seq_ctl_loc_rcvr_status);

  a_follower_training_not_ok :
  assert property (edge_seen && phs_seq_phase == PHASE_TRAINING && $past(
      phs_seq_phase
  ) != PHASE_TRAINING && phs_seq_role == ROLE_FOLLOWER |=> !seq_ctl_loc_rcvr_status);

  // Follow the status and far-end rules exactly
  a_status_next :
  assert property (edge_seen |=> seq_ctl_loc_rcvr_status == $past(status_expected));

  a_far_end_next :
  assert property (edge_seen |=> seq_reg_status.far_end == $past(far_end_flag_expected));

  // Raise the status only when qualified and no pair fails
  a_status_rise :
  assert property (!seq_ctl_loc_rcvr_status ##1 seq_ctl_loc_rcvr_status |-> $past(
      phs_seq_phase != PHASE_IDLE && !status_hold && !status_force && minwait_elapsed
      && fail_held == '0
  ));

  // Drop the status only when forced or failing
  a_status_fall :
  assert property (seq_ctl_loc_rcvr_status ##1 !seq_ctl_loc_rcvr_status |-> $past(
      status_force || (!status_hold && (|fail_held))
  ));

  // Count a retrain for every drop in DATA
  a_retrain_event :
  assert property (seq_ctl_loc_rcvr_status && phs_seq_phase == PHASE_DATA |=>
      !seq_ctl_loc_rcvr_status == $past(
      seq_reg_retrain
  ));

  a_retrain_event_cause :
  assert property (seq_reg_retrain |-> seq_ctl_loc_rcvr_status && phs_seq_phase == PHASE_DATA);

  // Never wrap the timers and runs
  a_step_timer_saturates :
  assert property (step_timer == TIMER_MAX |=> step_timer == TIMER_MAX || $past(
      schedule_restart || step_jump || step_advance
  ));

  a_minwait_saturates :
  assert property (minwait_timer == TIMER_MAX |=> minwait_timer == TIMER_MAX || $past(
      phs_seq_phase == PHASE_IDLE || reg_seq_retrain
  ));

  a_maxwait_saturates :
  assert property (maxwait_timer == TIMER_MAX |=> maxwait_timer == TIMER_MAX || $past(
      !maxwait_counting || expiry_expected
  ));

  // Pause the good run while a counted pair is held off, and never qualify then
  a_good_run_pause :
  assert property (counted_holdoff && !run_restart_expected && !(|collapse) |=>
      good_run == $past(good_run));

  a_holdoff_no_rise :
  assert property (!seq_ctl_loc_rcvr_status && counted_holdoff |=> !seq_ctl_loc_rcvr_status);

  a_good_run_saturates :
  assert property (good_run == RUN_MAX |=> good_run == RUN_MAX || $past(
      status_force || schedule_restart || phs_seq_phase == PHASE_IDLE || status_hold || !all_good
      || (|collapse)
  ));

  a_far_end_run_saturates :
  assert property (far_end_run == RUN_MAX |=> far_end_run == RUN_MAX || $past(
      !all_far_end || !step_ctrl.exit_far_end
  ));

  // Follow the timers exactly
  a_minwait_timer :
  assert property (minwait_elapsed == minwait_expected);

  a_maxwait_expiry :
  assert property (seq_reg_maxwait == expiry_expected);

  a_maxwait_timer :
  assert property (count_t'(maxwait_timer) == ((maxwait_count < count_t'(TIMER_MAX)) ? maxwait_count
      : count_t'(TIMER_MAX)));

  // Follow the windup rule exactly
  a_windup_rule :
  assert property (seq_tr_windup_clear == windup_expected);

  a_windup_run :
  assert property (count_t'(windup_run) == ((windup_count < count_t'(RUN_MAX)) ? windup_count :
      count_t'(RUN_MAX)));

  // Clear the frequency for the follower in SILENT only, and never in software mode
  a_windup_follower_silent :
  assert property (seq_tr_windup_clear |-> phs_seq_role == ROLE_FOLLOWER
      && phs_seq_phase == PHASE_SILENT && !reg_seq_config.software);

  // Fire only after WINDUP_HOLD wound-up cycles, and start the next run from 0
  a_windup_not_early :
  assert property (seq_tr_windup_clear |-> wound_expected
      && windup_count + 1 >= count_t'(WINDUP_HOLD));

  a_windup_run_restart :
  assert property (seq_tr_windup_clear |=> windup_run == '0);

  a_windup_outside_restart :
  assert property (!windup_acts |=> windup_run == '0);

  // Restart the schedule of SILENT at its first step and force the status
  a_windup_first_step :
  assert property (seq_tr_windup_clear |=> seq_reg_status.step == $past(start_expected));

  a_windup_not_ok :
  assert property (seq_tr_windup_clear |=> !seq_ctl_loc_rcvr_status);

  // Reinitialize the unfrozen FFE, DFE and gain trim, and keep the timing loop and gain code
  a_windup_reinit :
  assert property (seq_tr_windup_clear |-> (seq_pair_reinit & EQUALIZER_UNITS) == (EQUALIZER_UNITS
      & ~reg_seq_config.freeze));

  a_windup_keeps_loops :
  assert property (seq_tr_windup_clear |-> !seq_tr_reinit && !seq_agc_reinit);

  // Keep the cancellers unless a retrain acts in the same cycle
  // A retrain in SILENT reinitializes every unfrozen unit, and both restarts take effect. The cold
  // restart and an expiry in TRAINING cannot meet a windup, which fires in SILENT only.
  a_windup_keeps_cancellers :
  assert property (seq_tr_windup_clear && !reg_seq_retrain |->
      (seq_pair_reinit & CANCEL_UNITS) == '0);

  a_windup_retrain_cancellers :
  assert property (seq_tr_windup_clear && reg_seq_retrain |-> (seq_pair_reinit & CANCEL_UNITS) == (
      CANCEL_UNITS & ~reg_seq_config.freeze));

endmodule

bind bgt_seq bgt_seq_checker u_seq_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .phs_seq_phase          (phs_seq_phase),
    .phs_seq_role           (phs_seq_role),
    .top_seq_training       (top_seq_training),
    .pair_seq_error         (pair_seq_error),
    .pair_seq_residual      (pair_seq_residual),
    .pair_seq_decision      (pair_seq_decision),
    .pair_seq_regressor     (pair_seq_regressor),
    .adc_seq_sample         (adc_seq_sample),
    .tr_seq_freq            (tr_seq_freq),
    .reg_seq_config         (reg_seq_config),
    .reg_seq_freq_limit     (reg_seq_freq_limit),
    .reg_seq_retrain        (reg_seq_retrain),
    .seq_pair_adapt_ctrl    (seq_pair_adapt_ctrl),
    .seq_pair_reinit        (seq_pair_reinit),
    .seq_pair_own_reinit    (seq_pair_own_reinit),
    .seq_tr_mode            (seq_tr_mode),
    .seq_tr_reinit          (seq_tr_reinit),
    .seq_tr_windup_clear    (seq_tr_windup_clear),
    .seq_agc_mode           (seq_agc_mode),
    .seq_agc_reinit         (seq_agc_reinit),
    .seq_ctl_loc_rcvr_status(seq_ctl_loc_rcvr_status),
    .seq_reg_average        (seq_reg_average),
    .seq_reg_status         (seq_reg_status),
    .seq_reg_retrain        (seq_reg_retrain),
    .seq_reg_maxwait        (seq_reg_maxwait),
    .seq_reg_overload       (seq_reg_overload),
    .schedule_restart       (schedule_restart),
    .status_force           (status_force),
    .status_hold            (mode_status_hold),
    .step_ctrl              (sch_seq_step.ctrl),
    .overloaded             (ovl_seq_overloaded),
    .minwait_elapsed        (u_status.minwait_elapsed),
    .fail_held              (u_status.fail_held),
    .step_timer             (u_schedule.step_timer),
    .step_advance           (u_schedule.step_advance),
    .step_jump              (u_schedule.step_jump),
    .minwait_timer          (u_status.minwait_timer),
    .maxwait_timer          (u_status.maxwait_timer),
    .good_run               (u_status.u_good_run.run_count),
    .all_good               (u_status.all_good),
    .fail_run               (u_status.u_fail_run.run_count),
    .pair_failing           (u_status.pair_failing),
    .far_end_run            (u_status.u_far_end_run.run_count),
    .all_far_end            (u_status.all_far_end),
    .active_run             (u_overload.u_active_run.run_count),
    .negated                (sts_seq_negated),
    .negated_run            (u_status.u_negated_run.run_count),
    .windup_run             (u_windup_run.run_count),
    .collapse               (col_seq_fire)
);
