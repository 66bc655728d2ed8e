// FFE and gain-trim LMS

module bgt_ffe_lms
  import bgt_pkg::*;
#(
    parameter int TAPS   = FFE_TAPS,
    parameter int CURSOR = FFE_CURSOR
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            reg_lms_tap_enable,
    input  step_t                                           reg_lms_tap_step,
    input  logic                                            reg_lms_gain_enable,
    input  step_t                                           reg_lms_gain_step,
    input  gain_step_t                                      agc_lms_gain_step,
    input  slicer_error_t [      LANES-1:0]                 dfe_lms_error,
    input  pam_code_t     [      LANES-1:0]                 dfe_lms_decision,
    input  adc_sample_t   [      LANES-1:0][      TAPS-1:0] adc_lms_regressor_s1,
    input  logic          [       TAPS-1:0][FFE_COEF_W-1:0] bank_lms_tap_stored,
    input  logic          [GAIN_COEF_W-1:0]                 bank_lms_gain_stored,
    output logic          [       TAPS-1:0]                 lms_bank_tap_update,
    output logic          [       TAPS-1:0][FFE_COEF_W-1:0] lms_bank_tap_value,
    output logic                                            lms_bank_gain_update,
    output logic          [GAIN_COEF_W-1:0]                 lms_bank_gain_value,
    output logic          [      LANES-1:0]                 lms_reg_clamp
);

  // Scale of each step, 2**B
  localparam int TAP_STEP_SCALE = 0;
  localparam int GAIN_STEP_SCALE = 10;

  // Size the shifted products, each with one bit below its step
  localparam int TAP_PRODUCT_W = ERR_W + ADC_W;
  localparam int GAIN_PRODUCT_W = ERR_W + CODE_W;
  localparam int TAP_SCALED_W = TAP_PRODUCT_W + TAP_STEP_SCALE + 1;
  localparam int GAIN_SCALED_W = GAIN_PRODUCT_W + GAIN_STEP_SCALE + 1;

  // The bank holds every coefficient plus half a used LSB, so each range moves with it
  localparam longint TAP_OFFSET = longint'(1) << (FFE_DROP - 1);
  localparam longint GAIN_OFFSET = longint'(1) << (GAIN_DROP - 1);
  localparam longint TAP_LOW = -longint'(FFE_COEF_MAX) + TAP_OFFSET;
  localparam longint TAP_HIGH = longint'(FFE_COEF_MAX) + TAP_OFFSET;
  localparam longint GAIN_LOW = GAIN_OFFSET;
  localparam longint GAIN_HIGH = longint'(GAIN_COEF_MAX) + GAIN_OFFSET;

  localparam logic [TAPS-1:0] ADAPTIVE_TAPS = ~(TAPS'(1) << CURSOR);

  // Size the gain-step compensation, the stored trim times K plus a constant
  localparam int COMP_SUM_W = GAIN_COEF_W + GAIN_COMP_W + 1;
  localparam int COMP_STEPS = 2;

  typedef logic signed [TAP_PRODUCT_W-1:0] tap_product_t;
  typedef logic signed [TAP_SCALED_W-1:0] tap_scaled_t;
  typedef logic signed [GAIN_PRODUCT_W-1:0] gain_product_t;
  typedef logic signed [GAIN_SCALED_W-1:0] gain_scaled_t;
  typedef logic [COMP_SUM_W-1:0] comp_sum_t;

  // Fold the offset, the half LSB of the rounding and the offset of the result into one constant
  // Each sum is rnde((G - OFFSET) * K, FRAC) + OFFSET, rounded half up, in its bits from FRAC on.
  // OFFSET is even, so moving it across the rounding keeps the ties in place. The sum is never
  // negative for a stored value of 0, so it needs no sign bit.
  function automatic comp_sum_t comp_bias(logic [GAIN_COMP_W-1:0] factor);
    return comp_sum_t'((GAIN_OFFSET << GAIN_COMP_FRAC) + (longint'(1) << (GAIN_COMP_FRAC - 1)) -
                       GAIN_OFFSET * longint'(factor));
  endfunction

  // Index the compensations by the down bit of the step
  localparam logic [COMP_STEPS-1:0][GAIN_COMP_W-1:0] COMP_FACTOR = {GAIN_COMP_DOWN, GAIN_COMP_UP};
  localparam comp_sum_t [COMP_STEPS-1:0] COMP_BIAS = {
    comp_bias(GAIN_COMP_DOWN), comp_bias(GAIN_COMP_UP)
  };

  // Bound the sum where the result leaves the range
  // Both bounds must be even, because a tie cleared to even must not cross one.
  localparam comp_sum_t COMP_LOW_BOUND = comp_sum_t'(GAIN_LOW) << GAIN_COMP_FRAC;
  localparam comp_sum_t COMP_HIGH_BOUND = comp_sum_t'(GAIN_HIGH + 1) << GAIN_COMP_FRAC;

  if ((GAIN_LOW % 2 != 0) || ((GAIN_HIGH + 1) % 2 != 0)) begin : g_comp_bound_check
    $error("bgt_ffe_lms: gain-trim range %0d to %0d needs even bounds", GAIN_LOW, GAIN_HIGH + 1);
  end

  tap_product_t [LANES-1:0][TAPS-1:0] error_step_product;
  tap_scaled_t [LANES-1:0][TAPS-1:0] step_tap_scaled;
  logic [LANES-1:0][TAPS-1:0] step_tap_up;
  gain_product_t [LANES-1:0] error_gain_product;
  gain_scaled_t [LANES-1:0] step_gain_scaled;
  logic [LANES-1:0] step_gain_up;

  logic [TAPS-1:0][LANES-1:0] step_tap_clamp;
  logic [LANES-1:0] step_gain_clamp;
  logic [LANES-1:0] step_reg_clamp;

  logic [GAIN_COEF_W-1:0] gain_lms_value;
  // The sums keep their bits above the fraction for the result and below it for the tie.
  /* verilator lint_off UNUSEDSIGNAL */
  comp_sum_t [COMP_STEPS-1:0] agc_comp_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COMP_STEPS-1:0] agc_comp_tie;
  logic [COMP_STEPS-1:0] agc_comp_high;
  logic [COMP_STEPS-1:0] agc_comp_low;
  logic [COMP_STEPS-1:0][GAIN_COEF_W-1:0] agc_comp_result;
  logic agc_comp_select;
  logic agc_comp_clamp;
  logic [GAIN_COEF_W-1:0] agc_comp_value;

  // Form the products and shift them with one bit below the step
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      assign error_step_product[l][k] = dfe_lms_error[l] * adc_lms_regressor_s1[l][k];

      bgt_round_even #(
          .VALUE_W(TAP_PRODUCT_W),
          .SCALE  (TAP_STEP_SCALE)
      ) u_tap_round (
          .lms_rnd_value(error_step_product[l][k]),
          .reg_rnd_shift(reg_lms_tap_step),
          .rnd_lms_twice(step_tap_scaled[l][k]),
          .rnd_lms_up   (step_tap_up[l][k])
      );
    end

    assign error_gain_product[l] = dfe_lms_error[l] * dfe_lms_decision[l];

    bgt_round_even #(
        .VALUE_W(GAIN_PRODUCT_W),
        .SCALE  (GAIN_STEP_SCALE)
    ) u_gain_round (
        .lms_rnd_value(error_gain_product[l]),
        .reg_rnd_shift(reg_lms_gain_step),
        .rnd_lms_twice(step_gain_scaled[l]),
        .rnd_lms_up   (step_gain_up[l])
    );
  end

  // Update the taps and the gain trim, odd symbol after even
  for (genvar k = 0; k < TAPS; k++) begin : g_update
    bgt_ffe_update #(
        .COEF_W  (FFE_COEF_W),
        .SIGNED  (1'b1),
        .SCALED_W(TAP_SCALED_W),
        .LOW     (TAP_LOW),
        .HIGH    (TAP_HIGH)
    ) u_tap_update (
        .bank_upd_coef (bank_lms_tap_stored[k]),
        .step_upd_twice({step_tap_scaled[1][k], step_tap_scaled[0][k]}),
        .step_upd_up   ({step_tap_up[1][k], step_tap_up[0][k]}),
        .upd_lms_value (lms_bank_tap_value[k]),
        .upd_lms_clamp (step_tap_clamp[k])
    );
  end

  bgt_ffe_update #(
      .COEF_W  (GAIN_COEF_W),
      .SIGNED  (1'b0),
      .SCALED_W(GAIN_SCALED_W),
      .LOW     (GAIN_LOW),
      .HIGH    (GAIN_HIGH)
  ) u_gain_update (
      .bank_upd_coef (bank_lms_gain_stored),
      .step_upd_twice(step_gain_scaled),
      .step_upd_up   (step_gain_up),
      .upd_lms_value (gain_lms_value),
      .upd_lms_clamp (step_gain_clamp)
  );

  // Compensate both AFE gain steps at once and select one
  // Each step has its own constant product, so that the multiplier keeps a constant operand and
  // the selection comes after it. The clamp reads the top bits of the sum instead of comparing
  // the rounded value, which keeps it off the adder that follows the product.
  for (genvar s = 0; s < COMP_STEPS; s++) begin : g_comp
    assign agc_comp_sum[s] = comp_sum_t'(bank_lms_gain_stored) * comp_sum_t'(COMP_FACTOR[s]) +
        COMP_BIAS[s];

    // Round a tie to even by clearing the LSB
    assign agc_comp_tie[s] = (agc_comp_sum[s][GAIN_COMP_FRAC-1:0] == '0);
    assign agc_comp_high[s] = (agc_comp_sum[s] >= COMP_HIGH_BOUND);
    assign agc_comp_low[s] = (agc_comp_sum[s] < COMP_LOW_BOUND);

    always_comb begin
      agc_comp_result[s] = agc_comp_sum[s][GAIN_COMP_FRAC+:GAIN_COEF_W];
      agc_comp_result[s][0] = agc_comp_result[s][0] && !agc_comp_tie[s];
      if (agc_comp_high[s]) begin
        agc_comp_result[s] = GAIN_COEF_W'(GAIN_HIGH);
      end else if (agc_comp_low[s]) begin
        agc_comp_result[s] = GAIN_COEF_W'(GAIN_LOW);
      end
    end
  end

  assign agc_comp_select = agc_lms_gain_step.down;
  assign agc_comp_value = agc_comp_result[agc_comp_select];
  assign agc_comp_clamp = agc_comp_high[agc_comp_select] || agc_comp_low[agc_comp_select];

  // Write every tap but the main tap
  assign lms_bank_tap_update = reg_lms_tap_enable ? ADAPTIVE_TAPS : '0;

  // Let a compensation win over the update of the same cycle
  assign lms_bank_gain_update = reg_lms_gain_enable || agc_lms_gain_step.valid;
  assign lms_bank_gain_value = agc_lms_gain_step.valid ? agc_comp_value : gain_lms_value;

  // Flag the symbols whose updates clamped, and a clamped compensation with the even symbol. A
  // discarded update still counts.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      step_reg_clamp[l] = reg_lms_gain_enable && step_gain_clamp[l];
      for (int k = 0; k < TAPS; k++) begin
        step_reg_clamp[l] |= reg_lms_tap_enable && ADAPTIVE_TAPS[k] && step_tap_clamp[k][l];
      end
    end
    step_reg_clamp[0] = step_reg_clamp[0] || (agc_lms_gain_step.valid && agc_comp_clamp);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_reg_clamp <= '0;
    end else begin
      lms_reg_clamp <= step_reg_clamp;
    end
  end

endmodule
