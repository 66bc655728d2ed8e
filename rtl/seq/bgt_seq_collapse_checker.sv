// Collapse restart checker

module bgt_seq_collapse_checker
  import bgt_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input phase_e                                            phs_seq_phase,
    input role_e                                             phs_seq_role,
    input logic                                              top_seq_training,
    input logic                                              status_held,
    input seq_config_t                                       reg_seq_config,
    input sched_step_t   [SCHED_STEPS-1:0]                   reg_seq_sched,
    input logic                                              reg_seq_retrain,
    input logic                                              seq_reg_maxwait,
    input logic                                              seq_tr_windup_clear,
    input pair_average_t [  NUM_PAIRS-1:0]                   seq_reg_average,
    input seq_status_t                                       seq_reg_status,
    input logic          [  NUM_PAIRS-1:0][ADAPT_UNITS-1:0] seq_pair_own_reinit,
    input logic          [  NUM_PAIRS-1:0]                   seq_pair_alt_start,
    input logic          [  NUM_PAIRS-1:0]                   overloaded,
    input sched_step_t                                       sched_step,
    input logic [STEP_DURATION_W+TIMER_TICK_SHIFT-1:0]       step_timer,
    input logic                                              step_jump,
    input logic          [  NUM_PAIRS-1:0]                   collapse,
    input logic          [  NUM_PAIRS-1:0]                   alt_start,
    input hold_time_t    [  NUM_PAIRS-1:0]                   collapse_run,
    input hold_time_t    [  NUM_PAIRS-1:0]                   slow_run,
    input hold_time_t                                        good_run,
    input hold_time_t    [  NUM_PAIRS-1:0]                   fail_run,
    input hold_time_t    [  NUM_PAIRS-1:0]                   negated_run
);

  localparam logic [ADAPT_UNITS-1:0] EQUALIZER_UNITS =
      ADAPT_UNITS'((1 << ADAPT_FFE) | (1 << ADAPT_DFE) | (1 << ADAPT_GAIN));
  localparam hold_time_t RUN_MAX = '1;

  typedef int unsigned count_t;

  logic edge_seen;
  phase_e phase_previous;
  logic phase_change;
  logic restart_expected;
  logic clear_expected;
  set_threshold_t threshold;
  logic [NUM_PAIRS-1:0] good_expected;
  logic [NUM_PAIRS-1:0] failing_expected;
  logic rule_acts;
  logic [NUM_PAIRS-1:0] acts_expected;
  logic [NUM_PAIRS-1:0] fire_expected;
  logic fire_any;
  count_t collapse_count[NUM_PAIRS];
  count_t slow_count[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] alt_expected;
  logic [NUM_PAIRS-1:0] alt_next_expected;
  sched_index_t start_expected;
  sched_step_t jump_entry;

  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Decide whether a run fires, a length of 0 turning it off
  function automatic logic run_fires(logic condition, count_t count, hold_time_t length);
    return condition && (length != 0) && (count + 1 >= count_t'(length));
  endfunction

  // Advance a run count, stopping at the top of the register and staying at 0 with a length of 0
  function automatic count_t run_next(logic restart, logic condition, count_t count,
                                      hold_time_t length);
    if (restart || !condition || (length == 0)) begin
      return 0;
    end
    return (count < count_t'(RUN_MAX)) ? count + 1 : count;
  endfunction

  // Find the restarts of the schedule and of every average
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_previous <= PHASE_IDLE;
    end else begin
      phase_previous <= phs_seq_phase;
    end
  end

  assign phase_change = (phs_seq_phase != phase_previous);
  assign restart_expected = phase_change || seq_reg_maxwait || seq_tr_windup_clear
      || reg_seq_retrain;
  assign clear_expected = (phs_seq_phase == PHASE_IDLE) || seq_reg_maxwait || seq_tr_windup_clear
      || reg_seq_retrain || (phase_change
      && ((phs_seq_phase == PHASE_SILENT) || (phs_seq_phase == PHASE_TRAINING)));
  assign start_expected = reg_seq_config.start[phs_seq_role][phs_seq_phase];
  assign jump_entry = reg_seq_sched[reg_seq_config.collapse_step];

  // Qualify the pairs from the held averages
  assign threshold = reg_seq_config.threshold[top_seq_training];

  always_comb begin
    longint polarity;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      polarity = longint'($signed(seq_reg_average[p].polarity));
      good_expected[p] = (seq_reg_average[p].signal >= threshold.signal)
          && (seq_reg_average[p].mse < threshold.mse_ok) && (polarity > 0);
      failing_expected[p] = (seq_reg_average[p].mse > threshold.mse_fail)
          || (seq_reg_average[p].signal < threshold.signal) || (polarity < 0) || overloaded[p];
    end
  end

  // Fire on either run of a counted pair of the leader in a COLLAPSE step of TRAINING
  assign rule_acts = (phs_seq_role == ROLE_LEADER) && (phs_seq_phase == PHASE_TRAINING)
      && sched_step.ctrl.collapse && !reg_seq_config.software && !status_held
      && !reg_seq_config.freeze[ADAPT_FFE];

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      acts_expected[p] = rule_acts && reg_seq_config.status_pairs[p];
      fire_expected[p] = acts_expected[p] && (
          run_fires(failing_expected[p], collapse_count[p], reg_seq_config.collapse_failing_hold)
          || run_fires(!good_expected[p], slow_count[p], reg_seq_config.collapse_slow_hold));
    end
  end

  assign fire_any = |fire_expected;

  // Count the runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        collapse_count[p] <= 0;
        slow_count[p] <= 0;
      end
    end else begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        collapse_count[p] <= run_next(
            !acts_expected[p] || restart_expected || fire_any, failing_expected[p],
            collapse_count[p], reg_seq_config.collapse_failing_hold
        );
        slow_count[p] <= run_next(
            !acts_expected[p] || restart_expected || fire_any, !good_expected[p], slow_count[p],
            reg_seq_config.collapse_slow_hold
        );
      end
    end
  end

  // Keep the start bits, a clear over an inversion
  assign alt_next_expected = clear_expected ? '0 : (alt_expected ^ fire_expected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alt_expected <= '0;
    end else begin
      alt_expected <= alt_next_expected;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Follow the rule exactly
  a_collapse_rule :
  assert property (collapse == fire_expected);

  a_collapse_start :
  assert property (alt_start == alt_expected);

  // Give the FFE the start as it stands after this cycle
  a_collapse_start_seen :
  assert property (seq_pair_alt_start == alt_next_expected);

  // Jump only with a firing, and never over a restart of the schedule
  a_collapse_jump :
  assert property (step_jump == (fire_any && !restart_expected));

  a_collapse_jump_step :
  assert property (step_jump |=> seq_reg_status.step == $past(reg_seq_config.collapse_step)
      && sched_step == $past(jump_entry) && step_timer == '0);

  a_collapse_restart_wins :
  assert property (fire_any && restart_expected |=> seq_reg_status.step == $past(start_expected));

  // Restart every collapse run after any firing
  a_collapse_runs_restart :
  assert property (fire_any |=> collapse_run == '0 && slow_run == '0 && good_run == '0);

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair

    a_collapse_run :
    assert property (count_t'(collapse_run[p]) == collapse_count[p]);

    a_collapse_slow_run :
    assert property (count_t'(slow_run[p]) == slow_count[p]);

    // Fire only under every condition of the rule
    a_collapse_conditions :
    assert property (collapse[p] |-> phs_seq_role == ROLE_LEADER && phs_seq_phase == PHASE_TRAINING
        && sched_step.ctrl.collapse && !reg_seq_config.software && !status_held
        && !reg_seq_config.freeze[ADAPT_FFE] && reg_seq_config.status_pairs[p]);

    // Never fire or count by a run whose hold is 0
    a_collapse_hold_off :
    assert property (collapse[p] |-> (reg_seq_config.collapse_failing_hold != 0
        && failing_expected[p]) || (reg_seq_config.collapse_slow_hold != 0 && !good_expected[p]));

    a_collapse_run_off :
    assert property (reg_seq_config.collapse_failing_hold == 0 |=> collapse_run[p] == '0);

    a_slow_run_off :
    assert property (reg_seq_config.collapse_slow_hold == 0 |=> slow_run[p] == '0);

    // Change the start bit only at a firing or a clear
    a_collapse_start_change :
    assert property (edge_seen && alt_start[p] != $past(alt_start[p]) |-> $past(
        collapse[p] || clear_expected
    ));

    a_collapse_start_clear :
    assert property (clear_expected |=> !alt_start[p]);

    // Reinitialize the pair's unfrozen FFE, DFE and gain trim and restart its averages and runs
    a_collapse_reinit :
    assert property (collapse[p] |-> seq_pair_own_reinit[p] == (EQUALIZER_UNITS
        & ~reg_seq_config.freeze));

    a_collapse_averages :
    assert property (collapse[p] |=> seq_reg_average[p].mse == AVERAGE_MAX
        && seq_reg_average[p].signal == '0 && seq_reg_average[p].polarity == '0);

    a_collapse_pair_runs :
    assert property (collapse[p] |=> negated_run[p] == '0);

    // Keep counting the pair's status failing run through a firing
    // A firing comes only in TRAINING with software mode clear, so the failing run restarts only
    // with the schedule there and pauses only in a step that holds the status.
    a_collapse_keeps_fail_run :
    assert property (collapse[p] && !restart_expected && !sched_step.ctrl.status_hold |=>
        fail_run[p] == ($past(failing_expected[p]) ? (($past(fail_run[p]) == RUN_MAX) ? RUN_MAX
        : $past(fail_run[p]) + 1'b1) : '0));
  end

endmodule

bind bgt_seq bgt_seq_collapse_checker u_collapse_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .phs_seq_phase      (phs_seq_phase),
    .phs_seq_role       (phs_seq_role),
    .top_seq_training   (top_seq_training),
    .status_held        (seq_ctl_loc_rcvr_status),
    .reg_seq_config     (reg_seq_config),
    .reg_seq_sched      (reg_seq_sched),
    .reg_seq_retrain    (reg_seq_retrain),
    .seq_reg_maxwait    (seq_reg_maxwait),
    .seq_tr_windup_clear(seq_tr_windup_clear),
    .seq_reg_average    (seq_reg_average),
    .seq_reg_status     (seq_reg_status),
    .seq_pair_own_reinit(seq_pair_own_reinit),
    .seq_pair_alt_start (seq_pair_alt_start),
    .overloaded         (ovl_seq_overloaded),
    .sched_step         (sch_seq_step),
    .step_timer         (u_schedule.step_timer),
    .step_jump          (u_schedule.step_jump),
    .collapse           (col_seq_fire),
    .alt_start          (u_collapse.alt_start),
    .collapse_run       (u_collapse.u_collapse_run.run_count),
    .slow_run           (u_collapse.u_slow_run.run_count),
    .good_run           (u_status.u_good_run.run_count),
    .fail_run           (u_status.u_fail_run.run_count),
    .negated_run        (u_status.u_negated_run.run_count)
);
