// Sequencer cover points

module bgt_seq_cover
  import bgt_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input phase_e                      phs_seq_phase,
    input role_e                       phs_seq_role,
    input seq_status_t                 seq_reg_status,
    input logic                        seq_ctl_loc_rcvr_status,
    input logic                        seq_reg_maxwait,
    input logic                        seq_tr_windup_clear,
    input logic                        reg_seq_retrain,
    input logic                        seq_reg_retrain,
    input logic        [NUM_PAIRS-1:0] seq_reg_overload,
    input agc_mode_e                   seq_agc_mode,
    input logic        [NUM_PAIRS-1:0] collapse,
    input logic        [NUM_PAIRS-1:0] pair_failing,
    input logic                        step_collapse,
    input logic                        ffe_frozen,
    input logic                        schedule_restart
);

  sched_index_t step_previous;
  logic step_started;
  logic collapse_step_running;

  initial bgt_cover_pkg::bgt_cover_write_at_exit();

  // Track the running step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_previous <= '0;
    end else begin
      step_previous <= seq_reg_status.step;
    end
  end

  assign step_started = (seq_reg_status.step != step_previous);

  assign collapse_step_running = (phs_seq_role == ROLE_LEADER)
      && (phs_seq_phase == PHASE_TRAINING) && step_collapse;

  // Phase changes of each role
  // Transition bins take only literals in Verilator 5.052, so the phases are written as codes
  // (0 IDLE, 1 SILENT, 2 TRAINING, 3 DATA).
  covergroup phase_cg @(posedge clk);
    leader: coverpoint phs_seq_phase iff (rst_n && phs_seq_role == ROLE_LEADER) {
      bins idle_silent = (0 => 1);
      bins idle_training = (0 => 2);
      bins idle_data = (0 => 3);
      bins silent_idle = (1 => 0);
      bins silent_training = (1 => 2);
      bins silent_data = (1 => 3);
      bins training_idle = (2 => 0);
      bins training_silent = (2 => 1);
      bins training_data = (2 => 3);
      bins data_idle = (3 => 0);
      bins data_silent = (3 => 1);
      bins data_training = (3 => 2);
    }
    follower: coverpoint phs_seq_phase iff (rst_n && phs_seq_role == ROLE_FOLLOWER) {
      bins idle_silent = (0 => 1);
      bins idle_training = (0 => 2);
      bins idle_data = (0 => 3);
      bins silent_idle = (1 => 0);
      bins silent_training = (1 => 2);
      bins silent_data = (1 => 3);
      bins training_idle = (2 => 0);
      bins training_silent = (2 => 1);
      bins training_data = (2 => 3);
      bins data_idle = (3 => 0);
      bins data_silent = (3 => 1);
      bins data_training = (3 => 2);
    }
  endgroup

  // Steps of the reset schedule, each started and each timed end
  covergroup step_cg @(posedge clk);
    started: coverpoint seq_reg_status.step iff (rst_n && step_started) {
      bins step[] = {[0 : SCHED_STEPS - 1]};
    }
    follower_silent: coverpoint seq_reg_status.step iff (rst_n) {
      bins step_0_1 = (0 => 1); bins step_1_2 = (1 => 2);
    }
    follower_training: coverpoint seq_reg_status.step iff (rst_n) {
      bins step_3_4 = (3 => 4);
      bins step_4_5 = (4 => 5);
      bins step_5_6 = (5 => 6);
      bins step_6_7 = (6 => 7);
    }
    leader_training: coverpoint seq_reg_status.step iff (rst_n) {
      bins step_8_9 = (8 => 9);
      bins step_9_10 = (9 => 10);
      bins step_10_11 = (10 => 11);
      bins step_11_12 = (11 => 12);
      bins step_12_13 = (12 => 13);
      bins step_13_14 = (13 => 14);
    }
  endgroup

  // Gain loop modes
  covergroup agc_mode_cg @(posedge clk);
    mode: coverpoint seq_agc_mode iff (rst_n) {
      bins off = {AGC_OFF};
      bins on = {AGC_ON};
      bins down_only = {AGC_DOWN_ONLY};
      bins frozen = {AGC_FROZEN};
    }
  endgroup

  phase_cg phase_cg_inst = new();
  step_cg step_cg_inst = new();
  agc_mode_cg agc_mode_cg_inst = new();

  // Status and restarts
  status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_ctl_loc_rcvr_status));
  status_not_ok :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(seq_ctl_loc_rcvr_status));
  maxwait_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) seq_reg_maxwait);
  windup_restart :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tr_windup_clear);
  retrain_command :
  cover property (@(posedge clk) disable iff (!rst_n) reg_seq_retrain);
  retrain_counted :
  cover property (@(posedge clk) disable iff (!rst_n) seq_reg_retrain);
  collapse_restart :
  cover property (@(posedge clk) disable iff (!rst_n) collapse != '0);
  collapse_jump_lost :
  cover property (@(posedge clk) disable iff (!rst_n) collapse != '0 && schedule_restart);
  collapse_by_slow :
  cover property (@(posedge clk) disable iff (!rst_n) (collapse & ~pair_failing) != '0);
  collapse_back_to_first :
  cover property (@(posedge clk) disable iff (!rst_n) (collapse & seq_reg_status.alt_start) != '0);
  collapse_blocked_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    collapse_step_running && seq_ctl_loc_rcvr_status && pair_failing != '0);
  collapse_blocked_frozen :
  cover property (@(posedge clk) disable iff (!rst_n)
    collapse_step_running && !seq_ctl_loc_rcvr_status && ffe_frozen && pair_failing != '0);

  // Overload hold-off and the overloaded rule
  holdoff_start :
  cover property (@(posedge clk) disable iff (!rst_n) (seq_reg_status.holdoff & ~$past(
      seq_reg_status.holdoff
  )) != '0);
  overload_counted :
  cover property (@(posedge clk) disable iff (!rst_n) seq_reg_overload != '0);

endmodule

bind bgt_seq bgt_seq_cover u_seq_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .phs_seq_phase          (phs_seq_phase),
    .phs_seq_role           (phs_seq_role),
    .seq_reg_status         (seq_reg_status),
    .seq_ctl_loc_rcvr_status(seq_ctl_loc_rcvr_status),
    .seq_reg_maxwait        (seq_reg_maxwait),
    .seq_tr_windup_clear    (seq_tr_windup_clear),
    .reg_seq_retrain        (reg_seq_retrain),
    .seq_reg_retrain        (seq_reg_retrain),
    .seq_reg_overload       (seq_reg_overload),
    .seq_agc_mode           (seq_agc_mode),
    .collapse               (col_seq_fire),
    .pair_failing           (sts_seq_failing),
    .step_collapse          (sch_seq_step.ctrl.collapse),
    .ffe_frozen             (reg_seq_config.freeze[ADAPT_FFE]),
    .schedule_restart       (schedule_restart)
);
