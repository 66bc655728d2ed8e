// Bourget-DSP top level

module bgt_top
  import bgt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic [   NUM_PAIRS-1:0][LANES-1:0][ ADC_W-1:0] adc_dsp_sample,
    input  logic [   NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] pcs_dsp_tx_code,
    output logic [   NUM_PAIRS-1:0][LANES-1:0][ DAC_W-1:0] dsp_dac_word,
    output logic [   NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] dsp_dec_soft,
    output logic [   NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] dsp_dec_symbol,
    output logic                                           dsp_dec_valid,
    output logic [ AFE_PHASE_W-1:0]                        dsp_afe_phase,
    output logic [  AFE_GAIN_W-1:0]                        dsp_afe_gain,
    input  logic                                           ctl_dsp_role,
    input  logic [PHASE_CODE_W-1:0]                        ctl_dsp_phase,
    output logic                                           dsp_ctl_loc_rcvr_status,
    input  logic                                           psel,
    input  logic                                           penable,
    input  logic                                           pwrite,
    input  logic [  APB_ADDR_W-1:0]                        paddr,
    input  logic [  APB_DATA_W-1:0]                        pwdata,
    input  logic [  APB_STRB_W-1:0]                        pstrb,
    input  logic [  APB_PROT_W-1:0]                        pprot,
    output logic [  APB_DATA_W-1:0]                        prdata,
    output logic                                           pready,
    output logic                                           pslverr
);

  localparam int VALID_COUNT_W = $clog2(RX_LATENCY);

  localparam int SEQ_TRAINING_COPY = NUM_PAIRS;
  localparam int TR_TRAINING_COPY = NUM_PAIRS + 1;
  localparam int TRAINING_COPIES = NUM_PAIRS + 2;

  logic rst_sync_n;
  logic rst_ready_n;
  phase_e phs_seq_phase;
  phase_e phs_top_phase_next;
  role_e phs_seq_role;
  logic phs_reg_illegal;
  logic top_training_next;
  logic top_seq_training;
  logic top_tr_training;
  logic [NUM_PAIRS-1:0] top_pair_training;
  logic [TRAINING_COPIES-1:0] top_training_copy;
  logic reg_slicer_mode_unused;

  port_config_t reg_top_port_config;
  slicer_mode_e reg_top_slicer_mode_next;
  pair_config_t [NUM_PAIRS-1:0] reg_pair_config;
  coef_req_t reg_pair_coef_req;
  logic [NUM_PAIRS-1:0] reg_pair_coef_select;
  coef_init_t reg_pair_coef_init;
  seq_config_t reg_seq_config;
  sched_step_t [SCHED_STEPS-1:0] reg_seq_sched;
  timing_config_t reg_tr_config;
  agc_config_t reg_agc_config;
  logic reg_seq_retrain;
  logic reg_tr_phase_load;
  logic reg_agc_gain_load;

  adapt_ctrl_t [NUM_PAIRS-1:0] seq_pair_adapt_ctrl;
  logic [ADAPT_UNITS-1:0] seq_pair_reinit;
  logic [NUM_PAIRS-1:0][ADAPT_UNITS-1:0] seq_pair_own_reinit;
  logic [NUM_PAIRS-1:0] seq_pair_alt_start;
  timing_mode_e seq_tr_mode;
  logic seq_tr_reinit;
  logic seq_tr_windup_clear;
  agc_mode_e seq_agc_mode;
  logic seq_agc_reinit;
  logic seq_ctl_loc_rcvr_status;
  pair_average_t [NUM_PAIRS-1:0] seq_reg_average;
  seq_status_t seq_reg_status;
  logic seq_reg_maxwait;
  logic seq_reg_retrain;
  logic [NUM_PAIRS-1:0] seq_reg_overload;

  afe_phase_t tr_top_phase;
  logic [TIMING_PHASE_W-1:0] tr_reg_phase;
  logic signed [TIMING_FREQ_W-1:0] tr_reg_freq;
  logic tr_reg_slip_forward;
  logic tr_reg_slip_backward;
  logic tr_reg_limit;
  logic tr_reg_freq_clamp;

  afe_gain_t agc_top_gain;
  gain_step_t agc_pair_gain_step;
  gain_step_t top_pair_gain_step;
  logic agc_reg_rail_step;

  port_events_t top_reg_events;
  pair_events_t [NUM_PAIRS-1:0] pair_reg_events;
  logic [NUM_PAIRS-1:0][COEF_SLOTS-1:0][COEF_DATA_W-1:0] pair_reg_coef_rdata;
  slicer_error_t [NUM_PAIRS-1:0][LANES-1:0] pair_seq_error;
  soft_symbol_t [NUM_PAIRS-1:0][LANES-1:0] pair_seq_residual;
  pam_code_t [NUM_PAIRS-1:0][LANES-1:0] pair_seq_decision;
  adc_sample_t [NUM_PAIRS-1:0][LANES:0] pair_seq_regressor;
  dfe_tap_t [NUM_PAIRS-1:0] pair_tr_first_tap;
  ffe_tap_t [NUM_PAIRS-1:0] pair_tr_precursor_tap;
  ffe_tap_t [NUM_PAIRS-1:0] pair_tr_postcursor_tap;
  pam_code_t [NUM_PAIRS-1:0][TX_HIST_DEPTH-1:0] txh_cancel_hist;
  pam_code_t [NUM_PAIRS-1:0][NEXT_FILTERS-1:0][TX_HIST_DEPTH-1:0] txh_nx_hist;
  logic [VALID_COUNT_W-1:0] top_valid_count_s1;

  // Synchronize the reset
  bgt_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_sync_n (rst_sync_n),
      .rst_ready_n(rst_ready_n)
  );

  // Register the phase and role
  bgt_phase_input u_phase_input (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctl_seq_phase  (ctl_dsp_phase),
      .ctl_seq_role   (ctl_dsp_role),
      .seq_phase      (phs_seq_phase),
      .seq_phase_next (phs_top_phase_next),
      .seq_role       (phs_seq_role),
      .seq_reg_illegal(phs_reg_illegal)
  );

  // Resolve the slicer symbol set a cycle ahead
  // The set is decoded from the next phase and the next CTRL.SLICER_MODE and
  // registered, to keep a decode gate that drives the sequencer, the timing
  // loop and every pair off the phase flop's paths. The registered set equals
  // the decode of the held values in every cycle.
  always_comb begin
    case (reg_top_slicer_mode_next)
      SLICER_TRAINING: top_training_next = 1'b1;
      SLICER_PAM5: top_training_next = 1'b0;
      default:
      top_training_next = (phs_top_phase_next == PHASE_SILENT) ||
          (phs_top_phase_next == PHASE_TRAINING);
    endcase
  end

  // Hold a copy of the set for each consumer
  // The copies are kept, so that synthesis does not merge them back into one
  // flop of high fanout. Copies 0 to 3 serve the pairs, then the sequencer and
  // the timing loop. Reset gives the PAM5 set of IDLE.
  for (genvar copy = 0; copy < TRAINING_COPIES; copy++) begin : g_training
    (* keep *)
    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        top_training_copy[copy] <= 1'b0;
      end else begin
        top_training_copy[copy] <= top_training_next;
      end
    end
  end

  assign top_pair_training            = top_training_copy[NUM_PAIRS-1:0];
  assign top_seq_training             = top_training_copy[SEQ_TRAINING_COPY];
  assign top_tr_training              = top_training_copy[TR_TRAINING_COPY];

  // Read the held slicer mode only in the checker
  assign reg_slicer_mode_unused       = ^reg_top_port_config.slicer_mode;

  // Collect the port-level events
  assign top_reg_events.slip_forward  = tr_reg_slip_forward;
  assign top_reg_events.slip_backward = tr_reg_slip_backward;
  assign top_reg_events.timing_limit  = tr_reg_limit;
  assign top_reg_events.freq_clamp    = tr_reg_freq_clamp;
  assign top_reg_events.rail_step     = agc_reg_rail_step;
  assign top_reg_events.maxwait       = seq_reg_maxwait;
  assign top_reg_events.retrain       = seq_reg_retrain;
  assign top_reg_events.overload      = seq_reg_overload;

  // Decode the APB registers
  bgt_apb_regs u_apb_regs (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .rst_ready_n             (rst_ready_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (pprot),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .phs_reg_phase           (phs_seq_phase),
      .phs_reg_role            (phs_seq_role),
      .phs_reg_illegal         (phs_reg_illegal),
      .seq_reg_loc_rcvr_status (seq_ctl_loc_rcvr_status),
      .seq_reg_status          (seq_reg_status),
      .seq_reg_average         (seq_reg_average),
      .tr_reg_phase_cmd        (tr_top_phase),
      .tr_reg_phase            (tr_reg_phase),
      .tr_reg_freq             (tr_reg_freq),
      .agc_reg_gain            (agc_top_gain),
      .top_reg_events          (top_reg_events),
      .pair_reg_events         (pair_reg_events),
      .pair_reg_coef_rdata     (pair_reg_coef_rdata),
      .reg_top_port_config     (reg_top_port_config),
      .reg_top_slicer_mode_next(reg_top_slicer_mode_next),
      .reg_pair_config         (reg_pair_config),
      .reg_pair_coef_req       (reg_pair_coef_req),
      .reg_pair_coef_init      (reg_pair_coef_init),
      .reg_seq_config          (reg_seq_config),
      .reg_seq_sched           (reg_seq_sched),
      .reg_tr_config           (reg_tr_config),
      .reg_agc_config          (reg_agc_config),
      .reg_seq_retrain         (reg_seq_retrain),
      .reg_tr_phase_load       (reg_tr_phase_load),
      .reg_agc_gain_load       (reg_agc_gain_load)
  );

  // Run the start-up schedule
  bgt_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .phs_seq_phase          (phs_seq_phase),
      .phs_seq_role           (phs_seq_role),
      .top_seq_training       (top_seq_training),
      .pair_seq_error         (pair_seq_error),
      .pair_seq_residual      (pair_seq_residual),
      .pair_seq_decision      (pair_seq_decision),
      .pair_seq_regressor     (pair_seq_regressor),
      .adc_seq_sample         (adc_dsp_sample),
      .tr_seq_freq            (tr_reg_freq),
      .reg_seq_config         (reg_seq_config),
      .reg_seq_freq_limit     (reg_tr_config.freq_limit),
      .reg_seq_sched          (reg_seq_sched),
      .reg_seq_retrain        (reg_seq_retrain),
      .seq_pair_adapt_ctrl    (seq_pair_adapt_ctrl),
      .seq_pair_reinit        (seq_pair_reinit),
      .seq_pair_own_reinit    (seq_pair_own_reinit),
      .seq_pair_alt_start     (seq_pair_alt_start),
      .seq_tr_mode            (seq_tr_mode),
      .seq_tr_reinit          (seq_tr_reinit),
      .seq_tr_windup_clear    (seq_tr_windup_clear),
      .seq_agc_mode           (seq_agc_mode),
      .seq_agc_reinit         (seq_agc_reinit),
      .seq_ctl_loc_rcvr_status(seq_ctl_loc_rcvr_status),
      .seq_reg_average        (seq_reg_average),
      .seq_reg_status         (seq_reg_status),
      .seq_reg_maxwait        (seq_reg_maxwait),
      .seq_reg_retrain        (seq_reg_retrain),
      .seq_reg_overload       (seq_reg_overload)
  );

  assign dsp_ctl_loc_rcvr_status = seq_ctl_loc_rcvr_status;

  // Recover the sampling phase
  bgt_timing u_timing (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .pair_tr_residual      (pair_seq_residual),
      .pair_tr_decision      (pair_seq_decision),
      .pair_tr_first_tap     (pair_tr_first_tap),
      .pair_tr_precursor_tap (pair_tr_precursor_tap),
      .pair_tr_postcursor_tap(pair_tr_postcursor_tap),
      .top_tr_training       (top_tr_training),
      .seq_tr_mode           (seq_tr_mode),
      .seq_tr_reinit         (seq_tr_reinit),
      .seq_tr_windup_clear   (seq_tr_windup_clear),
      .reg_tr_config         (reg_tr_config),
      .reg_tr_phase_init     (reg_top_port_config.afe_phase),
      .reg_tr_phase_load     (reg_tr_phase_load),
      .tr_top_phase          (tr_top_phase),
      .tr_reg_phase          (tr_reg_phase),
      .tr_reg_freq           (tr_reg_freq),
      .tr_reg_slip_forward   (tr_reg_slip_forward),
      .tr_reg_slip_backward  (tr_reg_slip_backward),
      .tr_reg_limit          (tr_reg_limit),
      .tr_reg_freq_clamp     (tr_reg_freq_clamp)
  );

  // Set the AFE gain code
  bgt_agc u_agc (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .adc_agc_sample    (adc_dsp_sample),
      .seq_agc_mode      (seq_agc_mode),
      .seq_agc_reinit    (seq_agc_reinit),
      .reg_agc_config    (reg_agc_config),
      .reg_agc_gain_init (reg_top_port_config.afe_gain),
      .reg_agc_gain_load (reg_agc_gain_load),
      .agc_top_gain      (agc_top_gain),
      .agc_pair_gain_step(agc_pair_gain_step),
      .agc_reg_rail_step (agc_reg_rail_step)
  );

  // Drop the gain compensation of a frozen gain trim
  assign top_pair_gain_step.valid = agc_pair_gain_step.valid && !reg_seq_config.freeze[ADAPT_GAIN];
  assign top_pair_gain_step.down  = agc_pair_gain_step.down;

  // Route the histories in NEXT filter order
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_hist_route
    for (genvar filter = 0; filter < NEXT_FILTERS; filter++) begin : g_filter
      assign txh_nx_hist[pair][filter] = txh_cancel_hist[(pair+1+filter)%NUM_PAIRS];
    end
  end

  // Build the four receive pairs
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    // Select the coefficient requests for this pair
    // The pair index is decoded here, so that the four pairs are one module
    // and synthesis maps it once.
    assign reg_pair_coef_select[pair] = (reg_pair_coef_req.pair == PAIR_IDX_W'(pair));

    bgt_pair u_pair (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .adc_ffe_sample        (adc_dsp_sample[pair]),
        .pcs_txh_code          (pcs_dsp_tx_code[pair]),
        .reg_txh_shaper_main   (reg_top_port_config.shaper_main),
        .reg_txh_shaper_post   (reg_top_port_config.shaper_post),
        .reg_pair_config       (reg_pair_config[pair]),
        .top_dfe_training      (top_pair_training[pair]),
        .reg_pair_coef_req     (reg_pair_coef_req),
        .reg_pair_coef_select  (reg_pair_coef_select[pair]),
        .reg_pair_coef_init    (reg_pair_coef_init),
        .seq_pair_adapt_ctrl   (seq_pair_adapt_ctrl[pair]),
        .seq_pair_reinit       (seq_pair_reinit),
        .seq_pair_own_reinit   (seq_pair_own_reinit[pair]),
        .seq_pair_alt_start    (seq_pair_alt_start[pair]),
        .agc_pair_gain_step    (top_pair_gain_step),
        .txh_nx_hist           (txh_nx_hist[pair]),
        .txh_cancel_hist       (txh_cancel_hist[pair]),
        .txh_dac_word          (dsp_dac_word[pair]),
        .dsk_pcs_soft          (dsp_dec_soft[pair]),
        .dsk_pcs_decision      (dsp_dec_symbol[pair]),
        .pair_seq_error        (pair_seq_error[pair]),
        .pair_seq_residual     (pair_seq_residual[pair]),
        .pair_seq_decision     (pair_seq_decision[pair]),
        .pair_seq_regressor    (pair_seq_regressor[pair]),
        .pair_tr_first_tap     (pair_tr_first_tap[pair]),
        .pair_tr_precursor_tap (pair_tr_precursor_tap[pair]),
        .pair_tr_postcursor_tap(pair_tr_postcursor_tap[pair]),
        .pair_reg_events       (pair_reg_events[pair]),
        .pair_reg_coef_rdata   (pair_reg_coef_rdata[pair])
    );
  end

  // Raise the RX valid in cycle 10
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      top_valid_count_s1 <= '0;
    end else if (!dsp_dec_valid) begin
      top_valid_count_s1 <= top_valid_count_s1 + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dsp_dec_valid <= 1'b0;
    end else if (top_valid_count_s1 == VALID_COUNT_W'(RX_LATENCY - 1)) begin
      dsp_dec_valid <= 1'b1;
    end
  end

  // Drive the AFE commands from flops without reset
  // They change only on clock edges, also when reset asserts. The phase
  // command and the gain code are reset to the AFE register's reset values.
  always_ff @(posedge clk) begin
    dsp_afe_phase <= tr_top_phase;
    dsp_afe_gain  <= agc_top_gain;
  end

endmodule
