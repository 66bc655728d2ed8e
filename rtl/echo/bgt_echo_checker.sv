// Echo canceller checker

module bgt_echo_checker
  import bgt_pkg::*;
#(
    parameter int TAPS       = EC_TAPS,
    parameter int HIST_DEPTH = TX_HIST_DEPTH
) (
    input logic                           clk,
    input logic                           rst_n,
    input pam_code_t     [HIST_DEPTH-1:0] txh_ec_hist,
    input cancel_shift_t                  reg_ec_shift,
    input ec_estimate_t  [     LANES-1:0] ec_dfe_estimate
);

  localparam int TERMS = TAPS;
  localparam int SUM_BOUND = TERMS * 2 * ((1 << (CANCEL_USED_W - 1)) - 1);

  // The stated sum width must hold the bound
  if (SUM_BOUND >= (1 << (EC_SUM_W - 1))) begin : g_bound_check
    $error("bgt_echo_checker: sum bound %0d does not fit s%0d", SUM_BOUND, EC_SUM_W);
  end

  cancel_shift_t shift_held;
  longint        estimate       [LANES];
  longint        estimate_bound;

  // Keep the shift that the estimates on the output were made with
  always_ff @(posedge clk) begin
    shift_held <= reg_ec_shift;
  end

  always_comb begin
    estimate_bound = longint'(SUM_BOUND) << shift_held;
    for (int lane = 0; lane < LANES; lane++) begin
      estimate[lane] = longint'(ec_dfe_estimate[lane]);
    end
  end

  // History codes
  for (genvar j = 0; j < HIST_DEPTH; j++) begin : g_hist
    a_hist_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(txh_ec_hist[j]) >= -2 && int'(txh_ec_hist[j]) <= 2);
  end

  // Estimates
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_estimate_shift :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ec_dfe_estimate[lane] & ((1 << shift_held) - 1)) == 0);

    a_estimate_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        estimate[lane] >= -estimate_bound && estimate[lane] <= estimate_bound);
  end

  // Reset state
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> ec_dfe_estimate == '0);

endmodule

bind bgt_echo_canceller bgt_echo_checker #(
    .TAPS      (TAPS),
    .HIST_DEPTH(HIST_DEPTH)
) u_echo_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .txh_ec_hist    (txh_ec_hist),
    .reg_ec_shift   (reg_ec_shift),
    .ec_dfe_estimate(ec_dfe_estimate)
);
