// Phase command formal harness

module bgt_timing_command_formal
  import bgt_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input soft_symbol_t   [NUM_PAIRS-1:0][LANES-1:0] pair_tr_residual,
    input pam_code_t      [NUM_PAIRS-1:0][LANES-1:0] pair_tr_decision,
    input logic                                      top_tr_training,
    input timing_mode_e                              seq_tr_mode,
    input logic                                      seq_tr_reinit,
    input logic                                      seq_tr_windup_clear,
    input timing_config_t                            reg_tr_config,
    input afe_phase_t                                reg_tr_phase_init,
    input logic                                      reg_tr_phase_load
);

  localparam int HALF_TURN = 1 << (AFE_PHASE_W - 1);
  localparam int TURN_W = 8;
  localparam int POSITION_W = TURN_W + AFE_PHASE_W;
  localparam int SETTLE_W = $clog2(HALF_TURN + 1);
  localparam afe_phase_t PHASE_LAST = '1;

  afe_phase_t tr_top_phase;
  logic [TIMING_PHASE_W-1:0] tr_reg_phase;
  logic signed [TIMING_FREQ_W-1:0] tr_reg_freq;
  logic tr_reg_slip_forward;
  logic tr_reg_slip_backward;
  logic tr_reg_limit;
  logic tr_reg_freq_clamp;

  logic reset_done;
  logic history_valid;
  afe_phase_t target;
  afe_phase_t gap;
  afe_phase_t gap_last;
  afe_phase_t command_last;
  afe_phase_t command_step;
  logic [TURN_W-1:0] turns;
  logic [TURN_W-1:0] turns_now;
  logic [POSITION_W-1:0] position;
  logic [POSITION_W-1:0] position_now;
  logic [SETTLE_W-1:0] settle_cycles;
  logic target_stable;
  afe_phase_t distance;

  initial reset_done = 1'b0;

  // Start every trace in reset
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) begin
      assume (!rst_n);
    end
  end

  bgt_timing u_timing (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pair_tr_residual    (pair_tr_residual),
      .pair_tr_decision    (pair_tr_decision),
      .top_tr_training     (top_tr_training),
      .seq_tr_mode         (seq_tr_mode),
      .seq_tr_reinit       (seq_tr_reinit),
      .seq_tr_windup_clear (seq_tr_windup_clear),
      .reg_tr_config       (reg_tr_config),
      .reg_tr_phase_init   (reg_tr_phase_init),
      .reg_tr_phase_load   (reg_tr_phase_load),
      .tr_top_phase        (tr_top_phase),
      .tr_reg_phase        (tr_reg_phase),
      .tr_reg_freq         (tr_reg_freq),
      .tr_reg_slip_forward (tr_reg_slip_forward),
      .tr_reg_slip_backward(tr_reg_slip_backward),
      .tr_reg_limit        (tr_reg_limit),
      .tr_reg_freq_clamp   (tr_reg_freq_clamp)
  );

  // Measure the gap to the integer part of the phase
  assign target = tr_reg_phase[TIMING_PHASE_W-1-:AFE_PHASE_W];
  assign gap = target - tr_top_phase;
  assign command_step = tr_top_phase - command_last;

  // Unwrap the command and count the slips into whole turns
  assign turns_now = turns + TURN_W'(tr_reg_slip_forward) - TURN_W'(tr_reg_slip_backward);
  assign position_now = position + POSITION_W'(signed'(command_step));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid <= 1'b0;
      gap_last <= '0;
      command_last <= '0;
      turns <= '0;
      position <= '0;
    end else begin
      history_valid <= 1'b1;
      gap_last <= gap;
      command_last <= tr_top_phase;
      turns <= turns_now;
      position <= position_now;
    end
  end

  // Count the cycles for which the phase has not moved
  assign target_stable = history_valid && (gap_last - gap == command_step);

  assign distance = (gap > afe_phase_t'(HALF_TURN)) ? -gap : gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_cycles <= '0;
    end else if (!target_stable) begin
      settle_cycles <= '0;
    end else if (settle_cycles < SETTLE_W'(HALF_TURN)) begin
      settle_cycles <= settle_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reset_done && rst_n && history_valid) begin
      // Step one code at most, the shorter way, forward at a half turn
      a_step :
      assert (command_step == '0 || command_step == afe_phase_t'(1) || command_step == PHASE_LAST);
      a_step_up :
      assert ((gap_last != '0 && gap_last <= afe_phase_t'(HALF_TURN)) ==
                          (command_step == afe_phase_t'(1)));
      a_step_down : assert ((gap_last > afe_phase_t'(HALF_TURN)) == (command_step == PHASE_LAST));

      // Count every wrap as one slip and nothing else as a slip
      a_slip_forward :
      assert (tr_reg_slip_forward == (command_last == PHASE_LAST && tr_top_phase == '0));
      a_slip_backward :
      assert (tr_reg_slip_backward == (command_last == '0 && tr_top_phase == PHASE_LAST));
      a_limit :
      assert (tr_reg_limit == (gap_last != '0 && gap_last != afe_phase_t'(1) &&
                                         gap_last != PHASE_LAST));
    end
  end

  always_ff @(posedge clk) begin
    if (reset_done && rst_n) begin
      // Keep the unwrapped command equal to the counted turns and the command
      a_turns : assert (position_now == {turns_now, tr_top_phase});

      // Close the distance to a held phase by one code in every cycle
      a_settle :
      assert (!target_stable || gap == '0 || int'(distance) + int'(settle_cycles) < HALF_TURN);

      // Keep the low bits of the unwrapped command equal to the command
      a_position : assert (position_now[AFE_PHASE_W-1:0] == tr_top_phase);
    end
  end

endmodule
