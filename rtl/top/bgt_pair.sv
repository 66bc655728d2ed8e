// Receive pair

module bgt_pair
  import bgt_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  adc_sample_t   [        LANES-1:0]                    adc_ffe_sample,
    input  logic          [        LANES-1:0][       CODE_W-1:0] pcs_txh_code,
    input  logic          [SHAPER_MAIN_W-1:0]                    reg_txh_shaper_main,
    input  logic signed   [SHAPER_POST_W-1:0]                    reg_txh_shaper_post,
    input  pair_config_t                                         reg_pair_config,
    input  logic                                                 top_dfe_training,
    input  coef_req_t                                            reg_pair_coef_req,
    input  logic                                                 reg_pair_coef_select,
    input  coef_init_t                                           reg_pair_coef_init,
    input  adapt_ctrl_t                                          seq_pair_adapt_ctrl,
    input  logic          [  ADAPT_UNITS-1:0]                    seq_pair_reinit,
    input  logic          [  ADAPT_UNITS-1:0]                    seq_pair_own_reinit,
    input  logic                                                 seq_pair_alt_start,
    input  gain_step_t                                           agc_pair_gain_step,
    input  pam_code_t     [ NEXT_FILTERS-1:0][TX_HIST_DEPTH-1:0] txh_nx_hist,
    output pam_code_t     [TX_HIST_DEPTH-1:0]                    txh_cancel_hist,
    output dac_word_t     [        LANES-1:0]                    txh_dac_word,
    output soft_symbol_t  [        LANES-1:0]                    dsk_pcs_soft,
    output pam_code_t     [        LANES-1:0]                    dsk_pcs_decision,
    output slicer_error_t [        LANES-1:0]                    pair_seq_error,
    output soft_symbol_t  [        LANES-1:0]                    pair_seq_residual,
    output pam_code_t     [        LANES-1:0]                    pair_seq_decision,
    output adc_sample_t   [          LANES:0]                    pair_seq_regressor,
    output dfe_tap_t                                             pair_tr_first_tap,
    output ffe_tap_t                                             pair_tr_precursor_tap,
    output ffe_tap_t                                             pair_tr_postcursor_tap,
    output pair_events_t                                         pair_reg_events,
    output logic          [   COEF_SLOTS-1:0][  COEF_DATA_W-1:0] pair_reg_coef_rdata
);

  coef_req_t                  reg_ec_coef_req;
  coef_req_t                  reg_nx_coef_req;
  coef_req_t                  reg_ffe_coef_req;
  coef_req_t                  reg_dfe_coef_req;

  ffe_out_t       [LANES-1:0] ffe_dfe_out;
  ec_estimate_t   [LANES-1:0] ec_dfe_estimate;
  next_estimate_t [LANES-1:0] nx_dfe_estimate;
  soft_symbol_t   [LANES-1:0] dfe_dsk_soft;
  pam_code_t      [LANES-1:0] dfe_dsk_decision;
  slicer_error_t  [LANES-1:0] dfe_lms_error;
  soft_symbol_t   [LANES-1:0] dfe_lms_residual;
  logic           [LANES-1:0] txh_reg_illegal;
  logic           [LANES-1:0] ffe_reg_sat;
  logic           [LANES-1:0] dfe_reg_sat;
  slicer_error_t  [LANES-1:0] pair_cancel_error;
  logic           [LANES-1:0] ec_reg_clamp;
  logic           [LANES-1:0] nx_reg_clamp;
  logic           [LANES-1:0] ffe_reg_clamp;
  logic           [LANES-1:0] dfe_reg_clamp;

  // Pass on only the requests for this pair and unit
  always_comb begin
    reg_ec_coef_req = reg_pair_coef_req;
    reg_ec_coef_req.read  = reg_pair_coef_req.read && reg_pair_coef_select &&
        (reg_pair_coef_req.unit == COEF_UNIT_ECHO);
    reg_ec_coef_req.load  = reg_pair_coef_req.load && reg_pair_coef_select &&
        (reg_pair_coef_req.unit == COEF_UNIT_ECHO);

    reg_nx_coef_req = reg_pair_coef_req;
    reg_nx_coef_req.read  = reg_pair_coef_req.read && reg_pair_coef_select &&
        (reg_pair_coef_req.unit == COEF_UNIT_NEXT);
    reg_nx_coef_req.load  = reg_pair_coef_req.load && reg_pair_coef_select &&
        (reg_pair_coef_req.unit == COEF_UNIT_NEXT);

    reg_ffe_coef_req = reg_pair_coef_req;
    reg_ffe_coef_req.read = reg_pair_coef_req.read && reg_pair_coef_select &&
        ((reg_pair_coef_req.unit == COEF_UNIT_FFE) || (reg_pair_coef_req.unit == COEF_UNIT_GAIN));
    reg_ffe_coef_req.load = reg_pair_coef_req.load && reg_pair_coef_select &&
        ((reg_pair_coef_req.unit == COEF_UNIT_FFE) || (reg_pair_coef_req.unit == COEF_UNIT_GAIN));

    reg_dfe_coef_req = reg_pair_coef_req;
    reg_dfe_coef_req.read = reg_pair_coef_req.read && reg_pair_coef_select &&
        (reg_pair_coef_req.unit == COEF_UNIT_DFE);
    reg_dfe_coef_req.load = reg_pair_coef_req.load && reg_pair_coef_select &&
        (reg_pair_coef_req.unit == COEF_UNIT_DFE);
  end

  // Join the port and pair reinitializations
  logic [ADAPT_UNITS-1:0] pair_reinit;

  assign pair_reinit = seq_pair_reinit | seq_pair_own_reinit;

  // Pick the canceller error source
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (seq_pair_adapt_ctrl.residual) begin
        pair_cancel_error[lane] = slicer_error_t'(dfe_lms_residual[lane]);
      end else begin
        pair_cancel_error[lane] = dfe_lms_error[lane];
      end
    end
  end

  // Check, shape and record the TX codes
  bgt_tx_history u_tx_history (
      .clk                (clk),
      .rst_n              (rst_n),
      .pcs_txh_code       (pcs_txh_code),
      .reg_txh_shaper_main(reg_txh_shaper_main),
      .reg_txh_shaper_post(reg_txh_shaper_post),
      .txh_cancel_hist    (txh_cancel_hist),
      .txh_dac_word       (txh_dac_word),
      .txh_reg_illegal    (txh_reg_illegal)
  );

  // Equalize and trim the gain
  bgt_ffe u_ffe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .adc_ffe_sample       (adc_ffe_sample),
      .reg_ffe_coef_req     (reg_ffe_coef_req),
      .ffe_reg_coef_rdata   (pair_reg_coef_rdata[COEF_SLOT_FFE]),
      .ffe_dfe_out          (ffe_dfe_out),
      .ffe_reg_sat          (ffe_reg_sat),
      .ffe_tr_precursor_tap (pair_tr_precursor_tap),
      .ffe_tr_postcursor_tap(pair_tr_postcursor_tap),
      .ffe_seq_regressor    (pair_seq_regressor),
      .reg_ffe_adapt_enable (seq_pair_adapt_ctrl.enable[ADAPT_FFE]),
      .reg_ffe_adapt_step   (seq_pair_adapt_ctrl.step[ADAPT_FFE]),
      .reg_gain_adapt_enable(seq_pair_adapt_ctrl.enable[ADAPT_GAIN]),
      .reg_gain_adapt_step  (seq_pair_adapt_ctrl.step[ADAPT_GAIN]),
      .dfe_ffe_error        (dfe_lms_error),
      .dfe_ffe_decision     (dfe_dsk_decision),
      .ffe_reg_clamp        (ffe_reg_clamp),
      .seq_ffe_reinit       (pair_reinit[ADAPT_FFE]),
      .seq_gain_reinit      (pair_reinit[ADAPT_GAIN]),
      .reg_ffe_coef_init    (reg_pair_coef_init),
      .seq_ffe_alt_start    (seq_pair_alt_start),
      .agc_ffe_gain_step    (agc_pair_gain_step)
  );

  // Estimate the echo
  bgt_echo_canceller u_echo_canceller (
      .clk                (clk),
      .rst_n              (rst_n),
      .txh_ec_hist        (txh_cancel_hist),
      .reg_ec_shift       (reg_pair_config.echo_shift),
      .reg_ec_coef_req    (reg_ec_coef_req),
      .ec_reg_coef_rdata  (pair_reg_coef_rdata[COEF_SLOT_ECHO]),
      .ec_dfe_estimate    (ec_dfe_estimate),
      .reg_ec_adapt_enable(seq_pair_adapt_ctrl.enable[ADAPT_ECHO]),
      .reg_ec_adapt_step  (seq_pair_adapt_ctrl.step[ADAPT_ECHO]),
      .pair_ec_error      (pair_cancel_error),
      .ec_reg_clamp       (ec_reg_clamp),
      .seq_ec_reinit      (pair_reinit[ADAPT_ECHO])
  );

  // Estimate the NEXT from the other pairs
  bgt_next_canceller u_next_canceller (
      .clk                (clk),
      .rst_n              (rst_n),
      .txh_nx_hist        (txh_nx_hist),
      .reg_nx_shift       (reg_pair_config.next_shift),
      .reg_nx_coef_req    (reg_nx_coef_req),
      .nx_reg_coef_rdata  (pair_reg_coef_rdata[COEF_SLOT_NEXT]),
      .nx_dfe_estimate    (nx_dfe_estimate),
      .reg_nx_adapt_enable(seq_pair_adapt_ctrl.enable[ADAPT_NEXT]),
      .reg_nx_adapt_step  (seq_pair_adapt_ctrl.step[ADAPT_NEXT]),
      .pair_nx_error      (pair_cancel_error),
      .nx_reg_clamp       (nx_reg_clamp),
      .seq_nx_reinit      (pair_reinit[ADAPT_NEXT])
  );

  // Sum, equalize and slice
  bgt_dfe_slicer u_dfe_slicer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ffe_dfe_out         (ffe_dfe_out),
      .ec_dfe_estimate     (ec_dfe_estimate),
      .nx_dfe_estimate     (nx_dfe_estimate),
      .reg_dfe_training    (top_dfe_training),
      .reg_dfe_coef_req    (reg_dfe_coef_req),
      .dfe_reg_coef_rdata  (pair_reg_coef_rdata[COEF_SLOT_DFE]),
      .dfe_dsk_soft        (dfe_dsk_soft),
      .dfe_dsk_decision    (dfe_dsk_decision),
      .dfe_lms_error       (dfe_lms_error),
      .dfe_lms_residual    (dfe_lms_residual),
      .dfe_tr_first_tap    (pair_tr_first_tap),
      .dfe_reg_sat         (dfe_reg_sat),
      .reg_dfe_adapt_enable(seq_pair_adapt_ctrl.enable[ADAPT_DFE]),
      .reg_dfe_adapt_step  (seq_pair_adapt_ctrl.step[ADAPT_DFE]),
      .dfe_reg_clamp       (dfe_reg_clamp),
      .seq_dfe_reinit      (pair_reinit[ADAPT_DFE])
  );

  // Delay by the pair skew
  bgt_deskew u_deskew (
      .clk             (clk),
      .rst_n           (rst_n),
      .dfe_dsk_soft    (dfe_dsk_soft),
      .dfe_dsk_decision(dfe_dsk_decision),
      .reg_dsk_delay   (reg_pair_config.deskew),
      .dsk_pcs_soft    (dsk_pcs_soft),
      .dsk_pcs_decision(dsk_pcs_decision)
  );

  // Share the registered error, residual and decision
  assign pair_seq_error    = dfe_lms_error;
  assign pair_seq_residual = dfe_lms_residual;
  assign pair_seq_decision = dfe_dsk_decision;

  // Collect the event flags
  assign pair_reg_events.illegal_tx = txh_reg_illegal;
  assign pair_reg_events.ffe_sat    = ffe_reg_sat;
  assign pair_reg_events.sum_sat    = dfe_reg_sat;

  // Count a symbol once however many units clamped
  assign pair_reg_events.clamp = ec_reg_clamp | nx_reg_clamp | ffe_reg_clamp | dfe_reg_clamp;

endmodule
