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
    input  logic                       reg_col_software,
    input  logic       [NUM_PAIRS-1:0] reg_col_pairs,
    input  hold_time_t                 reg_col_failing_hold,
    input  hold_time_t                 reg_col_slow_hold,
    input  logic       [NUM_PAIRS-1:0] sts_col_good,
    input  logic       [NUM_PAIRS-1:0] sts_col_failing,
    output logic       [NUM_PAIRS-1:0] col_seq_fire,
    output logic                       col_seq_jump,
    output logic       [NUM_PAIRS-1:0] col_seq_alt_start
);

  logic rule_active;
  logic [NUM_PAIRS-1:0] pair_active;
  logic [NUM_PAIRS-1:0] run_restart;
  logic [NUM_PAIRS-1:0] failing_fire;
  logic [NUM_PAIRS-1:0] slow_fire;
  logic [NUM_PAIRS-1:0] alt_start;

  // Act for the leader's counted pairs in TRAINING steps with COLLAPSE
  assign rule_active = (phs_col_role == ROLE_LEADER) && (phs_col_phase == PHASE_TRAINING)
      && seq_col_step_collapse && !reg_col_software;
  assign pair_active = {NUM_PAIRS{rule_active}} & reg_col_pairs;

  assign run_restart = ~pair_active | {NUM_PAIRS{seq_col_restart || col_seq_jump}};

  // Count the failing and the not-good runs of each pair
  bgt_seq_run #(
      .RUNS(NUM_PAIRS)
  ) u_failing_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(sts_col_failing),
      .seq_run_restart  (run_restart),
      .seq_run_pause    ('0),
      .reg_run_length   (reg_col_failing_hold),
      .run_seq_fire     (failing_fire)
  );

  bgt_seq_run #(
      .RUNS(NUM_PAIRS)
  ) u_slow_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_run_condition(~sts_col_good),
      .seq_run_restart  (run_restart),
      .seq_run_pause    ('0),
      .reg_run_length   (reg_col_slow_hold),
      .run_seq_fire     (slow_fire)
  );

  // Fire only where the rule acts
  // A count held in the first cycle outside the rule may still be full, so the fire is gated as
  // well as the counter restarted.
  assign col_seq_fire = (failing_fire | slow_fire) & pair_active;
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

endmodule
