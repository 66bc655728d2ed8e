// Echo canceller

module bgt_echo_canceller
  import bgt_pkg::*;
#(
    parameter int TAPS       = EC_TAPS,
    parameter int HIST_DEPTH = TX_HIST_DEPTH
) (
    input  logic                            clk,
    input  logic                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the canceller window of the history is read.
    input  pam_code_t     [ HIST_DEPTH-1:0] txh_ec_hist,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coef_req_t                       reg_ec_coef_req,
    input  cancel_shift_t                   reg_ec_shift,
    output logic          [COEF_DATA_W-1:0] ec_reg_coef_rdata,
    output ec_estimate_t  [      LANES-1:0] ec_dfe_estimate
);

  // Read the taps of symbols 2n and 2n+1 in cycle n + TAP_READ_CYCLE. The
  // history then holds t[2n + LANES*TAP_READ_CYCLE - 1 - j] in h[j], so tap k
  // of lane l finds t[2n + l - CANCEL_WINDOW_START - k] at h[HIST_BASE - l + k].
  localparam int TAP_READ_CYCLE = 4;
  localparam int HIST_BASE = LANES * TAP_READ_CYCLE - 1 + CANCEL_WINDOW_START;

  if (HIST_BASE + TAPS > HIST_DEPTH) begin : g_depth_check
    $error("bgt_echo_canceller needs HIST_DEPTH of at least %0d", HIST_BASE + TAPS);
  end

  pam_code_t [LANES-1:0][         TAPS-1:0] ec_flt_code;
  logic      [ TAPS-1:0][CANCEL_USED_W-1:0] cbk_flt_coef;

  // Pick the window codes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      assign ec_flt_code[lane][tap] = txh_ec_hist[HIST_BASE-lane+tap];
    end
  end

  bgt_cancel_bank #(
      .FILTERS(1),
      .TAPS   (TAPS)
  ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_cbk_coef_req  (reg_ec_coef_req),
      .cbk_reg_coef_rdata(ec_reg_coef_rdata),
      .cbk_flt_coef      (cbk_flt_coef)
  );

  bgt_cancel_filter #(
      .TERMS(TAPS),
      .EST_W(EC_EST_W)
  ) u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .hist_flt_code   (ec_flt_code),
      .cbk_flt_coef    (cbk_flt_coef),
      .reg_flt_shift   (reg_ec_shift),
      .flt_dfe_estimate(ec_dfe_estimate)
  );

endmodule
