// Sequencer collapse restart

module bgt_seq_collapse
  import bgt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  phase_e                     phs_col_phase,
    input  role_e                      phs_col_role,
    input  logic                       seq_col_step_collapse,
    input  logic                       seq_col_restart,
    input  logic                       seq_col_start_clear,
    input  logic                       sts_col_status,
    input  logic                       reg_col_software,
    input  logic                       reg_col_ffe_frozen,
    input  logic       [NUM_PAIRS-1:0] reg_col_pairs,
    input  hold_time_t                 reg_col_failing_hold,
    input  hold_time_t                 reg_col_slow_hold,
    input  logic       [NUM_PAIRS-1:0] sts_col_good,
    input  logic       [NUM_PAIRS-1:0] sts_col_failing,
    output logic       [NUM_PAIRS-1:0] col_seq_fire,
    output logic                       col_seq_jump,
    output logic       [NUM_PAIRS-1:0] col_seq_alt_start,
    output logic       [NUM_PAIRS-1:0] col_seq_alt_held
);

  logic rule_active;
  logic [NUM_PAIRS-1:0] pair_active;
  logic [NUM_PAIRS-1:0] run_restart;
  logic [NUM_PAIRS-1:0] collapse_condition;
  logic [NUM_PAIRS-1:0] slow_condition;
  logic [NUM_PAIRS-1:0] collapse_fire;
  logic [NUM_PAIRS-1:0] slow_fire;
  logic [NUM_PAIRS-1:0] alt_start;

  // Act for the leader's counted pairs in TRAINING steps with COLLAPSE
  // The status is taken from its flop, as every other term here is, to keep the firing off the
  // phase-input, status and timing-mode paths.
  assign rule_active = (phs_col_role == ROLE_LEADER) && (phs_col_phase == PHASE_TRAINING)
      && seq_col_step_collapse && !reg_col_software && !sts_col_status && !reg_col_ffe_frozen;
  assign pair_active = {NUM_PAIRS{rule_active}} & reg_col_pairs;

  assign run_restart = ~pair_active | {NUM_PAIRS{seq_col_restart || col_seq_jump}};

  // Count the failing and the not-good runs of each pair
  // A hold of 0 clears its condition, so that run stays at 0 and never fires instead of acting as a
  // hold of 1. A hold written later then counts from 0 rather than firing at once.
  assign collapse_condition = sts_col_failing & {NUM_PAIRS{reg_col_failing_hold != '0}};
  assign slow_condition = ~sts_col_good & {NUM_PAIRS{reg_col_slow_hold != '0}};

  bgt_seq_run #(
      .RUNS(NUM_PAIRS)
  ) u_collapse_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(collapse_condition),
      .seq_run_restart  (run_restart),
      .seq_run_pause    ('0),
      .reg_run_length   (reg_col_failing_hold),
      .run_seq_fire     (collapse_fire)
  );

  bgt_seq_run #(
      .RUNS(NUM_PAIRS)
  ) u_slow_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(slow_condition),
      .seq_run_restart  (run_restart),
      .seq_run_pause    ('0),
      .reg_run_length   (reg_col_slow_hold),
      .run_seq_fire     (slow_fire)
  );

  // Fire only where the rule acts
  // A count held in the first cycle outside the rule may still be full, so the fire is gated as
  // well as the counter restarted.
  assign col_seq_fire = (collapse_fire | slow_fire) & pair_active;
  assign col_seq_jump = |col_seq_fire;

  // Choose the start of each pair
  // The FFE takes the start as it stands after this cycle, so a clear wins over the inversion.
  assign col_seq_alt_start = seq_col_start_clear ? '0 : (alt_start ^ col_seq_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alt_start <= '0;
    end else begin
      alt_start <= col_seq_alt_start;
    end
  end

  assign col_seq_alt_held = alt_start;

endmodule
