// Sequencer schedule stepping

module bgt_seq_schedule
  import bgt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  phase_e                         phs_sch_phase,
    input  role_e                          phs_sch_role,
    input  logic                           seq_sch_restart,
    input  logic                           seq_sch_jump,
    input  sched_index_t                   reg_sch_jump_index,
    input  logic                           sts_sch_far_end,
    input  sched_start_t                   reg_sch_start,
    input  sched_step_t  [SCHED_STEPS-1:0] reg_sch_table,
    output sched_index_t                   sch_seq_index,
    output sched_step_t                    sch_seq_step
);

  localparam int TIMER_W = STEP_DURATION_W + TIMER_TICK_SHIFT;

  typedef logic [TIMER_W-1:0] timer_t;

  localparam timer_t TIMER_MAX = '1;

  timer_t step_timer;
  timer_t step_limit;
  logic step_done;
  logic step_advance;
  logic step_jump;
  logic step_start;
  sched_index_t index_next;
  sched_step_t step_next;

  // End the step once its duration and far-end condition are met
  assign step_limit = timer_t'(sch_seq_step.ctrl.duration) << TIMER_TICK_SHIFT;
  assign step_done = (step_timer >= step_limit)
      && (!sch_seq_step.ctrl.exit_far_end || sts_sch_far_end);
  assign step_advance = (phs_sch_phase != PHASE_IDLE) && !seq_sch_restart && !seq_sch_jump
      && !sch_seq_step.ctrl.last && step_done;

  // Jump unless the schedule restarts
  assign step_jump = seq_sch_jump && !seq_sch_restart;
  assign step_start = seq_sch_restart || step_jump || step_advance;

  // Pick the next step, the idle step on a restart in IDLE
  always_comb begin
    index_next = sch_seq_index;
    step_next  = sch_seq_step;
    if (seq_sch_restart) begin
      if (phs_sch_phase == PHASE_IDLE) begin
        step_next = '0;
      end else begin
        index_next = reg_sch_start[phs_sch_role][phs_sch_phase];
        step_next  = reg_sch_table[index_next];
      end
    end else if (step_jump) begin
      index_next = reg_sch_jump_index;
      step_next  = reg_sch_table[index_next];
    end else if (step_advance) begin
      index_next = sch_seq_index + 1'b1;
      step_next  = reg_sch_table[index_next];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_seq_index <= '0;
      sch_seq_step  <= '0;
    end else if (step_start) begin
      sch_seq_index <= index_next;
      sch_seq_step  <= step_next;
    end
  end

  // Count the cycles of the step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_timer <= '0;
    end else if (step_start) begin
      step_timer <= '0;
    end else if (step_timer != TIMER_MAX) begin
      step_timer <= step_timer + 1'b1;
    end
  end

endmodule
