// Start-up sequencer

module bgt_seq
  import bgt_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  phase_e                                              phs_seq_phase,
    input  role_e                                               phs_seq_role,
    input  logic                                                top_seq_training,
    input  slicer_error_t [     NUM_PAIRS-1:0][      LANES-1:0] pair_seq_error,
    input  soft_symbol_t  [     NUM_PAIRS-1:0][      LANES-1:0] pair_seq_residual,
    input  pam_code_t     [     NUM_PAIRS-1:0][      LANES-1:0] pair_seq_decision,
    input  adc_sample_t   [     NUM_PAIRS-1:0][        LANES:0] pair_seq_regressor,
    input  adc_sample_t   [     NUM_PAIRS-1:0][      LANES-1:0] adc_seq_sample,
    input  logic signed   [ TIMING_FREQ_W-1:0]                  tr_seq_freq,
    input  seq_config_t                                         reg_seq_config,
    input  logic          [TIMING_LIMIT_W-1:0]                  reg_seq_freq_limit,
    input  sched_step_t   [   SCHED_STEPS-1:0]                  reg_seq_sched,
    input  logic                                                reg_seq_retrain,
    output adapt_ctrl_t   [     NUM_PAIRS-1:0]                  seq_pair_adapt_ctrl,
    output logic          [   ADAPT_UNITS-1:0]                  seq_pair_reinit,
    output logic          [     NUM_PAIRS-1:0][ADAPT_UNITS-1:0] seq_pair_own_reinit,
    output logic          [     NUM_PAIRS-1:0]                  seq_pair_alt_start,
    output timing_mode_e                                        seq_tr_mode,
    output logic                                                seq_tr_reinit,
    output logic                                                seq_tr_windup_clear,
    output agc_mode_e                                           seq_agc_mode,
    output logic                                                seq_agc_reinit,
    output logic                                                seq_ctl_loc_rcvr_status,
    output pair_average_t [     NUM_PAIRS-1:0]                  seq_reg_average,
    output seq_status_t                                         seq_reg_status,
    output logic                                                seq_reg_maxwait,
    output logic                                                seq_reg_retrain,
    output logic          [     NUM_PAIRS-1:0]                  seq_reg_overload
);

  localparam logic [ADAPT_UNITS-1:0] EQUALIZER_UNITS = (ADAPT_UNITS'(1) << ADAPT_FFE)
      | (ADAPT_UNITS'(1) << ADAPT_DFE) | (ADAPT_UNITS'(1) << ADAPT_GAIN);

  // The frequency is wound up above seven eighths of its clamp, 224 * L against 256 * L
  localparam int WINDUP_SUM_W = TIMING_FREQ_W + 1;
  localparam int WINDUP_HIGH_SHIFT = 8;
  localparam int WINDUP_LOW_SHIFT = 5;

  typedef logic signed [WINDUP_SUM_W-1:0] windup_sum_t;

  phase_e phase_previous;
  logic phase_change;
  logic idle_entry;
  logic follower_training_entry;
  logic cold_restart;
  logic schedule_restart;
  logic average_restart;
  logic unit_reinit;
  logic equalizer_kept;
  logic status_force;
  logic sts_seq_expiry;
  logic sts_seq_far_end;
  sched_index_t sch_seq_index;
  sched_step_t sch_seq_step;
  adapt_ctrl_t step_adapt;
  timing_mode_e mode_timing;
  logic mode_agc;
  logic mode_agc_down_only;
  logic mode_status_hold;
  logic mode_gate;
  adapt_ctrl_t source_adapt;
  logic [NUM_PAIRS-1:0] mse_gated;
  logic [NUM_PAIRS-1:0] ovl_seq_active;
  logic [NUM_PAIRS-1:0] ovl_seq_overloaded;
  logic [NUM_PAIRS-1:0] sts_seq_failing;
  logic [NUM_PAIRS-1:0] sts_seq_negated;
  logic [NUM_PAIRS-1:0] sts_seq_good;
  logic [NUM_PAIRS-1:0] col_seq_fire;
  logic col_seq_jump;
  logic start_clear;
  logic [NUM_PAIRS-1:0] pair_restart;
  logic [NUM_PAIRS-1:0] signal_restart;
  logic timing_holdoff;
  logic [1:0] timing_holdoff_delay;
  logic timing_coast;
  logic timing_track_coast;
  logic [NUM_PAIRS-1:0] timing_counted;
  logic [NUM_PAIRS-1:0] average_enable;
  windup_sum_t windup_limit_high;
  windup_sum_t windup_limit_low;
  windup_sum_t windup_high_excess;
  windup_sum_t windup_low_excess;
  logic windup_wound;
  logic windup_active;
  logic windup_restart;
  logic windup_run_fire;
  logic windup_fire;
  logic [ADAPT_UNITS-1:0] windup_reinit;

  // Track the phase of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_previous <= PHASE_IDLE;
    end else begin
      phase_previous <= phs_seq_phase;
    end
  end

  assign phase_change = (phs_seq_phase != phase_previous);
  assign idle_entry = phase_change && (phs_seq_phase == PHASE_IDLE);
  assign follower_training_entry = phase_change && (phs_seq_phase == PHASE_TRAINING)
      && (phs_seq_role == ROLE_FOLLOWER);

  // Decode the restarts of this cycle
  // RETRAIN reinitializes the units even in a warm IDLE entry, but only a cold IDLE entry resets the
  // timing loop and the gain code.
  assign cold_restart = idle_entry && !reg_seq_config.warm_restart;
  assign schedule_restart = phase_change || sts_seq_expiry || windup_fire || reg_seq_retrain;
  assign average_restart = (phase_change
      && ((phs_seq_phase == PHASE_SILENT) || (phs_seq_phase == PHASE_TRAINING)))
      || sts_seq_expiry || windup_fire || reg_seq_retrain;
  assign unit_reinit = cold_restart || reg_seq_retrain
      || (sts_seq_expiry && (phs_seq_phase == PHASE_TRAINING));
  assign status_force = (phs_seq_phase == PHASE_IDLE) || follower_training_entry || sts_seq_expiry
      || windup_fire || reg_seq_retrain;

  // Keep the follower's equalizer over a TRAINING restart
  // Its TRAINING steps gate the FFE, DFE and gain trim by MSE_GATE, and from their initial values no
  // pair would reach the gate. A cold restart happens in IDLE, so it is never kept.
  assign equalizer_kept = (phs_seq_phase == PHASE_TRAINING) && (phs_seq_role == ROLE_FOLLOWER);

  // Restart the equalizer of every pair after a windup
  assign windup_reinit = {ADAPT_UNITS{windup_fire}} & EQUALIZER_UNITS;

  assign seq_pair_reinit = (({ADAPT_UNITS{unit_reinit}}
      & ~({ADAPT_UNITS{equalizer_kept}} & EQUALIZER_UNITS)) | windup_reinit) & ~reg_seq_config.freeze;

  // Restart the equalizer of a negated or collapsed pair alone
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_own_reinit
    assign seq_pair_own_reinit[pair] = {ADAPT_UNITS{sts_seq_negated[pair] || col_seq_fire[pair]}}
        & EQUALIZER_UNITS & ~reg_seq_config.freeze;
  end

  assign seq_tr_reinit = cold_restart;
  assign seq_agc_reinit = cold_restart;

  // Test |I| against 224 * L
  // I > 224 * L is the sign of 256 * L - 32 * L - I, and I < -224 * L that of 256 * L - 32 * L + I.
  // Each test is one sum of three terms, so no magnitude or product is formed ahead of it. I and L
  // are registers, so the test reads both as held in this cycle.
  assign windup_limit_high = windup_sum_t'(reg_seq_freq_limit) <<< WINDUP_HIGH_SHIFT;
  assign windup_limit_low = windup_sum_t'(reg_seq_freq_limit) <<< WINDUP_LOW_SHIFT;
  assign windup_high_excess = windup_limit_high - windup_limit_low - windup_sum_t'(tr_seq_freq);
  assign windup_low_excess = windup_limit_high - windup_limit_low + windup_sum_t'(tr_seq_freq);
  assign windup_wound = windup_high_excess[WINDUP_SUM_W-1] || windup_low_excess[WINDUP_SUM_W-1];

  // Count the wound-up run of the follower in SILENT
  assign windup_active = (phs_seq_role == ROLE_FOLLOWER) && (phs_seq_phase == PHASE_SILENT)
      && !reg_seq_config.software;
  assign windup_restart = !windup_active || schedule_restart;

  bgt_seq_run #(
      .RUNS(1)
  ) u_windup_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(windup_wound),
      .seq_run_restart  (windup_restart),
      .seq_run_pause    (1'b0),
      .reg_run_length   (hold_time_t'(WINDUP_HOLD)),
      .run_seq_fire     (windup_run_fire)
  );

  // Fire only where the rule acts
  // The count held in the first cycle outside the rule may still be full, so the fire is gated
  // as well as the counter restarted.
  assign windup_fire = windup_run_fire && windup_active;
  assign seq_tr_windup_clear = windup_fire;

  // Step through the schedule
  bgt_seq_schedule u_schedule (
      .clk               (clk),
      .rst_n             (rst_n),
      .phs_sch_phase     (phs_seq_phase),
      .phs_sch_role      (phs_seq_role),
      .seq_sch_restart   (schedule_restart),
      .seq_sch_jump      (col_seq_jump),
      .reg_sch_jump_index(reg_seq_config.collapse_step),
      .sts_sch_far_end   (sts_seq_far_end),
      .reg_sch_start     (reg_seq_config.start),
      .reg_sch_table     (reg_seq_sched),
      .sch_seq_index     (sch_seq_index),
      .sch_seq_step      (sch_seq_step)
  );

  // Select the step or the software control
  assign step_adapt.enable = sch_seq_step.ctrl.adapt;
  assign step_adapt.residual = sch_seq_step.ctrl.residual;
  assign step_adapt.step = sch_seq_step.step;

  assign source_adapt = reg_seq_config.software ? reg_seq_config.software_adapt : step_adapt;

  always_comb begin
    mode_timing = sch_seq_step.ctrl.timing;
    mode_agc = sch_seq_step.ctrl.agc;
    mode_agc_down_only = sch_seq_step.ctrl.agc_down_only;
    mode_status_hold = sch_seq_step.ctrl.status_hold;
    mode_gate = sch_seq_step.ctrl.gate;
    if (reg_seq_config.software) begin
      mode_timing = reg_seq_config.software_ctrl.timing;
      mode_agc = reg_seq_config.software_ctrl.agc;
      mode_agc_down_only = reg_seq_config.software_ctrl.agc_down_only;
      mode_status_hold = 1'b0;
      mode_gate = 1'b0;
    end
  end

  // Gate the adaptation of each pair
  // The MSE gate reads the average held in this cycle, as the hold-off does, so a pair adapts
  // again in the cycle after its average falls below MSE_GATE.
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_adapt
    assign mse_gated[pair] = mode_gate && (seq_reg_average[pair].mse >= reg_seq_config.mse_gate);

    assign seq_pair_adapt_ctrl[pair].enable = source_adapt.enable & ~reg_seq_config.freeze
        & ~{ADAPT_UNITS{ovl_seq_active[pair]}} & ~({ADAPT_UNITS{mse_gated[pair]}} & EQUALIZER_UNITS);
    assign seq_pair_adapt_ctrl[pair].residual = source_adapt.residual;
    assign seq_pair_adapt_ctrl[pair].step = source_adapt.step;
  end

  // Delay the hold-off coast by the detector pipeline
  // The loop update at the end of cycle c uses the detector sums of cycle c - 2, so it coasts when
  // a timing pair was held off then.
  assign timing_holdoff = |(ovl_seq_active & reg_seq_config.timing_pairs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_holdoff_delay <= '0;
    end else begin
      timing_holdoff_delay <= {timing_holdoff_delay[0], timing_holdoff};
    end
  end

  // Set the timing mode
  assign timing_coast = timing_holdoff_delay[1];
  assign timing_counted = reg_seq_config.timing_pairs & reg_seq_config.status_pairs;
  assign timing_track_coast = (timing_counted != '0)
      && ((sts_seq_failing & timing_counted) == timing_counted) && (phs_seq_phase != PHASE_IDLE);

  // Coast in TRACK, and only there, while every counted timing pair fails outside IDLE, so that
  // the loop keeps its frequency while the decisions may not follow the partner.
  always_comb begin
    seq_tr_mode = mode_timing;
    if (phs_seq_role == ROLE_LEADER) begin
      seq_tr_mode = TIMING_HOLD;
    end else if (timing_coast
        && ((mode_timing == TIMING_ACQUIRE) || (mode_timing == TIMING_TRACK))) begin
      seq_tr_mode = TIMING_COAST;
    end else if (timing_track_coast && (mode_timing == TIMING_TRACK)) begin
      seq_tr_mode = TIMING_COAST;
    end
  end

  // Set the gain-loop mode
  // A frozen gain trim stops every gain step, rail steps included, because it could not take the
  // compensation.
  always_comb begin
    seq_agc_mode = AGC_OFF;
    if (reg_seq_config.freeze[ADAPT_GAIN]) begin
      seq_agc_mode = AGC_FROZEN;
    end else if (mode_agc) begin
      seq_agc_mode = mode_agc_down_only ? AGC_DOWN_ONLY : AGC_ON;
    end
  end

  // Hold off the overloaded pairs
  bgt_seq_overload u_overload (
      .clk                (clk),
      .rst_n              (rst_n),
      .adc_ovl_sample     (adc_seq_sample),
      .reg_ovl_fail_cycles(reg_seq_config.overload_fail),
      .ovl_seq_active     (ovl_seq_active),
      .ovl_seq_event      (seq_reg_overload),
      .ovl_seq_overloaded (ovl_seq_overloaded)
  );

  // Average the error, signal, residual and polarity of each pair
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_average
    assign average_enable[pair] = (phs_seq_phase != PHASE_IDLE) && !ovl_seq_active[pair];
    assign pair_restart[pair] = average_restart || sts_seq_negated[pair] || col_seq_fire[pair];
    assign signal_restart[pair] = average_restart || col_seq_fire[pair];

    bgt_seq_average #(
        .SAMPLE_W   (ERR_W),
        .SCALE_SHIFT(AVERAGE_FRAC),
        .CLEAR_VALUE(AVERAGE_MAX)
    ) u_mse (
        .clk            (clk),
        .rst_n          (rst_n),
        .pair_avg_sample(pair_seq_error[pair]),
        .reg_avg_shift  (reg_seq_config.mse_shift),
        .seq_avg_enable (average_enable[pair]),
        .seq_avg_clear  (pair_restart[pair]),
        .avg_seq_value  (seq_reg_average[pair].mse)
    );

    bgt_seq_average #(
        .SAMPLE_W   (CODE_W),
        .SCALE_SHIFT(2 * SOFT_FRAC + AVERAGE_FRAC),
        .CLEAR_VALUE('0)
    ) u_signal (
        .clk            (clk),
        .rst_n          (rst_n),
        .pair_avg_sample(pair_seq_decision[pair]),
        .reg_avg_shift  (reg_seq_config.signal_shift),
        .seq_avg_enable (average_enable[pair]),
        .seq_avg_clear  (signal_restart[pair]),
        .avg_seq_value  (seq_reg_average[pair].signal)
    );

    bgt_seq_average #(
        .SAMPLE_W   (SOFT_W),
        .SCALE_SHIFT(AVERAGE_FRAC),
        .CLEAR_VALUE('0)
    ) u_residual (
        .clk            (clk),
        .rst_n          (rst_n),
        .pair_avg_sample(pair_seq_residual[pair]),
        .reg_avg_shift  (reg_seq_config.residual_shift),
        .seq_avg_enable (average_enable[pair]),
        .seq_avg_clear  (average_restart),
        .avg_seq_value  (seq_reg_average[pair].residual)
    );

    bgt_seq_polarity u_polarity (
        .clk              (clk),
        .rst_n            (rst_n),
        .pair_pol_sample  (pair_seq_regressor[pair]),
        .pair_pol_decision(pair_seq_decision[pair]),
        .seq_pol_enable   (average_enable[pair]),
        .seq_pol_clear    (pair_restart[pair]),
        .pol_seq_value    (seq_reg_average[pair].polarity)
    );
  end

  // Qualify the status and run the timers
  bgt_seq_status u_status (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phs_sts_phase        (phs_seq_phase),
      .top_sts_training     (top_seq_training),
      .seq_sts_phase_change (phase_change),
      .seq_sts_restart      (schedule_restart),
      .seq_sts_force        (status_force),
      .seq_sts_hold         (mode_status_hold),
      .seq_sts_far_end_step (sch_seq_step.ctrl.exit_far_end),
      .reg_sts_retrain      (reg_seq_retrain),
      .reg_sts_software     (reg_seq_config.software),
      .col_sts_fire         (col_seq_fire),
      .avg_sts_average      (seq_reg_average),
      .ovl_sts_active       (ovl_seq_active),
      .ovl_sts_overloaded   (ovl_seq_overloaded),
      .reg_sts_threshold    (reg_seq_config.threshold),
      .reg_sts_pairs        (reg_seq_config.status_pairs),
      .reg_sts_ok_hold      (reg_seq_config.ok_hold),
      .reg_sts_fail_hold    (reg_seq_config.fail_hold),
      .reg_sts_far_end_hold (reg_seq_config.far_end_hold),
      .reg_sts_far_end_level(reg_seq_config.far_end_level),
      .reg_sts_minwait      (reg_seq_config.minwait),
      .reg_sts_maxwait      (reg_seq_config.maxwait),
      .sts_seq_status       (seq_ctl_loc_rcvr_status),
      .sts_seq_far_end      (sts_seq_far_end),
      .sts_seq_expiry       (sts_seq_expiry),
      .sts_seq_drop         (seq_reg_retrain),
      .sts_seq_good         (sts_seq_good),
      .sts_seq_failing      (sts_seq_failing),
      .sts_seq_negated      (sts_seq_negated)
  );

  assign seq_reg_maxwait = sts_seq_expiry;

  // Restart a collapsed pair of the leader from its other start
  // Every start bit clears at the end of each IDLE cycle and with every restart of all the averages.
  assign start_clear = (phs_seq_phase == PHASE_IDLE) || average_restart;

  bgt_seq_collapse u_collapse (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phs_col_phase        (phs_seq_phase),
      .phs_col_role         (phs_seq_role),
      .seq_col_step_collapse(sch_seq_step.ctrl.collapse),
      .seq_col_restart      (schedule_restart),
      .seq_col_start_clear  (start_clear),
      .sts_col_status       (seq_ctl_loc_rcvr_status),
      .reg_col_software     (reg_seq_config.software),
      .reg_col_ffe_frozen   (reg_seq_config.freeze[ADAPT_FFE]),
      .reg_col_pairs        (reg_seq_config.status_pairs),
      .reg_col_failing_hold (reg_seq_config.collapse_failing_hold),
      .reg_col_slow_hold    (reg_seq_config.collapse_slow_hold),
      .sts_col_good         (sts_seq_good),
      .sts_col_failing      (sts_seq_failing),
      .col_seq_fire         (col_seq_fire),
      .col_seq_jump         (col_seq_jump),
      .col_seq_alt_start    (seq_pair_alt_start),
      .col_seq_alt_held     (seq_reg_status.alt_start)
  );

  // Report the step, far-end flag and hold-offs
  assign seq_reg_status.step = sch_seq_index;
  assign seq_reg_status.far_end = sts_seq_far_end;
  assign seq_reg_status.holdoff = ovl_seq_active;

endmodule
