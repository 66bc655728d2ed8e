// DFE and slicer checker

module bgt_dfe_checker
  import bgt_pkg::*;
#(
    int TAPS = DFE_TAPS,
    localparam int LEVELS = 5,
    localparam int TERM_W = DFE_USED_W + 1,
    localparam int EARLY_W = TERM_W + $clog2(TAPS),
    localparam int CANDIDATE_W = 1 + ERR_W + SOFT_W + CODE_W
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input ffe_out_t       [      LANES-1:0]                                  ffe_dfe_out,
    input ec_estimate_t   [      LANES-1:0]                                  ec_dfe_estimate,
    input next_estimate_t [      LANES-1:0]                                  nx_dfe_estimate,
    input logic                                                              reg_dfe_training,
    // The unit, pair and filter fields are matched before the request arrives.
    /* verilator lint_off UNUSEDSIGNAL */
    input coef_req_t                                                         reg_dfe_coef_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [COEF_DATA_W-1:0]                                  dfe_reg_coef_rdata,
    input soft_symbol_t   [      LANES-1:0]                                  dfe_dsk_soft,
    input pam_code_t      [      LANES-1:0]                                  dfe_dsk_decision,
    input slicer_error_t  [      LANES-1:0]                                  dfe_lms_error,
    input soft_symbol_t   [      LANES-1:0]                                  dfe_lms_residual,
    input logic           [      LANES-1:0]                                  dfe_reg_sat,
    input logic           [       TAPS-1:0][DFE_COEF_W-1:0]                  coef_stored,
    input logic           [       TAPS-1:0][DFE_USED_W-1:0]                  coef_used,
    input logic           [      LANES-1:0][     SUM_W-1:0]                  sum_cancel,
    input logic           [      LANES-1:0][   EARLY_W-1:0]                  sum_dfe_early,
    input logic           [      LANES-1:0][     SUM_W-1:0]                  sum_early_s1,
    input logic           [      LANES-1:0][     SUM_W-1:0]                  sum_loop,
    input logic           [     LEVELS-1:0][    TERM_W-1:0]                  first_term,
    input logic           [      LANES-1:0][    LEVELS-1:0][CANDIDATE_W-1:0] candidate
);

  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam longint CANCEL_BOUND = (64'sd1 << 18) + (64'sd1 << 24) + (64'sd1 << 25);
  localparam longint SUM_BOUND = 64'sd1 << 26;
  localparam longint USED_BOUND = (64'sd1 << (DFE_USED_W - 1)) - 1;
  localparam longint EARLY_BOUND = longint'(TAPS) * 2 * USED_BOUND - 4 * USED_BOUND;
  localparam longint ERROR_BOUND = 2560;
  localparam longint SOFT_HIGH = (64'sd1 << (SOFT_W - 1)) - 1;
  localparam longint SOFT_LOW = -(64'sd1 << (SOFT_W - 1));

  typedef struct packed {
    logic          sat;
    slicer_error_t error;
    soft_symbol_t  symbol;
    pam_code_t     decision;
  } candidate_t;

  candidate_t [LANES-1:0] chosen_s2;
  candidate_t [LANES-1:0][LEVELS-1:0] candidate_s2;
  longint early_expected_s1[LANES];
  logic training_s2;
  pam_code_t odd_decision_s3;

  // Widen a signed word of any packed width
  function automatic longint wide(logic [63:0] value, int width);
    return longint'(value << (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint product(logic [DFE_USED_W-1:0] coef, pam_code_t code);
    return wide(64'(coef), DFE_USED_W) * longint'(code);
  endfunction

  function automatic logic [DFE_COEF_W-1:0] clamp_coef(logic signed [COEF_DATA_W-1:0] value);
    if (value > COEF_DATA_W'(DFE_COEF_MAX)) return DFE_COEF_MAX;
    if (value < -COEF_DATA_W'(DFE_COEF_MAX)) return -DFE_COEF_MAX;
    return value[DFE_COEF_W-1:0];
  endfunction

  function automatic int level_index(pam_code_t code);
    return int'(code) + 2;
  endfunction

  function automatic bit legal(pam_code_t code);
    return code >= -3'sd2 && code <= 3'sd2;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Registered outputs as one record per lane
  for (genvar l = 0; l < LANES; l++) begin : g_chosen
    assign chosen_s2[l] = '{
            sat: dfe_reg_sat[l],
            error: dfe_lms_error[l],
            symbol: dfe_dsk_soft[l],
            decision: dfe_dsk_decision[l]
        };
  end

  // Hold the loop cycle inputs for the checks one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s2 <= '0;
      training_s2 <= 1'b0;
      odd_decision_s3 <= '0;
      for (int l = 0; l < LANES; l++) begin
        early_expected_s1[l] <= 0;
      end
    end else begin
      candidate_s2 <= candidate;
      training_s2 <= reg_dfe_training;
      odd_decision_s3 <= dfe_dsk_decision[ODD];
      for (int l = 0; l < LANES; l++) begin
        early_expected_s1[l] <= wide(64'(sum_cancel[l]), SUM_W) -
            wide(64'(sum_dfe_early[l]), EARLY_W);
      end
    end
  end

  // Decisions and slicer error
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_decision_legal :
    assert property (@(posedge clk) disable iff (!rst_n) legal(dfe_dsk_decision[l]));

    a_training_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        training_s2 |-> dfe_dsk_decision[l] inside {-3'sd2, 3'sd0, 3'sd2});

    a_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        longint'(dfe_lms_error[l]) ==
        longint'(dfe_dsk_soft[l]) - SOFT_LEVEL * longint'(dfe_dsk_decision[l]));

    a_error_bound :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(
        longint'(dfe_lms_error[l])
    ) <= ERROR_BOUND);

    a_sat_at_rail :
    assert property (@(posedge clk) disable iff (!rst_n) dfe_reg_sat[l] |->
        longint'(dfe_dsk_soft[l]) inside {SOFT_HIGH, SOFT_LOW});

    // Sums never wrap
    a_cancel_sum :
    assert property (@(posedge clk) disable iff (!rst_n) wide(
        64'(sum_cancel[l]), SUM_W
    ) == 8 * longint'(ffe_dfe_out[l]) - longint'(ec_dfe_estimate[l]) -
        longint'(nx_dfe_estimate[l]) && magnitude(
        wide(64'(sum_cancel[l]), SUM_W)
    ) < CANCEL_BOUND);

    a_early_sum_bound :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(
        wide(64'(sum_dfe_early[l]), EARLY_W)
    ) <= EARLY_BOUND);

    a_early_register :
    assert property (@(posedge clk) disable iff (!rst_n) wide(
        64'(sum_early_s1[l]), SUM_W
    ) == early_expected_s1[l]);

    for (genvar j = 0; j < LEVELS; j++) begin : g_level
      a_candidate_bound :
      assert property (@(posedge clk) disable iff (!rst_n) magnitude(
          wide(64'(sum_loop[l]), SUM_W) - wide(64'(first_term[j]), TERM_W)
      ) < SUM_BOUND);
    end
  end

  // Late terms come from the decision register
  a_loop_sum_even :
  assert property (@(posedge clk) disable iff (!rst_n) wide(
      64'(sum_loop[EVEN]), SUM_W
  ) == wide(
      64'(sum_early_s1[EVEN]), SUM_W
  ) - product(
      coef_used[1], dfe_dsk_decision[EVEN]
  ));

  a_loop_sum_odd :
  assert property (@(posedge clk) disable iff (!rst_n) wide(
      64'(sum_loop[ODD]), SUM_W
  ) == wide(
      64'(sum_early_s1[ODD]), SUM_W
  ) - product(
      coef_used[1], dfe_dsk_decision[ODD]
  ) - product(
      coef_used[2], dfe_dsk_decision[EVEN]
  ));

  // Each symbol takes the candidate of the decision before it
  a_loop_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      chosen_s2[EVEN] == candidate_s2[EVEN][level_index(
      odd_decision_s3
  )]);

  a_loop_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      chosen_s2[ODD] == candidate_s2[ODD][level_index(
      dfe_dsk_decision[EVEN]
  )]);

  // Coefficients
  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    a_stored_range :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(
        wide(64'(coef_stored[k]), DFE_COEF_W)
    ) <= longint'(DFE_COEF_MAX));

    a_used_rounding :
    assert property (@(posedge clk) disable iff (!rst_n) wide(
        64'(coef_used[k]), DFE_USED_W
    ) == (wide(
        64'(coef_stored[k]), DFE_COEF_W
    ) + (64'sd1 << (DFE_DROP - 1))) >>> DFE_DROP && magnitude(
        wide(64'(coef_used[k]), DFE_USED_W)
    ) <= USED_BOUND);

    a_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_dfe_coef_req.load && reg_dfe_coef_req.tap == COEF_TAP_W'(k) |=>
        coef_stored[k] == clamp_coef(
        $past(reg_dfe_coef_req.data)
    ));

    a_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_dfe_coef_req.read && reg_dfe_coef_req.tap == COEF_TAP_W'(k) |=>
        wide(
        64'(dfe_reg_coef_rdata), COEF_DATA_W
    ) == $past(
        wide(64'(coef_stored[k]), DFE_COEF_W)
    ));
  end

  a_request_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_dfe_coef_req.read || reg_dfe_coef_req.load |-> reg_dfe_coef_req.tap < COEF_TAP_W'(TAPS));

  a_rdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_dfe_coef_req.read |=> $stable(
      dfe_reg_coef_rdata
  ));

  // Reset state
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> dfe_dsk_decision == '0 && dfe_dsk_soft == '0 &&
      dfe_lms_error == '0 && dfe_lms_residual == '0 && dfe_reg_sat == '0);

endmodule

bind bgt_dfe_slicer bgt_dfe_checker #(
    .TAPS(TAPS)
) u_dfe_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ffe_dfe_out       (ffe_dfe_out),
    .ec_dfe_estimate   (ec_dfe_estimate),
    .nx_dfe_estimate   (nx_dfe_estimate),
    .reg_dfe_training  (reg_dfe_training),
    .reg_dfe_coef_req  (reg_dfe_coef_req),
    .dfe_reg_coef_rdata(dfe_reg_coef_rdata),
    .dfe_dsk_soft      (dfe_dsk_soft),
    .dfe_dsk_decision  (dfe_dsk_decision),
    .dfe_lms_error     (dfe_lms_error),
    .dfe_lms_residual  (dfe_lms_residual),
    .dfe_reg_sat       (dfe_reg_sat),
    .coef_stored       (u_coef_bank.coef_stored),
    .coef_used         (coef_used),
    .sum_cancel        (sum_cancel),
    .sum_dfe_early     (sum_dfe_early),
    .sum_early_s1      (sum_early_s1),
    .sum_loop          (sum_loop),
    .first_term        (first_term),
    .candidate         (candidate)
);
