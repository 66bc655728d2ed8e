// NEXT canceller

module bgt_next_canceller
  import bgt_pkg::*;
#(
    parameter int TAPS       = NEXT_TAPS,
    parameter int HIST_DEPTH = TX_HIST_DEPTH
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the canceller window of each history is read.
    input  pam_code_t      [NEXT_FILTERS-1:0][HIST_DEPTH-1:0] txh_nx_hist,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coef_req_t                                         reg_nx_coef_req,
    input  cancel_shift_t                                     reg_nx_shift,
    output logic           [ COEF_DATA_W-1:0]                 nx_reg_coef_rdata,
    output next_estimate_t [       LANES-1:0]                 nx_dfe_estimate
);

  localparam int TERMS = NEXT_FILTERS * TAPS;

  // Read the taps of symbols 2n and 2n+1 in cycle n + TAP_READ_CYCLE. The
  // history then holds t[2n + LANES*TAP_READ_CYCLE - 1 - j] in h[j], so tap k
  // of lane l finds t[2n + l - CANCEL_WINDOW_START - k] at h[HIST_BASE - l + k].
  localparam int TAP_READ_CYCLE = 4;
  localparam int HIST_BASE = LANES * TAP_READ_CYCLE - 1 + CANCEL_WINDOW_START;

  if (HIST_BASE + TAPS > HIST_DEPTH) begin : g_depth_check
    $error("bgt_next_canceller needs HIST_DEPTH of at least %0d", HIST_BASE + TAPS);
  end

  pam_code_t [LANES-1:0][        TERMS-1:0] nx_flt_code;
  logic      [TERMS-1:0][CANCEL_USED_W-1:0] cbk_flt_coef;

  // Pick the window codes, filter by filter
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar filter = 0; filter < NEXT_FILTERS; filter++) begin : g_filter
      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        assign nx_flt_code[lane][filter*TAPS+tap] = txh_nx_hist[filter][HIST_BASE-lane+tap];
      end
    end
  end

  bgt_cancel_bank #(
      .FILTERS(NEXT_FILTERS),
      .TAPS   (TAPS)
  ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_cbk_coef_req  (reg_nx_coef_req),
      .cbk_reg_coef_rdata(nx_reg_coef_rdata),
      .cbk_flt_coef      (cbk_flt_coef)
  );

  // Sum the three filters in one adder tree
  bgt_cancel_filter #(
      .TERMS(TERMS),
      .EST_W(NEXT_EST_W)
  ) u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .hist_flt_code   (nx_flt_code),
      .cbk_flt_coef    (cbk_flt_coef),
      .reg_flt_shift   (reg_nx_shift),
      .flt_dfe_estimate(nx_dfe_estimate)
  );

endmodule
