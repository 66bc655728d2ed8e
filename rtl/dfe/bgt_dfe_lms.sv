// DFE tap LMS

module bgt_dfe_lms
  import bgt_pkg::*;
#(
    parameter int TAPS = DFE_TAPS
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      reg_lms_enable,
    input  step_t                                     reg_lms_step,
    input  slicer_error_t [LANES-1:0]                 dfe_lms_error_s2,
    input  pam_code_t     [   TAPS:0]                 dfe_lms_history_s2,
    input  logic          [ TAPS-1:0][DFE_COEF_W-1:0] bank_lms_coef_stored,
    output logic          [ TAPS-1:0]                 lms_bank_coef_update,
    output logic          [ TAPS-1:0][DFE_COEF_W-1:0] lms_bank_coef_value,
    output logic          [LANES-1:0]                 lms_reg_clamp
);

  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam int CODE_STEPS = 2 * CODE_MAX;

  // Error scale B of the DFE update
  localparam int ERROR_SHIFT = 10;
  localparam int PRODUCT_W = ERR_W + 2;
  localparam int DELTA_W = PRODUCT_W + ERROR_SHIFT;
  localparam int UPDATE_W = DELTA_W + 2;

  // The bank holds every tap plus half a used LSB, so the range moves with it
  localparam longint COEF_OFFSET = longint'(1) << (DFE_DROP - 1);
  localparam logic signed [UPDATE_W-1:0] UPDATE_MAX =
      UPDATE_W'(longint'(DFE_COEF_MAX) + COEF_OFFSET);
  localparam logic signed [UPDATE_W-1:0] UPDATE_MIN =
      UPDATE_W'(-longint'(DFE_COEF_MAX) + COEF_OFFSET);

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [UPDATE_W-1:0] update_t;

  typedef struct packed {
    logic    high;
    logic    low;
    update_t value;
  } limit_t;

  if (LANES != 2) begin : g_lane_check
    $error("bgt_dfe_lms updates two symbols per cycle, not %0d", LANES);
  end

  if (DFE_COEF_W > DELTA_W) begin : g_width_check
    $error("bgt_dfe_lms needs a step of at least %0d bits", DFE_COEF_W);
  end

  delta_t [LANES-1:0][CODE_STEPS-1:0] error_delta_s2;
  logic [LANES-1:0][TAPS-1:0] tap_clamp_s2;
  logic [LANES-1:0] symbol_clamp_s2;

  // Pick the step of a regressor code
  function automatic delta_t select_delta(pam_code_t code, delta_t [CODE_STEPS-1:0] delta);
    case (code)
      -3'sd2:  return delta[0];
      -3'sd1:  return delta[1];
      3'sd1:   return delta[2];
      3'sd2:   return delta[3];
      default: return '0;
    endcase
  endfunction

  // Test a base plus a step against both limits
  // The limits are taken off the base, which is ready before the step, so each test is an adder
  // beside the sum rather than a compare after it.
  function automatic logic above_range(update_t base, update_t step);
    update_t distance;
    distance = (base - UPDATE_MAX - 1) + step;
    return !distance[UPDATE_W-1];
  endfunction

  function automatic logic below_range(update_t base, update_t step);
    update_t distance;
    distance = (base - UPDATE_MIN) + step;
    return distance[UPDATE_W-1];
  endfunction

  // Compute the four steps of each symbol
  bgt_lms_delta #(
      .ERROR_SHIFT(ERROR_SHIFT)
  ) u_delta (
      .err_lms_error(dfe_lms_error_s2),
      .reg_lms_step (reg_lms_step),
      .lms_tap_delta(error_delta_s2)
  );

  // Update each tap, even symbol first. Tap d[k+1] takes a[2n-1-k] for the even symbol and
  // a[2n-k] for the odd one.
  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    update_t coef_s2;
    delta_t  even_delta_s2;
    delta_t  odd_delta_s2;
    logic    even_high_s2;
    logic    even_low_s2;
    update_t odd_base_s2;
    update_t odd_from_max_s2;
    update_t odd_from_min_s2;
    limit_t  odd_sum_from_coef_s2;
    limit_t  odd_sum_from_max_s2;
    limit_t  odd_sum_from_min_s2;
    limit_t  odd_sum_s2;

    assign coef_s2 = UPDATE_W'($signed(bank_lms_coef_stored[k]));
    assign even_delta_s2 = select_delta(dfe_lms_history_s2[k+1], error_delta_s2[EVEN]);
    assign odd_delta_s2 = select_delta(dfe_lms_history_s2[k], error_delta_s2[ODD]);

    // Form the odd sum from the tap and from both limits at once, each with its own range test,
    // and let the even clamp only select among them. This keeps one adder and no compare in
    // series after the steps.
    assign even_high_s2 = above_range(coef_s2, UPDATE_W'(even_delta_s2));
    assign even_low_s2 = below_range(coef_s2, UPDATE_W'(even_delta_s2));

    assign odd_base_s2 = coef_s2 + UPDATE_W'(even_delta_s2);
    assign odd_from_max_s2 = UPDATE_MAX + UPDATE_W'(odd_delta_s2);
    assign odd_from_min_s2 = UPDATE_MIN + UPDATE_W'(odd_delta_s2);

    assign odd_sum_from_coef_s2.value = odd_base_s2 + UPDATE_W'(odd_delta_s2);
    assign odd_sum_from_coef_s2.high = above_range(odd_base_s2, UPDATE_W'(odd_delta_s2));
    assign odd_sum_from_coef_s2.low = below_range(odd_base_s2, UPDATE_W'(odd_delta_s2));
    assign odd_sum_from_max_s2.value = odd_from_max_s2;
    assign odd_sum_from_max_s2.high = above_range(UPDATE_MAX, UPDATE_W'(odd_delta_s2));
    assign odd_sum_from_max_s2.low = below_range(UPDATE_MAX, UPDATE_W'(odd_delta_s2));
    assign odd_sum_from_min_s2.value = odd_from_min_s2;
    assign odd_sum_from_min_s2.high = above_range(UPDATE_MIN, UPDATE_W'(odd_delta_s2));
    assign odd_sum_from_min_s2.low = below_range(UPDATE_MIN, UPDATE_W'(odd_delta_s2));

    always_comb begin
      if (even_high_s2) begin
        odd_sum_s2 = odd_sum_from_max_s2;
      end else if (even_low_s2) begin
        odd_sum_s2 = odd_sum_from_min_s2;
      end else begin
        odd_sum_s2 = odd_sum_from_coef_s2;
      end
    end

    // Replace a value out of range by its limit
    always_comb begin
      if (odd_sum_s2.high) begin
        lms_bank_coef_value[k] = DFE_COEF_W'(UPDATE_MAX);
      end else if (odd_sum_s2.low) begin
        lms_bank_coef_value[k] = DFE_COEF_W'(UPDATE_MIN);
      end else begin
        lms_bank_coef_value[k] = DFE_COEF_W'(odd_sum_s2.value);
      end
    end

    assign tap_clamp_s2[EVEN][k] = even_high_s2 || even_low_s2;
    assign tap_clamp_s2[ODD][k] = odd_sum_s2.high || odd_sum_s2.low;

    assign lms_bank_coef_update[k] = reg_lms_enable;
  end

  // Flag the symbols that clamped a tap
  for (genvar l = 0; l < LANES; l++) begin : g_clamp
    assign symbol_clamp_s2[l] = reg_lms_enable && (|tap_clamp_s2[l]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_reg_clamp <= '0;
    end else begin
      lms_reg_clamp <= symbol_clamp_s2;
    end
  end

endmodule
