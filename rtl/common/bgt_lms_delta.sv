// LMS step values

module bgt_lms_delta
  import bgt_pkg::*;
#(
    parameter int ERROR_SHIFT = 10,
    localparam int CODE_STEPS = 2 * CODE_MAX,
    localparam int PRODUCT_W = ERR_W + 2,
    localparam int DELTA_W = PRODUCT_W + ERROR_SHIFT
) (
    input  slicer_error_t [LANES-1:0]                              err_lms_error,
    input  step_t                                                  reg_lms_step,
    output logic          [LANES-1:0][CODE_STEPS-1:0][DELTA_W-1:0] lms_tap_delta
);

  localparam int DOUBLED_W = DELTA_W + 1;

  typedef logic signed [DELTA_W-1:0] delta_t;

  // Scale the error by a nonzero code and round it by the step shift
  function automatic delta_t scale_error(slicer_error_t error, pam_code_t code, step_t shift);
    logic signed [PRODUCT_W-1:0] product;
    logic signed [DOUBLED_W-1:0] doubled;
    case (code)
      3'sd1:   product = PRODUCT_W'(error);
      3'sd2:   product = PRODUCT_W'(error) <<< 1;
      -3'sd1:  product = -PRODUCT_W'(error);
      default: product = -(PRODUCT_W'(error) <<< 1);
    endcase

    // Round half up as (floor(2v / 2**u) + 1) / 2, which takes one shifter and
    // one increment. With u = 0 it returns v.
    doubled = (DOUBLED_W'(product) <<< (ERROR_SHIFT + 1)) >>> shift;
    doubled = doubled + DOUBLED_W'(1);
    return DELTA_W'(doubled >>> 1);
  endfunction

  // Compute the steps of codes -2, -1, +1 and +2 for each symbol
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lms_tap_delta[lane][0] = scale_error(err_lms_error[lane], -3'sd2, reg_lms_step);
      lms_tap_delta[lane][1] = scale_error(err_lms_error[lane], -3'sd1, reg_lms_step);
      lms_tap_delta[lane][2] = scale_error(err_lms_error[lane], 3'sd1, reg_lms_step);
      lms_tap_delta[lane][3] = scale_error(err_lms_error[lane], 3'sd2, reg_lms_step);
    end
  end

endmodule
