// Configuration registers

module bgt_regs_config
  import bgt_pkg::*;
  import bgt_regs_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  reg_select_e                    apb_cfg_select,
    input  logic                           apb_cfg_write,
    input  reg_word_t                      apb_cfg_wdata,
    output reg_word_t                      cfg_apb_rdata,
    output port_config_t                   reg_top_port_config,
    output slicer_mode_e                   reg_top_slicer_mode_next,
    output pair_config_t   [NUM_PAIRS-1:0] reg_pair_config,
    output coef_init_t                     reg_pair_coef_init,
    output seq_config_t                    reg_seq_config,
    output timing_config_t                 reg_tr_config,
    output agc_config_t                    reg_agc_config,
    output logic                           reg_seq_retrain,
    output logic                           reg_tr_phase_load,
    output logic                           reg_agc_gain_load
);

  localparam int START_ROLES = 2;
  localparam int START_PHASES = 4;
  localparam int THRESHOLD_SETS = 2;

  reg_word_t ctrl_word;
  reg_word_t afe_word;
  reg_word_t shaper_word;
  reg_word_t deskew_word;
  reg_word_t cancel_shift_word;
  reg_word_t ffe_main_init_word;
  reg_word_t gain_init_word;
  reg_word_t adapt_ctrl_word;
  reg_word_t adapt_step_word;
  reg_word_t freeze_word;
  reg_word_t timing_gain_word;
  reg_word_t timing_target_word;
  reg_word_t timing_scale_word;
  reg_word_t timing_limit_word;
  reg_word_t agc_ctrl_word;
  reg_word_t agc_band_word;
  reg_word_t sched_start_word;
  reg_word_t timers_word;
  reg_word_t status_hold_word;
  reg_word_t hold_times_word;
  reg_word_t average_word;
  reg_word_t [THRESHOLD_SETS-1:0] mse_ok_word;
  reg_word_t [THRESHOLD_SETS-1:0] mse_fail_word;
  reg_word_t [THRESHOLD_SETS-1:0] signal_word;
  reg_word_t far_end_level_word;
  reg_word_t mse_gate_word;
  reg_word_t collapse_hold_word;
  reg_word_t collapse_step_word;
  reg_word_t ffe_alt_pre_init_word;
  reg_word_t ffe_alt_post_init_word;

  reg_word_t deskew_clamped;
  reg_word_t ffe_init_clamped;
  reg_word_t gain_init_clamped;
  logic signed [FFE_COEF_W-1:0] ffe_main_written;
  logic [GAIN_COEF_W-1:0] gain_init_written;
  logic afe_written_s1;
  logic [$bits(slicer_mode_e)-1:0] slicer_mode_written;

  // Store a delay above the maximum as the maximum
  always_comb begin
    deskew_clamped = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (apb_cfg_wdata[pair*PAIR_FIELD_W+:DESKEW_W] > deskew_t'(DESKEW_MAX)) begin
        deskew_clamped[pair*PAIR_FIELD_W+:DESKEW_W] = deskew_t'(DESKEW_MAX);
      end else begin
        deskew_clamped[pair*PAIR_FIELD_W+:DESKEW_W] = apb_cfg_wdata[pair*PAIR_FIELD_W+:DESKEW_W];
      end
    end
  end

  // Clamp the initial values to their coefficient ranges, one FFE clamp for the three FFE taps
  assign ffe_main_written  = apb_cfg_wdata[FFE_COEF_W-1:0];
  assign gain_init_written = apb_cfg_wdata[GAIN_COEF_W-1:0];

  always_comb begin
    ffe_init_clamped = '0;
    if (ffe_main_written > FFE_COEF_MAX) begin
      ffe_init_clamped[FFE_COEF_W-1:0] = FFE_COEF_MAX;
    end else if (ffe_main_written < -FFE_COEF_MAX) begin
      ffe_init_clamped[FFE_COEF_W-1:0] = -FFE_COEF_MAX;
    end else begin
      ffe_init_clamped[FFE_COEF_W-1:0] = ffe_main_written;
    end
  end

  always_comb begin
    gain_init_clamped = '0;
    if (gain_init_written > GAIN_COEF_MAX) begin
      gain_init_clamped[GAIN_COEF_W-1:0] = GAIN_COEF_MAX;
    end else begin
      gain_init_clamped[GAIN_COEF_W-1:0] = gain_init_written;
    end
  end

  // Store the register words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_word              <= '0;
      afe_word               <= AFE_RESET;
      shaper_word            <= SHAPER_RESET;
      deskew_word            <= '0;
      cancel_shift_word      <= '0;
      ffe_main_init_word     <= FFE_MAIN_INIT_RESET;
      gain_init_word         <= GAIN_INIT_RESET;
      adapt_ctrl_word        <= '0;
      adapt_step_word        <= '0;
      freeze_word            <= '0;
      timing_gain_word       <= TIMING_GAIN_RESET;
      timing_target_word     <= TIMING_TARGET_RESET;
      timing_scale_word      <= TIMING_SCALE_RESET;
      timing_limit_word      <= TIMING_LIMIT_RESET;
      agc_ctrl_word          <= AGC_CTRL_RESET;
      agc_band_word          <= AGC_BAND_RESET;
      sched_start_word       <= SCHED_START_RESET;
      timers_word            <= TIMERS_RESET;
      status_hold_word       <= STATUS_HOLD_RESET;
      hold_times_word        <= HOLD_TIMES_RESET;
      average_word           <= AVERAGE_RESET;
      mse_ok_word            <= {MSE_OK_TRAINING_RESET, MSE_OK_PAM5_RESET};
      mse_fail_word          <= {MSE_FAIL_TRAINING_RESET, MSE_FAIL_PAM5_RESET};
      signal_word            <= {SIGNAL_TRAINING_RESET, SIGNAL_PAM5_RESET};
      far_end_level_word     <= FAR_END_LEVEL_RESET;
      mse_gate_word          <= MSE_GATE_RESET;
      collapse_hold_word     <= COLLAPSE_HOLD_RESET;
      collapse_step_word     <= COLLAPSE_STEP_RESET;
      ffe_alt_pre_init_word  <= FFE_ALT_PRE_INIT_RESET;
      ffe_alt_post_init_word <= FFE_ALT_POST_INIT_RESET;
    end else if (apb_cfg_write) begin
      case (apb_cfg_select)
        SEL_CTRL: ctrl_word <= apb_cfg_wdata & CTRL_BITS;
        SEL_AFE: afe_word <= apb_cfg_wdata & AFE_BITS;
        SEL_SHAPER: shaper_word <= apb_cfg_wdata & SHAPER_BITS;
        SEL_DESKEW: deskew_word <= deskew_clamped & DESKEW_BITS;
        SEL_CANCEL_SHIFT: cancel_shift_word <= apb_cfg_wdata & CANCEL_SHIFT_BITS;
        SEL_FFE_MAIN_INIT: ffe_main_init_word <= ffe_init_clamped & FFE_MAIN_INIT_BITS;
        SEL_GAIN_INIT: gain_init_word <= gain_init_clamped & GAIN_INIT_BITS;
        SEL_ADAPT_CTRL: adapt_ctrl_word <= apb_cfg_wdata & ADAPT_CTRL_BITS;
        SEL_ADAPT_STEP: adapt_step_word <= apb_cfg_wdata & ADAPT_STEP_BITS;
        SEL_FREEZE: freeze_word <= apb_cfg_wdata & FREEZE_BITS;
        SEL_TIMING_GAIN: timing_gain_word <= apb_cfg_wdata & TIMING_GAIN_BITS;
        SEL_TIMING_TARGET: timing_target_word <= apb_cfg_wdata & TIMING_TARGET_BITS;
        SEL_TIMING_SCALE: timing_scale_word <= apb_cfg_wdata & TIMING_SCALE_BITS;
        SEL_TIMING_LIMIT: timing_limit_word <= apb_cfg_wdata & TIMING_LIMIT_BITS;
        SEL_AGC_CTRL: agc_ctrl_word <= apb_cfg_wdata & AGC_CTRL_BITS;
        SEL_AGC_BAND: agc_band_word <= apb_cfg_wdata & AGC_BAND_BITS;
        SEL_SCHED_START: sched_start_word <= apb_cfg_wdata & SCHED_START_BITS;
        SEL_TIMERS: timers_word <= apb_cfg_wdata & TIMERS_BITS;
        SEL_STATUS_HOLD: status_hold_word <= apb_cfg_wdata & STATUS_HOLD_BITS;
        SEL_HOLD_TIMES: hold_times_word <= apb_cfg_wdata & HOLD_TIMES_BITS;
        SEL_AVERAGE: average_word <= apb_cfg_wdata & AVERAGE_BITS;
        SEL_MSE_OK_PAM5: mse_ok_word[0] <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_MSE_FAIL_PAM5: mse_fail_word[0] <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_SIGNAL_PAM5: signal_word[0] <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_MSE_OK_TRAINING: mse_ok_word[1] <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_MSE_FAIL_TRAINING: mse_fail_word[1] <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_SIGNAL_TRAINING: signal_word[1] <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_FAR_END_LEVEL: far_end_level_word <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_MSE_GATE: mse_gate_word <= apb_cfg_wdata & THRESHOLD_BITS;
        SEL_COLLAPSE_HOLD: collapse_hold_word <= apb_cfg_wdata & COLLAPSE_HOLD_BITS;
        SEL_COLLAPSE_STEP: collapse_step_word <= apb_cfg_wdata & COLLAPSE_STEP_BITS;
        SEL_FFE_ALT_PRE_INIT: ffe_alt_pre_init_word <= ffe_init_clamped & FFE_ALT_INIT_BITS;
        SEL_FFE_ALT_POST_INIT: ffe_alt_post_init_word <= ffe_init_clamped & FFE_ALT_INIT_BITS;
        default: ;
      endcase
    end
  end

  // Pulse the restart and the AFE loads in the cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_seq_retrain <= 1'b0;
      afe_written_s1  <= 1'b0;
    end else begin
      reg_seq_retrain <= apb_cfg_write && (apb_cfg_select == SEL_RETRAIN) &&
          apb_cfg_wdata[RETRAIN_BIT];
      afe_written_s1 <= apb_cfg_write && (apb_cfg_select == SEL_AFE);
    end
  end

  assign reg_tr_phase_load = afe_written_s1;
  assign reg_agc_gain_load = afe_written_s1;

  // Give the slicer mode of the next cycle
  assign slicer_mode_written = apb_cfg_wdata[CTRL_MODE_LSB+:$bits(
      slicer_mode_e
  )] & CTRL_BITS[CTRL_MODE_LSB+:$bits(
      slicer_mode_e
  )];
  assign reg_top_slicer_mode_next = (apb_cfg_write && (apb_cfg_select == SEL_CTRL)) ?
      slicer_mode_e'(slicer_mode_written) : reg_top_port_config.slicer_mode;

  // Port and pair settings
  assign reg_top_port_config.shaper_main = shaper_word[SHAPER_MAIN_LSB+:SHAPER_MAIN_W];
  assign reg_top_port_config.shaper_post = shaper_word[SHAPER_POST_LSB+:SHAPER_POST_W];
  assign reg_top_port_config.slicer_mode = slicer_mode_e'(ctrl_word[CTRL_MODE_LSB+:$bits(
      slicer_mode_e
  )]);
  assign reg_top_port_config.afe_phase = afe_word[AFE_PHASE_LSB+:AFE_PHASE_W];
  assign reg_top_port_config.afe_gain = afe_word[AFE_GAIN_LSB+:AFE_GAIN_W];

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair_config
    assign reg_pair_config[pair].echo_shift =
        cancel_shift_word[pair*SHIFT_FIELD_W+SHIFT_ECHO_LSB+:CANCEL_SHIFT_W];
    assign reg_pair_config[pair].next_shift =
        cancel_shift_word[pair*SHIFT_FIELD_W+SHIFT_NEXT_LSB+:CANCEL_SHIFT_W];
    assign reg_pair_config[pair].deskew = deskew_word[pair*PAIR_FIELD_W+:DESKEW_W];
  end

  assign reg_pair_coef_init.ffe_main = ffe_main_init_word[FFE_COEF_W-1:0];
  assign reg_pair_coef_init.gain = gain_init_word[GAIN_COEF_W-1:0];
  assign reg_pair_coef_init.ffe_alt_pre = ffe_alt_pre_init_word[FFE_COEF_W-1:0];
  assign reg_pair_coef_init.ffe_alt_post = ffe_alt_post_init_word[FFE_COEF_W-1:0];

  // Software adaptation control
  assign reg_seq_config.software = adapt_ctrl_word[ADAPT_SOFTWARE_BIT];
  assign reg_seq_config.software_adapt.enable = adapt_ctrl_word[ADAPT_MASK_LSB+:ADAPT_UNITS];
  assign reg_seq_config.software_adapt.residual = adapt_ctrl_word[ADAPT_RESIDUAL_BIT];
  assign reg_seq_config.software_adapt.step = adapt_step_word[ADAPT_STEP_LSB+:ADAPT_UNITS*STEP_W];
  assign reg_seq_config.software_ctrl = step_ctrl_t'(adapt_ctrl_word & SOFTWARE_CTRL_BITS);

  // Fold FREEZE.GLOBAL into every unit
  assign reg_seq_config.freeze = freeze_word[FREEZE_UNIT_LSB+:ADAPT_UNITS] |
      {ADAPT_UNITS{freeze_word[FREEZE_GLOBAL_BIT]}};

  // Sequencer settings
  assign reg_seq_config.warm_restart = ctrl_word[CTRL_WARM_RESTART_BIT];

  always_comb begin
    reg_seq_config.start = '0;
    for (int role = 0; role < START_ROLES; role++) begin
      for (int phase = 1; phase < START_PHASES; phase++) begin
        reg_seq_config.start[role][phase] =
            sched_start_word[role*START_ROLE_LSB+(phase-1)*START_PHASE_W+:SCHED_INDEX_W];
      end
    end
  end

  assign reg_seq_config.minwait = timers_word[LOW_HALF_LSB+:STEP_DURATION_W];
  assign reg_seq_config.maxwait = timers_word[HIGH_HALF_LSB+:STEP_DURATION_W];
  assign reg_seq_config.ok_hold = status_hold_word[LOW_HALF_LSB+:$bits(hold_time_t)];
  assign reg_seq_config.fail_hold = status_hold_word[HIGH_HALF_LSB+:$bits(hold_time_t)];
  assign reg_seq_config.far_end_hold = hold_times_word[LOW_HALF_LSB+:$bits(hold_time_t)];
  assign reg_seq_config.overload_fail = hold_times_word[HIGH_HALF_LSB+:$bits(hold_time_t)];
  assign reg_seq_config.mse_shift = average_word[AVERAGE_MSE_LSB+:AVERAGE_SHIFT_W];
  assign reg_seq_config.signal_shift = average_word[AVERAGE_SIGNAL_LSB+:AVERAGE_SHIFT_W];
  assign reg_seq_config.residual_shift = average_word[AVERAGE_RESIDUAL_LSB+:AVERAGE_SHIFT_W];
  assign reg_seq_config.status_pairs = average_word[AVERAGE_STATUS_PAIRS_LSB+:NUM_PAIRS];
  assign reg_seq_config.timing_pairs = average_word[AVERAGE_TIMING_PAIRS_LSB+:NUM_PAIRS];
  assign reg_seq_config.far_end_level = far_end_level_word[AVERAGE_W-1:0];
  assign reg_seq_config.mse_gate = mse_gate_word[AVERAGE_W-1:0];
  assign reg_seq_config.collapse_failing_hold = collapse_hold_word[LOW_HALF_LSB+:$bits(
      hold_time_t
  )];
  assign reg_seq_config.collapse_slow_hold = collapse_hold_word[HIGH_HALF_LSB+:$bits(hold_time_t)];
  assign reg_seq_config.collapse_step = collapse_step_word[COLLAPSE_STEP_LSB+:SCHED_INDEX_W];

  for (genvar set = 0; set < THRESHOLD_SETS; set++) begin : g_threshold
    assign reg_seq_config.threshold[set].mse_ok   = mse_ok_word[set][AVERAGE_W-1:0];
    assign reg_seq_config.threshold[set].mse_fail = mse_fail_word[set][AVERAGE_W-1:0];
    assign reg_seq_config.threshold[set].signal   = signal_word[set][AVERAGE_W-1:0];
  end

  // Timing loop settings
  assign reg_tr_config.kp_acquire = timing_gain_word[TIMING_KP_ACQUIRE_LSB+:TIMING_GAIN_W];
  assign reg_tr_config.ki_acquire = timing_gain_word[TIMING_KI_ACQUIRE_LSB+:TIMING_GAIN_W];
  assign reg_tr_config.kp_track = timing_gain_word[TIMING_KP_TRACK_LSB+:TIMING_GAIN_W];
  assign reg_tr_config.ki_track = timing_gain_word[TIMING_KI_TRACK_LSB+:TIMING_GAIN_W];
  assign reg_tr_config.scale[0] = timing_scale_word[0+:TIMING_SCALE_W];
  assign reg_tr_config.scale[1] = timing_scale_word[TIMING_SET_SCALE_LSB+:TIMING_SCALE_W];
  assign reg_tr_config.target[0] = timing_target_word[0+:TIMING_TARGET_W];
  assign reg_tr_config.target[1] = timing_target_word[TIMING_SET_TARGET_LSB+:TIMING_TARGET_W];
  assign reg_tr_config.freq_limit = timing_limit_word[TIMING_FREQ_LIMIT_LSB+:TIMING_LIMIT_W];
  assign reg_tr_config.pairs = average_word[AVERAGE_TIMING_PAIRS_LSB+:NUM_PAIRS];

  // Gain loop settings
  assign reg_agc_config.window = agc_ctrl_word[AGC_WINDOW_LSB+:AGC_WINDOW_W];
  assign reg_agc_config.rail_limit = agc_ctrl_word[AGC_RAIL_LIMIT_LSB+:AGC_RAIL_W];
  assign reg_agc_config.low = agc_band_word[AGC_LOW_LSB+:AGC_LEVEL_W];
  assign reg_agc_config.high = agc_band_word[AGC_HIGH_LSB+:AGC_LEVEL_W];
  assign reg_agc_config.gain_override = afe_word[AFE_GAIN_OVERRIDE_BIT];

  // Read back the selected word
  always_comb begin
    case (apb_cfg_select)
      SEL_CTRL: cfg_apb_rdata = ctrl_word;
      SEL_AFE: cfg_apb_rdata = afe_word;
      SEL_SHAPER: cfg_apb_rdata = shaper_word;
      SEL_DESKEW: cfg_apb_rdata = deskew_word;
      SEL_CANCEL_SHIFT: cfg_apb_rdata = cancel_shift_word;
      SEL_FFE_MAIN_INIT: cfg_apb_rdata = ffe_main_init_word;
      SEL_GAIN_INIT: cfg_apb_rdata = gain_init_word;
      SEL_ADAPT_CTRL: cfg_apb_rdata = adapt_ctrl_word;
      SEL_ADAPT_STEP: cfg_apb_rdata = adapt_step_word;
      SEL_FREEZE: cfg_apb_rdata = freeze_word;
      SEL_TIMING_GAIN: cfg_apb_rdata = timing_gain_word;
      SEL_TIMING_TARGET: cfg_apb_rdata = timing_target_word;
      SEL_TIMING_SCALE: cfg_apb_rdata = timing_scale_word;
      SEL_TIMING_LIMIT: cfg_apb_rdata = timing_limit_word;
      SEL_AGC_CTRL: cfg_apb_rdata = agc_ctrl_word;
      SEL_AGC_BAND: cfg_apb_rdata = agc_band_word;
      SEL_SCHED_START: cfg_apb_rdata = sched_start_word;
      SEL_TIMERS: cfg_apb_rdata = timers_word;
      SEL_STATUS_HOLD: cfg_apb_rdata = status_hold_word;
      SEL_HOLD_TIMES: cfg_apb_rdata = hold_times_word;
      SEL_AVERAGE: cfg_apb_rdata = average_word;
      SEL_MSE_OK_PAM5: cfg_apb_rdata = mse_ok_word[0];
      SEL_MSE_FAIL_PAM5: cfg_apb_rdata = mse_fail_word[0];
      SEL_SIGNAL_PAM5: cfg_apb_rdata = signal_word[0];
      SEL_MSE_OK_TRAINING: cfg_apb_rdata = mse_ok_word[1];
      SEL_MSE_FAIL_TRAINING: cfg_apb_rdata = mse_fail_word[1];
      SEL_SIGNAL_TRAINING: cfg_apb_rdata = signal_word[1];
      SEL_FAR_END_LEVEL: cfg_apb_rdata = far_end_level_word;
      SEL_MSE_GATE: cfg_apb_rdata = mse_gate_word;
      SEL_COLLAPSE_HOLD: cfg_apb_rdata = collapse_hold_word;
      SEL_COLLAPSE_STEP: cfg_apb_rdata = collapse_step_word;
      SEL_FFE_ALT_PRE_INIT: cfg_apb_rdata = ffe_alt_pre_init_word;
      SEL_FFE_ALT_POST_INIT: cfg_apb_rdata = ffe_alt_post_init_word;
      default: cfg_apb_rdata = '0;
    endcase
  end

endmodule
