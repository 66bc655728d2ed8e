// NEXT canceller checker

module bgt_next_checker
  import bgt_pkg::*;
#(
    parameter int TAPS       = NEXT_TAPS,
    parameter int HIST_DEPTH = TX_HIST_DEPTH
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input pam_code_t      [NEXT_FILTERS-1:0][HIST_DEPTH-1:0] txh_nx_hist,
    input cancel_shift_t                                     reg_nx_shift,
    input next_estimate_t [       LANES-1:0]                 nx_dfe_estimate
);

  localparam int TERMS = NEXT_FILTERS * TAPS;
  localparam int SUM_BOUND = TERMS * 2 * ((1 << (CANCEL_USED_W - 1)) - 1);

  // The stated sum width must hold the bound
  if (SUM_BOUND >= (1 << (NEXT_SUM_W - 1))) begin : g_bound_check
    $error("bgt_next_checker: sum bound %0d does not fit s%0d", SUM_BOUND, NEXT_SUM_W);
  end

  cancel_shift_t shift_held;
  longint        estimate       [LANES];
  longint        estimate_bound;

  // Keep the shift that the estimates on the output were made with
  always_ff @(posedge clk) begin
    shift_held <= reg_nx_shift;
  end

  always_comb begin
    estimate_bound = longint'(SUM_BOUND) << shift_held;
    for (int lane = 0; lane < LANES; lane++) begin
      estimate[lane] = longint'(nx_dfe_estimate[lane]);
    end
  end

  // History codes
  for (genvar filter = 0; filter < NEXT_FILTERS; filter++) begin : g_filter
    for (genvar j = 0; j < HIST_DEPTH; j++) begin : g_hist
      a_hist_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(txh_nx_hist[filter][j]) >= -2 && int'(txh_nx_hist[filter][j]) <= 2);
    end
  end

  // Estimates
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_estimate_shift :
    assert property (@(posedge clk) disable iff (!rst_n)
        (nx_dfe_estimate[lane] & ((1 << shift_held) - 1)) == 0);

    a_estimate_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        estimate[lane] >= -estimate_bound && estimate[lane] <= estimate_bound);
  end

  // Reset state
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> nx_dfe_estimate == '0);

endmodule

bind bgt_next_canceller bgt_next_checker #(
    .TAPS      (TAPS),
    .HIST_DEPTH(HIST_DEPTH)
) u_next_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .txh_nx_hist    (txh_nx_hist),
    .reg_nx_shift   (reg_nx_shift),
    .nx_dfe_estimate(nx_dfe_estimate)
);
