// DFE lookahead formal harness

module bgt_dfe_formal
  import bgt_pkg::*;
#(
    parameter int TAPS        = 5,
    parameter bit CHECK_RANGE = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input ffe_out_t       [LANES-1:0] ffe_dfe_out,
    input ec_estimate_t   [LANES-1:0] ec_dfe_estimate,
    input next_estimate_t [LANES-1:0] nx_dfe_estimate,
    input logic                       reg_dfe_training,
    input coef_req_t                  reg_dfe_coef_req,
    input logic                       reg_dfe_adapt_enable,
    input step_t                      reg_dfe_adapt_step,
    input logic                       seq_dfe_reinit
);

  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam int DROP = DFE_COEF_W - DFE_USED_W;
  localparam logic signed [DFE_COEF_W-1:0] STORED_LOW = -DFE_COEF_MAX + (1 << (DROP - 1));
  localparam logic signed [DFE_COEF_W-1:0] STORED_HIGH = DFE_COEF_MAX + (1 << (DROP - 1));
  localparam logic signed [DFE_USED_W-1:0] USED_MAX = (1 << (DFE_USED_W - 1)) - 1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DFE_USED_W-1:0] tap_t;

  logic [COEF_DATA_W-1:0] dfe_reg_coef_rdata;
  soft_symbol_t [LANES-1:0] dfe_dsk_soft;
  pam_code_t [LANES-1:0] dfe_dsk_decision;
  slicer_error_t [LANES-1:0] dfe_lms_error;
  soft_symbol_t [LANES-1:0] dfe_lms_residual;
  logic [LANES-1:0] dfe_reg_sat;
  logic [LANES-1:0] dfe_reg_clamp;

  logic reset_done;
  tap_t [TAPS:1] tap_now;
  sum_t [LANES-1:0] cancel_sum;
  sum_t [LANES-1:0] cancel_sum_early;
  sum_t [LANES-1:0] early_total;
  sum_t [LANES-1:0] early_sum;
  sum_t [LANES-1:0] early_sum_held;
  pam_code_t [TAPS-1:0] decision_past;
  sum_t [LANES-1:0] serial_sum;
  sum_t [LANES-1:0] serial_first_term;
  soft_symbol_t [LANES-1:0] serial_soft;
  pam_code_t [LANES-1:0] serial_decision;
  slicer_error_t [LANES-1:0] serial_error;
  logic [LANES-1:0] serial_sat;
  soft_symbol_t [LANES-1:0] serial_residual;
  logic [LANES-1:0] serial_residual_sat;
  soft_symbol_t [LANES-1:0] expected_soft;
  pam_code_t [LANES-1:0] expected_decision;
  slicer_error_t [LANES-1:0] expected_error;
  logic [LANES-1:0] expected_sat;
  soft_symbol_t [LANES-1:0] expected_residual;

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

  bgt_dfe_slicer #(
      .TAPS(TAPS)
  ) u_dfe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ffe_dfe_out         (ffe_dfe_out),
      .ec_dfe_estimate     (ec_dfe_estimate),
      .nx_dfe_estimate     (nx_dfe_estimate),
      .reg_dfe_training    (reg_dfe_training),
      .reg_dfe_coef_req    (reg_dfe_coef_req),
      .dfe_reg_coef_rdata  (dfe_reg_coef_rdata),
      .dfe_dsk_soft        (dfe_dsk_soft),
      .dfe_dsk_decision    (dfe_dsk_decision),
      .dfe_lms_error       (dfe_lms_error),
      .dfe_lms_residual    (dfe_lms_residual),
      .dfe_reg_sat         (dfe_reg_sat),
      .reg_dfe_adapt_enable(reg_dfe_adapt_enable),
      .reg_dfe_adapt_step  (reg_dfe_adapt_step),
      .dfe_reg_clamp       (dfe_reg_clamp),
      .seq_dfe_reinit      (seq_dfe_reinit)
  );

  // Read the taps as the bank holds them, so that loads and updates are covered
  assign tap_now = u_dfe.bank_dfe_coef_used;

  // Keep the taps in their range. The lookahead proof cuts the taps loose and assumes the range,
  // which the range proof shows for the bank with its loads and updates.
  for (genvar k = 1; k <= TAPS; k++) begin : g_range
    if (CHECK_RANGE) begin : g_check
      always_ff @(posedge clk) begin
        if (reset_done && rst_n) begin
          a_stored_range :
          assert ($signed(
              u_dfe.bank_lms_coef_stored[k-1]
          ) >= STORED_LOW && $signed(
              u_dfe.bank_lms_coef_stored[k-1]
          ) <= STORED_HIGH);
          a_used_range : assert (tap_now[k] >= -USED_MAX && tap_now[k] <= USED_MAX);
        end
      end
    end else begin : g_assume
      always_comb begin
        assume (tap_now[k] >= -USED_MAX && tap_now[k] <= USED_MAX);
      end
    end
  end

  // Multiply a tap by a decision
  function automatic sum_t product(tap_t tap, pam_code_t decision);
    case (decision)
      3'sd1:   return sum_t'(tap);
      3'sd2:   return sum_t'(tap) * 2;
      -3'sd1:  return -sum_t'(tap);
      -3'sd2:  return -(sum_t'(tap) * 2);
      default: return '0;
    endcase
  endfunction

  // Form the canceller sum
  for (genvar l = 0; l < LANES; l++) begin : g_cancel
    assign cancel_sum[l] = (sum_t'(ffe_dfe_out[l]) <<< SUM_EXTRA_FRAC) -
        sum_t'(ec_dfe_estimate[l]) - sum_t'(nx_dfe_estimate[l]);
  end

  // Subtract the terms whose decisions are known one cycle ahead. While pair n is at the inputs,
  // decision_past[i] holds a[2n-3-i].
  always_comb begin
    early_total = '0;
    for (int k = 3; k <= TAPS; k++) begin
      early_total[EVEN] += product(tap_now[k], decision_past[k-3]);
      if (k >= 4) begin
        early_total[ODD] += product(tap_now[k], decision_past[k-4]);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      early_sum[l] = cancel_sum[l] - early_total[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_sum_early <= '0;
      early_sum_held   <= '0;
    end else begin
      cancel_sum_early <= cancel_sum;
      early_sum_held   <= early_sum;
    end
  end

  // Finish the sum symbol by symbol in the loop cycle, where decision_past[i] holds a[2n-1-i].
  // The odd symbol takes a[2n] from the serial decision of the even one.
  always_comb begin
    serial_sum[EVEN] = early_sum_held[EVEN] - product(tap_now[2], decision_past[1]);
    serial_first_term[EVEN] = product(tap_now[1], decision_past[0]);

    serial_sum[ODD] = early_sum_held[ODD] - product(tap_now[2], decision_past[0]) -
        product(tap_now[3], decision_past[1]);
    serial_first_term[ODD] = product(tap_now[1], serial_decision[EVEN]);
  end

  // Round and slice each symbol
  for (genvar l = 0; l < LANES; l++) begin : g_slice
    bgt_dfe_candidate #(
        .TERM_W(SUM_W)
    ) u_serial_slice (
        .dfe_cand_sum       (serial_sum[l]),
        .dfe_cand_first_term(serial_first_term[l]),
        .dfe_cand_training  (reg_dfe_training),
        .cand_dfe_soft      (serial_soft[l]),
        .cand_dfe_decision  (serial_decision[l]),
        .cand_dfe_error     (serial_error[l]),
        .cand_dfe_sat       (serial_sat[l])
    );

    bgt_dfe_round_sat u_serial_residual (
        .sum_rnd_value(cancel_sum_early[l]),
        .rnd_sum_soft (serial_residual[l]),
        .rnd_sum_sat  (serial_residual_sat[l])
    );
  end

  // Register the serial results and the decision history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_past <= '0;
      expected_soft <= '0;
      expected_decision <= '0;
      expected_error <= '0;
      expected_sat <= '0;
      expected_residual <= '0;
    end else begin
      decision_past <= {decision_past[TAPS-3:0], serial_decision[EVEN], serial_decision[ODD]};
      expected_soft <= serial_soft;
      expected_decision <= serial_decision;
      expected_error <= serial_error;
      expected_sat <= serial_sat;
      expected_residual <= serial_residual;
    end
  end

  // Match the lookahead with the serial DFE
  always_ff @(posedge clk) begin
    if (reset_done && rst_n && !CHECK_RANGE) begin
      a_soft : assert (dfe_dsk_soft == expected_soft);
      a_decision : assert (dfe_dsk_decision == expected_decision);
      a_error : assert (dfe_lms_error == expected_error);
      a_sat : assert (dfe_reg_sat == expected_sat);
      a_residual : assert (dfe_lms_residual == expected_residual);

      // Keep the partial sums and the held decisions equal on the way
      a_early_sum : assert (u_dfe.early_sum_s1 == early_sum_held);
      a_loop_sum : assert (u_dfe.loop_sum_s1 == serial_sum);
      a_held_decision : assert (u_dfe.decision_s2 == {decision_past[0], decision_past[1]});
    end
  end

endmodule
