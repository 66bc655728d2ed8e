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

  localparam int SINGLE_W = ERR_W + ERROR_SHIFT + 1;
  localparam int DOUBLE_W = SINGLE_W + 1;

  // Round the steps of codes +1 and +2 for each symbol. Round to nearest even is odd, so the
  // steps of -1 and -2 are their negatives.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [SINGLE_W-1:0] single_twice;
    logic signed [DOUBLE_W-1:0] double_twice;
    logic                       single_up;
    logic                       double_up;
    logic signed [ DELTA_W-1:0] single_delta;
    logic signed [ DELTA_W-1:0] double_delta;

    bgt_round_even #(
        .VALUE_W(ERR_W),
        .SCALE  (ERROR_SHIFT)
    ) u_single (
        .lms_rnd_value(err_lms_error[lane]),
        .reg_rnd_shift(reg_lms_step),
        .rnd_lms_twice(single_twice),
        .rnd_lms_up   (single_up)
    );

    bgt_round_even #(
        .VALUE_W(ERR_W),
        .SCALE  (ERROR_SHIFT + 1)
    ) u_double (
        .lms_rnd_value(err_lms_error[lane]),
        .reg_rnd_shift(reg_lms_step),
        .rnd_lms_twice(double_twice),
        .rnd_lms_up   (double_up)
    );

    assign single_delta = DELTA_W'((single_twice + SINGLE_W'($signed({1'b0, single_up}))) >>> 1);
    assign double_delta = DELTA_W'((double_twice + DOUBLE_W'($signed({1'b0, double_up}))) >>> 1);

    // List the steps of codes -2, -1, +1 and +2
    assign lms_tap_delta[lane][0] = -double_delta;
    assign lms_tap_delta[lane][1] = -single_delta;
    assign lms_tap_delta[lane][2] = single_delta;
    assign lms_tap_delta[lane][3] = double_delta;
  end

endmodule
