// Sequencer status and timers

module bgt_seq_status
  import bgt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  phase_e                               phs_sts_phase,
    input  logic                                 top_sts_training,
    input  logic                                 seq_sts_phase_change,
    input  logic                                 seq_sts_restart,
    input  logic                                 seq_sts_force,
    input  logic                                 seq_sts_hold,
    input  logic                                 seq_sts_far_end_step,
    input  logic                                 reg_sts_retrain,
    input  logic                                 reg_sts_software,
    input  logic           [      NUM_PAIRS-1:0] col_sts_fire,
    input  pair_average_t  [      NUM_PAIRS-1:0] avg_sts_average,
    input  logic           [      NUM_PAIRS-1:0] ovl_sts_active,
    input  logic           [      NUM_PAIRS-1:0] ovl_sts_overloaded,
    input  set_threshold_t [                1:0] reg_sts_threshold,
    input  logic           [      NUM_PAIRS-1:0] reg_sts_pairs,
    input  hold_time_t                           reg_sts_ok_hold,
    input  hold_time_t                           reg_sts_fail_hold,
    input  hold_time_t                           reg_sts_far_end_hold,
    input  average_t                             reg_sts_far_end_level,
    input  logic           [STEP_DURATION_W-1:0] reg_sts_minwait,
    input  logic           [STEP_DURATION_W-1:0] reg_sts_maxwait,
    output logic                                 sts_seq_status,
    output logic                                 sts_seq_far_end,
    output logic                                 sts_seq_expiry,
    output logic                                 sts_seq_drop,
    output logic           [      NUM_PAIRS-1:0] sts_seq_good,
    output logic           [      NUM_PAIRS-1:0] sts_seq_failing,
    output logic           [      NUM_PAIRS-1:0] sts_seq_negated
);

  localparam int TIMER_W = STEP_DURATION_W + TIMER_TICK_SHIFT;

  typedef logic [TIMER_W-1:0] timer_t;

  localparam timer_t TIMER_MAX = '1;

  set_threshold_t threshold;
  logic [NUM_PAIRS-1:0] pair_good;
  logic [NUM_PAIRS-1:0] pair_failing;
  logic [NUM_PAIRS-1:0] pair_far_end;
  logic [NUM_PAIRS-1:0] pair_positive;
  logic [NUM_PAIRS-1:0] pair_negative;
  logic all_good;
  logic all_far_end;
  logic run_restart;
  logic good_restart;
  logic good_pause;
  logic good_fire;
  logic [NUM_PAIRS-1:0] fail_fire;
  logic [NUM_PAIRS-1:0] fail_held;
  logic [NUM_PAIRS-1:0] negated_restart;
  logic [NUM_PAIRS-1:0] negated_fire;
  logic far_end_restart;
  logic far_end_fire;
  logic evaluate;
  logic status_rise;
  logic status_fall;
  logic status_next;
  timer_t minwait_timer;
  logic minwait_elapsed;
  timer_t maxwait_timer;
  timer_t maxwait_limit;
  logic maxwait_counting;

  // Qualify each pair against the thresholds of the symbol set
  assign threshold = reg_sts_threshold[top_sts_training];

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_negative[p] = avg_sts_average[p].polarity[POLARITY_W-1];
      pair_positive[p] = !pair_negative[p] && (avg_sts_average[p].polarity != '0);
      pair_good[p] = (avg_sts_average[p].signal >= threshold.signal)
          && (avg_sts_average[p].mse < threshold.mse_ok) && pair_positive[p];
      pair_failing[p] = (avg_sts_average[p].mse > threshold.mse_fail)
          || (avg_sts_average[p].signal < threshold.signal) || pair_negative[p]
          || ovl_sts_overloaded[p];
      pair_far_end[p] = (avg_sts_average[p].residual >= reg_sts_far_end_level);
    end
  end

  assign sts_seq_good = pair_good;
  assign sts_seq_failing = pair_failing;

  assign all_good = &(pair_good | ~reg_sts_pairs);
  assign all_far_end = &(pair_far_end | ~reg_sts_pairs);

  // Run the good and failing counters
  // The good run also pauses while a counted pair is held off, because its averages are frozen
  // then and must not qualify the status. A collapse restart starts the good run again but keeps
  // the failing runs.
  assign run_restart = seq_sts_force || seq_sts_restart || (phs_sts_phase == PHASE_IDLE);
  assign good_restart = run_restart || (|col_sts_fire);
  assign good_pause = seq_sts_hold || (|(ovl_sts_active & reg_sts_pairs));

  bgt_seq_run #(
      .RUNS(1)
  ) u_good_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(all_good),
      .seq_run_restart  (good_restart),
      .seq_run_pause    (good_pause),
      .reg_run_length   (reg_sts_ok_hold),
      .run_seq_fire     (good_fire)
  );

  bgt_seq_run #(
      .RUNS(NUM_PAIRS)
  ) u_fail_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(pair_failing),
      .seq_run_restart  ({NUM_PAIRS{run_restart}}),
      .seq_run_pause    ({NUM_PAIRS{seq_sts_hold}}),
      .reg_run_length   (reg_sts_fail_hold),
      .run_seq_fire     (fail_fire)
  );

  assign fail_held = fail_fire & reg_sts_pairs;

  // Find the pairs that decide the negated symbols
  assign negated_restart = {NUM_PAIRS{run_restart || reg_sts_software}} | negated_fire
      | col_sts_fire;

  bgt_seq_run #(
      .RUNS(NUM_PAIRS)
  ) u_negated_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(pair_negative),
      .seq_run_restart  (negated_restart),
      .seq_run_pause    ({NUM_PAIRS{seq_sts_hold}}),
      .reg_run_length   (reg_sts_fail_hold),
      .run_seq_fire     (negated_fire)
  );

  assign sts_seq_negated = negated_fire & ~{NUM_PAIRS{reg_sts_software}}
      & {NUM_PAIRS{phs_sts_phase != PHASE_IDLE}};

  // Decide the status, NOT_OK first
  assign evaluate = (phs_sts_phase != PHASE_IDLE) && !seq_sts_hold;
  assign status_rise = evaluate && good_fire && minwait_elapsed;
  assign status_fall = evaluate && (|fail_held);

  always_comb begin
    status_next = sts_seq_status;
    if (seq_sts_force || status_fall) begin
      status_next = 1'b0;
    end else if (status_rise) begin
      status_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_seq_status <= 1'b0;
    end else begin
      sts_seq_status <= status_next;
    end
  end

  assign sts_seq_drop = sts_seq_status && !status_next && (phs_sts_phase == PHASE_DATA);

  // Detect the far end during far-end steps only
  assign far_end_restart = !seq_sts_far_end_step;

  bgt_seq_run #(
      .RUNS(1)
  ) u_far_end_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(all_far_end),
      .seq_run_restart  (far_end_restart),
      .seq_run_pause    (1'b0),
      .reg_run_length   (reg_sts_far_end_hold),
      .run_seq_fire     (far_end_fire)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_seq_far_end <= 1'b0;
    end else if (seq_sts_restart) begin
      sts_seq_far_end <= 1'b0;
    end else if (far_end_fire) begin
      sts_seq_far_end <= 1'b1;
    end
  end

  // Time minwait from leaving IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      minwait_timer <= '0;
    end else if ((phs_sts_phase == PHASE_IDLE) || reg_sts_retrain) begin
      minwait_timer <= '0;
    end else if (minwait_timer != TIMER_MAX) begin
      minwait_timer <= minwait_timer + 1'b1;
    end
  end

  assign minwait_elapsed = (minwait_timer >= (timer_t'(reg_sts_minwait) << TIMER_TICK_SHIFT));

  // Time maxwait over the cycles in SILENT and TRAINING with the status NOT_OK
  assign maxwait_counting = ((phs_sts_phase == PHASE_SILENT) || (phs_sts_phase == PHASE_TRAINING))
      && !sts_seq_status && !seq_sts_phase_change;
  assign maxwait_limit = timer_t'(reg_sts_maxwait) << TIMER_TICK_SHIFT;
  assign sts_seq_expiry = maxwait_counting && (reg_sts_maxwait != '0)
      && (maxwait_timer >= maxwait_limit);

  // Count towards the expiry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maxwait_timer <= '0;
    end else if (!maxwait_counting || sts_seq_expiry) begin
      maxwait_timer <= '0;
    end else if (maxwait_timer != TIMER_MAX) begin
      maxwait_timer <= maxwait_timer + 1'b1;
    end
  end

endmodule
