// Bourget-DSP shared definitions

package bgt_pkg;

  // Port geometry
  localparam int NUM_PAIRS = 4;
  localparam int LANES = 2;
  localparam int PAIR_IDX_W = 2;

  // Port formats
  localparam int ADC_W = 10;
  localparam int CODE_W = 3;
  localparam int DAC_W = 10;
  localparam int SOFT_W = 12;
  localparam int SOFT_FRAC = 8;
  localparam int ERR_W = 12;
  localparam int AFE_PHASE_W = 7;
  localparam int AFE_GAIN_W = 6;

  // Filter sizes
  localparam int EC_TAPS = 128;
  localparam int NEXT_TAPS = 48;
  localparam int NEXT_FILTERS = 3;
  localparam int FFE_TAPS = 16;
  localparam int FFE_CURSOR = 4;
  localparam int DFE_TAPS = 12;

  // Window alignment, in symbols
  localparam int AFE_ECHO_LATENCY = 8;
  localparam int CANCEL_WINDOW_START = AFE_ECHO_LATENCY - FFE_CURSOR;
  localparam int TX_HIST_DEPTH = 160;

  // Cycles, after the port cycle n of a symbol pair, in which each value is read
  localparam int SHAPER_READ_CYCLE = 1;
  localparam int FFE_TAP_READ_CYCLE = 3;
  localparam int CANCEL_TAP_READ_CYCLE = 4;
  localparam int GAIN_READ_CYCLE = 5;
  localparam int CANCEL_SHIFT_READ_CYCLE = 6;
  localparam int DFE_EARLY_READ_CYCLE = 7;
  localparam int DFE_LOOP_READ_CYCLE = 8;

  // Cycle of the unit outputs f, E and N, and of the LMS updates
  localparam int UNIT_OUT_CYCLE = 7;
  localparam int LMS_UPDATE_CYCLE = 9;

  // Pipeline latencies, in cycles
  localparam int DAC_LATENCY = 2;
  localparam int RX_LATENCY = 10;
  localparam int DESKEW_MAX = 8;
  localparam int DESKEW_W = 4;

  // Shaper taps
  localparam int SHAPER_MAIN_W = 7;
  localparam int SHAPER_POST_W = 7;

  // Echo and NEXT coefficients
  localparam int CANCEL_COEF_W = 24;
  localparam int CANCEL_USED_W = 14;
  localparam int CANCEL_DROP = CANCEL_COEF_W - CANCEL_USED_W;
  localparam int CANCEL_SHIFT_W = 3;
  localparam int EC_SUM_W = 22;
  localparam int NEXT_SUM_W = 23;
  localparam int EC_EST_W = EC_SUM_W + 3;
  localparam int NEXT_EST_W = NEXT_SUM_W + 3;

  // FFE and gain trim
  localparam int FFE_COEF_W = 20;
  localparam int FFE_USED_W = 14;
  localparam int FFE_USED_FRAC = 12;
  localparam int FFE_DROP = FFE_COEF_W - FFE_USED_W;
  localparam int FFE_PROD_W = ADC_W + FFE_USED_W;
  localparam int FFE_ACC_W = 28;
  localparam int GAIN_COEF_W = 20;
  localparam int GAIN_USED_W = 16;
  localparam int GAIN_USED_FRAC = 12;
  localparam int GAIN_DROP = GAIN_COEF_W - GAIN_USED_W;
  localparam int GAIN_PROD_W = FFE_ACC_W + GAIN_USED_W;
  localparam int GAIN_ROUND_SHIFT = FFE_USED_FRAC + GAIN_USED_FRAC;
  localparam int FFE_OUT_W = 16;

  // DFE coefficients
  localparam int DFE_COEF_W = 20;
  localparam int DFE_USED_W = 14;
  localparam int DFE_DROP = DFE_COEF_W - DFE_USED_W;

  // Canceller sum, 11 fraction bits in level units
  localparam int SUM_FRAC = 11;
  localparam int SUM_EXTRA_FRAC = SUM_FRAC - SOFT_FRAC;
  localparam int SUM_W = 28;

  // Coefficient word and ranges
  localparam int COEF_DATA_W = 24;
  localparam int COEF_TAP_W = 7;
  localparam int COEF_FILTER_W = 2;

  localparam logic signed [CANCEL_COEF_W-1:0] CANCEL_COEF_MAX =
      CANCEL_COEF_W'((1 << (CANCEL_COEF_W - 1)) - (1 << (CANCEL_DROP - 1)) - 1);
  localparam logic signed [FFE_COEF_W-1:0] FFE_COEF_MAX =
      FFE_COEF_W'((1 << (FFE_COEF_W - 1)) - (1 << (FFE_DROP - 1)) - 1);
  localparam logic signed [DFE_COEF_W-1:0] DFE_COEF_MAX =
      DFE_COEF_W'((1 << (DFE_COEF_W - 1)) - (1 << (DFE_DROP - 1)) - 1);
  localparam logic [GAIN_COEF_W-1:0] GAIN_COEF_MAX =
      GAIN_COEF_W'((1 << GAIN_COEF_W) - (1 << (GAIN_DROP - 1)) - 1);

  // Reset values of the FFE main tap (1.0) and the gain trim (3.0)
  localparam logic signed [FFE_COEF_W-1:0] FFE_MAIN_RESET = FFE_COEF_W'(1 << (FFE_USED_FRAC + FFE_DROP));
  localparam logic [GAIN_COEF_W-1:0] GAIN_RESET = GAIN_COEF_W'(3 << (GAIN_USED_FRAC + GAIN_DROP));

  // Adaptation control
  localparam int STEP_W = 5;
  localparam int ADAPT_UNITS = 5;

  typedef enum logic [2:0] {
    ADAPT_ECHO = 3'd0,
    ADAPT_NEXT = 3'd1,
    ADAPT_FFE  = 3'd2,
    ADAPT_DFE  = 3'd3,
    ADAPT_GAIN = 3'd4
  } adapt_unit_e;

  typedef logic [STEP_W-1:0] step_t;

  typedef struct packed {
    logic [ADAPT_UNITS-1:0]  enable;
    logic                    residual;
    step_t [ADAPT_UNITS-1:0] step;
  } adapt_ctrl_t;

  // Coefficient initial values, loaded on a reinitialization. A pair that
  // takes its second start also loads taps P-1 and P+1.
  typedef struct packed {
    logic signed [FFE_COEF_W-1:0] ffe_main;
    logic [GAIN_COEF_W-1:0]       gain;
    logic signed [FFE_COEF_W-1:0] ffe_alt_pre;
    logic signed [FFE_COEF_W-1:0] ffe_alt_post;
  } coef_init_t;

  // Gain-trim compensation of one AFE gain-code step, factors u17.16
  localparam int GAIN_COMP_W = 17;
  localparam int GAIN_COMP_FRAC = 16;
  localparam logic [GAIN_COMP_W-1:0] GAIN_COMP_UP = GAIN_COMP_W'(62757);
  localparam logic [GAIN_COMP_W-1:0] GAIN_COMP_DOWN = GAIN_COMP_W'(68438);

  typedef struct packed {
    logic valid;
    logic down;
  } gain_step_t;

  // Timing loop modes
  typedef enum logic [1:0] {
    TIMING_HOLD    = 2'd0,
    TIMING_ACQUIRE = 2'd1,
    TIMING_TRACK   = 2'd2,
    TIMING_COAST   = 2'd3
  } timing_mode_e;

  // AFE gain loop modes
  typedef enum logic [1:0] {
    AGC_OFF       = 2'd0,
    AGC_ON        = 2'd1,
    AGC_DOWN_ONLY = 2'd2,
    AGC_FROZEN    = 2'd3
  } agc_mode_e;

  // One step of the start-up schedule, laid out as register STEP_CTRL
  localparam int SCHED_STEPS = 16;
  localparam int SCHED_INDEX_W = $clog2(SCHED_STEPS);
  localparam int STEP_DURATION_W = 16;
  localparam int TIMER_TICK_SHIFT = 8;

  typedef logic [SCHED_INDEX_W-1:0] sched_index_t;

  typedef struct packed {
    logic [STEP_DURATION_W-1:0] duration;
    logic                       collapse;
    logic                       gate;
    logic                       last;
    logic                       exit_far_end;
    logic                       status_hold;
    timing_mode_e               timing;
    logic                       residual;
    logic                       reserved_low;
    logic                       agc_down_only;
    logic                       agc;
    logic [ADAPT_UNITS-1:0]     adapt;
  } step_ctrl_t;

  typedef struct packed {
    step_ctrl_t              ctrl;
    step_t [ADAPT_UNITS-1:0] step;
  } sched_step_t;

  // Schedule start of each role and phase, IDLE unused
  typedef sched_index_t [1:0][3:0] sched_start_t;

  // Averages: e squared, a squared and r squared, 8 fraction bits below the squared soft LSB
  localparam int AVERAGE_FRAC = 8;
  localparam int SQUARE_W = 2 * SOFT_W - 1;
  localparam int AVERAGE_W = SQUARE_W + AVERAGE_FRAC;
  localparam int AVERAGE_SHIFT_W = 4;
  localparam logic [AVERAGE_W-1:0] AVERAGE_MAX = '1;

  typedef logic [AVERAGE_W-1:0] average_t;

  // Polarity average: the decision times the samples at the main tap and tap P-1, in ADC LSB
  // times level with 8 fraction bits
  localparam int POLARITY_SUM_W = ADC_W + 1;
  localparam int POLARITY_PRODUCT_W = POLARITY_SUM_W + CODE_W - 1;
  localparam int POLARITY_FRAC = 8;
  localparam int POLARITY_SHIFT = 8;
  localparam int POLARITY_W = POLARITY_PRODUCT_W + POLARITY_FRAC;

  typedef logic signed [POLARITY_W-1:0] polarity_t;

  typedef struct packed {
    average_t  mse;
    average_t  signal;
    average_t  residual;
    polarity_t polarity;
  } pair_average_t;

  // Per-symbol-set thresholds, index 0 PAM5 and 1 training
  typedef struct packed {
    average_t mse_ok;
    average_t mse_fail;
    average_t signal;
  } set_threshold_t;

  // Overload hold-off: a rail sample on the port in cycle c blocks the
  // updates of cycles c + 7 to c + 21
  localparam int OVERLOAD_START = 7;
  localparam int OVERLOAD_CYCLES = 15;

  typedef logic [15:0] hold_time_t;

  // Windup restart run length
  localparam int WINDUP_HOLD = 4096;

  // Sequencer configuration
  typedef struct packed {
    logic                       software;
    adapt_ctrl_t                software_adapt;
    step_ctrl_t                 software_ctrl;
    logic [ADAPT_UNITS-1:0]     freeze;
    logic                       warm_restart;
    sched_start_t               start;
    logic [STEP_DURATION_W-1:0] minwait;
    logic [STEP_DURATION_W-1:0] maxwait;
    hold_time_t                 ok_hold;
    hold_time_t                 fail_hold;
    hold_time_t                 far_end_hold;
    hold_time_t                 overload_fail;
    logic [AVERAGE_SHIFT_W-1:0] mse_shift;
    logic [AVERAGE_SHIFT_W-1:0] signal_shift;
    logic [AVERAGE_SHIFT_W-1:0] residual_shift;
    logic [NUM_PAIRS-1:0]       status_pairs;
    logic [NUM_PAIRS-1:0]       timing_pairs;
    set_threshold_t [1:0]       threshold;
    average_t                   far_end_level;
    average_t                   mse_gate;
    hold_time_t                 collapse_failing_hold;
    hold_time_t                 collapse_slow_hold;
    sched_index_t               collapse_step;
  } seq_config_t;

  // Timing loop configuration
  localparam int TIMING_FRAC = 16;
  localparam int TIMING_PHASE_W = AFE_PHASE_W + TIMING_FRAC;
  localparam int TIMING_FREQ_FRAC = 8;
  localparam int TIMING_FREQ_W = 32;
  localparam int TIMING_GAIN_W = 5;
  localparam int TIMING_SCALE_W = 5;
  localparam int TIMING_SCALE_SHIFT = 7;
  localparam int TIMING_TARGET_W = 16;
  localparam int TIMING_LIMIT_W = 23;
  localparam int DETECTOR_TAP_W = 16;
  localparam int DETECTOR_TAP_SUM_W = 21;
  localparam int DETECTOR_SUM_W = 22;
  localparam int DETECTOR_SCALED_W = DETECTOR_SUM_W + TIMING_SCALE_W;
  localparam int DETECTOR_W = 20;

  typedef struct packed {
    logic [TIMING_GAIN_W-1:0]               kp_acquire;
    logic [TIMING_GAIN_W-1:0]               ki_acquire;
    logic [TIMING_GAIN_W-1:0]               kp_track;
    logic [TIMING_GAIN_W-1:0]               ki_track;
    logic [1:0][TIMING_SCALE_W-1:0]         scale;
    logic signed [1:0][TIMING_TARGET_W-1:0] target;
    logic [TIMING_LIMIT_W-1:0]              freq_limit;
    logic [NUM_PAIRS-1:0]                   pairs;
  } timing_config_t;

  // AFE gain loop configuration
  localparam int AGC_WINDOW_W = 4;
  localparam int AGC_WINDOW_MIN = 4;
  localparam int AGC_LEVEL_W = ADC_W;
  localparam int AGC_RAIL_W = 8;
  localparam int AGC_COMP_DELAY = 9;

  typedef struct packed {
    logic [AGC_WINDOW_W-1:0] window;
    logic [AGC_RAIL_W-1:0]   rail_limit;
    logic [AGC_LEVEL_W-1:0]  low;
    logic [AGC_LEVEL_W-1:0]  high;
    logic                    gain_override;
  } agc_config_t;

  // Port-level events, one pulse per cycle each
  typedef struct packed {
    logic                 slip_forward;
    logic                 slip_backward;
    logic                 timing_limit;
    logic                 freq_clamp;
    logic                 rail_step;
    logic                 maxwait;
    logic                 retrain;
    logic [NUM_PAIRS-1:0] overload;
  } port_events_t;

  // Sequencer state seen by software
  typedef struct packed {
    sched_index_t         step;
    logic                 far_end;
    logic [NUM_PAIRS-1:0] holdoff;
    logic [NUM_PAIRS-1:0] alt_start;
  } seq_status_t;

  // Largest PAM5 code
  localparam int CODE_MAX = 2;

  // Statistics
  localparam int COUNTER_W = 16;

  // Control and APB ports
  localparam int PHASE_CODE_W = 3;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;

  // Scalar types
  typedef logic signed [ADC_W-1:0] adc_sample_t;
  typedef logic signed [CODE_W-1:0] pam_code_t;
  typedef logic signed [DAC_W-1:0] dac_word_t;
  typedef logic signed [SOFT_W-1:0] soft_symbol_t;
  typedef logic signed [ERR_W-1:0] slicer_error_t;
  typedef logic signed [FFE_OUT_W-1:0] ffe_out_t;
  typedef logic signed [EC_EST_W-1:0] ec_estimate_t;
  typedef logic signed [NEXT_EST_W-1:0] next_estimate_t;
  typedef logic signed [DFE_USED_W-1:0] dfe_tap_t;
  typedef logic signed [FFE_USED_W-1:0] ffe_tap_t;
  typedef logic [AFE_PHASE_W-1:0] afe_phase_t;
  typedef logic [AFE_GAIN_W-1:0] afe_gain_t;
  typedef logic [DESKEW_W-1:0] deskew_t;
  typedef logic signed [CANCEL_SHIFT_W-1:0] cancel_shift_t;
  typedef logic [COUNTER_W-1:0] counter_t;

  // Training phase codes from PHY control
  typedef enum logic [1:0] {
    PHASE_IDLE     = 2'd0,
    PHASE_SILENT   = 2'd1,
    PHASE_TRAINING = 2'd2,
    PHASE_DATA     = 2'd3
  } phase_e;

  typedef enum logic {
    ROLE_FOLLOWER = 1'b0,
    ROLE_LEADER   = 1'b1
  } role_e;

  // Slicer symbol set selection
  typedef enum logic [1:0] {
    SLICER_BY_PHASE = 2'd0,
    SLICER_TRAINING = 2'd1,
    SLICER_PAM5     = 2'd2,
    SLICER_RESERVED = 2'd3
  } slicer_mode_e;

  // Coefficient access
  typedef enum logic [2:0] {
    COEF_UNIT_ECHO = 3'd0,
    COEF_UNIT_NEXT = 3'd1,
    COEF_UNIT_FFE  = 3'd2,
    COEF_UNIT_DFE  = 3'd3,
    COEF_UNIT_GAIN = 3'd4
  } coef_unit_e;

  typedef enum logic [1:0] {
    COEF_CMD_NONE = 2'd0,
    COEF_CMD_READ = 2'd1,
    COEF_CMD_LOAD = 2'd2,
    COEF_CMD_RSVD = 2'd3
  } coef_cmd_e;

  // Read-data slots of one pair
  typedef enum logic [1:0] {
    COEF_SLOT_ECHO = 2'd0,
    COEF_SLOT_NEXT = 2'd1,
    COEF_SLOT_FFE  = 2'd2,
    COEF_SLOT_DFE  = 2'd3
  } coef_slot_e;

  localparam int COEF_SLOTS = 4;

  typedef struct packed {
    logic                          read;
    logic                          load;
    coef_unit_e                    unit;
    logic [PAIR_IDX_W-1:0]         pair;
    logic [COEF_FILTER_W-1:0]      filter;
    logic [COEF_TAP_W-1:0]         tap;
    logic signed [COEF_DATA_W-1:0] data;
  } coef_req_t;

  // Per-pair datapath configuration
  typedef struct packed {
    cancel_shift_t echo_shift;
    cancel_shift_t next_shift;
    deskew_t       deskew;
  } pair_config_t;

  // Port-level configuration
  typedef struct packed {
    logic [SHAPER_MAIN_W-1:0]        shaper_main;
    logic signed [SHAPER_POST_W-1:0] shaper_post;
    slicer_mode_e                    slicer_mode;
    afe_phase_t                      afe_phase;
    afe_gain_t                       afe_gain;
  } port_config_t;

  // Per-pair event flags, one bit per lane
  typedef struct packed {
    logic [LANES-1:0] illegal_tx;
    logic [LANES-1:0] ffe_sat;
    logic [LANES-1:0] sum_sat;
    logic [LANES-1:0] clamp;
  } pair_events_t;

  // PAM5 level of a code, in soft LSBs
  localparam int SOFT_LEVEL = 1 << SOFT_FRAC;

endpackage
