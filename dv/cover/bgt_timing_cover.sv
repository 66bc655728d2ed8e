// Timing recovery cover points

module bgt_timing_cover
  import bgt_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input timing_mode_e                      seq_tr_mode,
    input logic                              seq_tr_reinit,
    input logic                              reg_tr_phase_load,
    input logic         [TIMING_PHASE_W-1:0] tr_reg_phase,
    input logic                              tr_reg_slip_forward,
    input logic                              tr_reg_slip_backward,
    input logic                              tr_reg_limit,
    input logic                              tr_reg_freq_clamp
);

  localparam logic [TIMING_PHASE_W-1:0] HALF_TURN = TIMING_PHASE_W'(1) << (TIMING_PHASE_W - 1);
  localparam logic [TIMING_PHASE_W-1:0] QUARTER_TURN = HALF_TURN >> 1;

  logic [TIMING_PHASE_W-1:0] phase_previous;
  logic phase_stepped;
  logic wrap_forward;
  logic wrap_backward;

  initial bgt_cover_pkg::bgt_cover_write_at_exit();

  // Hold the phase of the previous cycle, and whether the loop moved it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_previous <= '0;
      phase_stepped  <= 1'b0;
    end else begin
      phase_previous <= tr_reg_phase;
      phase_stepped  <= !seq_tr_reinit && !reg_tr_phase_load;
    end
  end

  // Find a wrap by a step of less than a quarter turn across zero
  assign wrap_forward = phase_stepped && (phase_previous >= HALF_TURN + QUARTER_TURN) &&
      (tr_reg_phase < QUARTER_TURN);
  assign wrap_backward = phase_stepped && (phase_previous < QUARTER_TURN) &&
      (tr_reg_phase >= HALF_TURN + QUARTER_TURN);

  // Loop modes
  covergroup timing_mode_cg @(posedge clk);
    mode: coverpoint seq_tr_mode iff (rst_n) {
      bins hold = {TIMING_HOLD};
      bins acquire = {TIMING_ACQUIRE};
      bins track = {TIMING_TRACK};
      bins coast = {TIMING_COAST};
    }
  endgroup

  timing_mode_cg timing_mode_cg_inst = new();

  // Phase wraps, and wraps that land on or leave exactly code 0
  wrap_phase_forward :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_forward);
  wrap_phase_backward :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_backward);
  wrap_exact_forward :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_forward && tr_reg_phase == '0);
  wrap_exact_backward :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_backward && phase_previous == '0);

  // Command slips and loop limits
  slip_forward :
  cover property (@(posedge clk) disable iff (!rst_n) tr_reg_slip_forward);
  slip_backward :
  cover property (@(posedge clk) disable iff (!rst_n) tr_reg_slip_backward);
  command_limit :
  cover property (@(posedge clk) disable iff (!rst_n) tr_reg_limit);
  frequency_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) tr_reg_freq_clamp);

endmodule

bind bgt_timing bgt_timing_cover u_timing_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_tr_mode         (seq_tr_mode),
    .seq_tr_reinit       (seq_tr_reinit),
    .reg_tr_phase_load   (reg_tr_phase_load),
    .tr_reg_phase        (tr_reg_phase),
    .tr_reg_slip_forward (tr_reg_slip_forward),
    .tr_reg_slip_backward(tr_reg_slip_backward),
    .tr_reg_limit        (tr_reg_limit),
    .tr_reg_freq_clamp   (tr_reg_freq_clamp)
);
