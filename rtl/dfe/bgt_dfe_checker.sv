// DFE and slicer checker

module bgt_dfe_checker
  import bgt_pkg::*;
#(
    parameter int TAPS = DFE_TAPS
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input ffe_out_t       [      LANES-1:0]                 ffe_dfe_out,
    input ec_estimate_t   [      LANES-1:0]                 ec_dfe_estimate,
    input next_estimate_t [      LANES-1:0]                 nx_dfe_estimate,
    input logic                                             reg_dfe_training,
    // The pair wrapper matches the unit and pair, and the register block refuses a DFE
    // filter other than 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input coef_req_t                                        reg_dfe_coef_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [COEF_DATA_W-1:0]                 dfe_reg_coef_rdata,
    input soft_symbol_t   [      LANES-1:0]                 dfe_dsk_soft,
    input pam_code_t      [      LANES-1:0]                 dfe_dsk_decision,
    input slicer_error_t  [      LANES-1:0]                 dfe_lms_error,
    input soft_symbol_t   [      LANES-1:0]                 dfe_lms_residual,
    input dfe_tap_t                                         dfe_tr_first_tap,
    input logic           [      LANES-1:0]                 dfe_reg_sat,
    input logic                                             reg_dfe_adapt_enable,
    input step_t                                            reg_dfe_adapt_step,
    input logic           [      LANES-1:0]                 dfe_reg_clamp,
    input logic                                             seq_dfe_reinit,
    input logic           [       TAPS-1:0][DFE_COEF_W-1:0] bank_lms_coef_stored,
    input logic           [       TAPS-1:0][DFE_USED_W-1:0] bank_dfe_coef_used,
    input logic           [      LANES-1:0][     SUM_W-1:0] early_sum_s1
);

  localparam longint LEVEL_MAX = 2;
  localparam longint PAM5_STEP = 1;
  localparam longint TRAINING_STEP = 2;

  // Cycles from each read to the output register
  localparam int OUTPUT_CYCLE = DFE_LOOP_READ_CYCLE + 1;
  localparam int EARLY_AGE = OUTPUT_CYCLE - DFE_EARLY_READ_CYCLE;
  localparam int LOOP_AGE = OUTPUT_CYCLE - DFE_LOOP_READ_CYCLE;

  // Node bounds
  localparam longint SOFT_MAX = (64'sd1 << (SOFT_W - 1)) - 1;
  localparam longint SOFT_MIN = -SOFT_MAX - 1;
  localparam longint ERROR_MAX = SOFT_MAX - LEVEL_MAX * SOFT_LEVEL;
  localparam longint ERROR_MIN = SOFT_MIN + LEVEL_MAX * SOFT_LEVEL;
  localparam longint USED_MAX = (64'sd1 << (DFE_USED_W - 1)) - 1;
  localparam longint STORED_MAX = longint'(DFE_COEF_MAX);

  // The bank holds every tap plus half a used LSB
  localparam longint COEF_OFFSET = 64'sd1 << (DFE_DROP - 1);
  localparam longint SUM_BOUND = 64'sd1 << (SUM_W - 2);

  // Error scale B and direction of the tap updates
  localparam int LMS_SCALE = 10;
  localparam longint LMS_SIGN = 1;

  // Recorded inputs, taps and decisions, oldest entry at the highest index
  ffe_out_t [EARLY_AGE:1][LANES-1:0] ffe_seen;
  ec_estimate_t [EARLY_AGE:1][LANES-1:0] echo_seen;
  next_estimate_t [EARLY_AGE:1][LANES-1:0] next_seen;
  logic [EARLY_AGE:1][TAPS-1:0][DFE_USED_W-1:0] tap_early_seen;
  logic [LOOP_AGE:1][TAPS-1:0][DFE_USED_W-1:0] tap_loop_seen;
  logic [LOOP_AGE:1] training_seen;
  pam_code_t [TAPS-1:0] decision_seen;
  logic [LANES-1:0][SUM_W-1:0] early_sum_s2;

  // Expected values of the output cycle
  longint cancel_value[LANES];
  longint early_value[LANES];
  longint sum_value[LANES];
  longint expected_soft[LANES];
  longint expected_residual[LANES];
  logic expected_sat[LANES];

  // Port and tap values as integers
  longint soft_out[LANES];
  longint decision_out[LANES];
  longint error_out[LANES];
  longint residual_out[LANES];
  longint early_register[LANES];
  longint stored_value[TAPS];
  longint used_value[TAPS];
  longint read_data;

  // Values of the previous cycle
  longint stored_value_s1[TAPS];
  longint load_data_s1;

  // Tap model, updated serially symbol by symbol
  longint model_stored[TAPS];
  longint model_next[TAPS];
  logic update_clamp[LANES];
  logic [LANES-1:0] expected_clamp_s1;

  // Widen a signed word of any packed width
  function automatic longint wide(logic [63:0] value, int width);
    return longint'(value << (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint rnd(longint value, int shift);
    return (value + (64'sd1 << (shift - 1))) >>> shift;
  endfunction

  function automatic longint rnde(longint value, int shift);
    return (value + (64'sd1 << (shift - 1)) - 1 + ((value >>> shift) & 1)) >>> shift;
  endfunction

  function automatic longint sat(longint value, int width);
    longint high;
    high = (64'sd1 << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // Slice to the nearest level of the set. A soft symbol halfway between two levels goes to
  // the upper one.
  function automatic longint slice(longint value, logic training);
    longint step;
    longint level;
    step  = training ? TRAINING_STEP : PAM5_STEP;
    level = -LEVEL_MAX;
    for (longint upper = level + step; upper <= LEVEL_MAX; upper += step) begin
      if (2 * value >= (2 * upper - step) * SOFT_LEVEL) level = upper;
    end
    return level;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Widen the ports and taps
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      soft_out[l] = wide(64'(dfe_dsk_soft[l]), SOFT_W);
      decision_out[l] = wide(64'(dfe_dsk_decision[l]), CODE_W);
      error_out[l] = wide(64'(dfe_lms_error[l]), ERR_W);
      residual_out[l] = wide(64'(dfe_lms_residual[l]), SOFT_W);
      early_register[l] = wide(64'(early_sum_s2[l]), SUM_W);
    end
    for (int k = 0; k < TAPS; k++) begin
      stored_value[k] = wide(64'(bank_lms_coef_stored[k]), DFE_COEF_W) - COEF_OFFSET;
      used_value[k]   = wide(64'(bank_dfe_coef_used[k]), DFE_USED_W);
    end
    read_data = wide(64'(dfe_reg_coef_rdata), COEF_DATA_W);
  end

  // Hold the taps and the load word for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) begin
        stored_value_s1[k] <= 0;
      end
      load_data_s1 <= 0;
    end else begin
      stored_value_s1 <= stored_value;
      load_data_s1 <= wide(64'(reg_dfe_coef_req.data), COEF_DATA_W);
    end
  end

  // Record the port streams and the used taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_seen <= '0;
      echo_seen <= '0;
      next_seen <= '0;
      tap_early_seen <= '0;
      tap_loop_seen <= '0;
      training_seen <= '0;
      decision_seen <= '0;
      early_sum_s2 <= '0;
    end else begin
      ffe_seen[1] <= ffe_dfe_out;
      echo_seen[1] <= ec_dfe_estimate;
      next_seen[1] <= nx_dfe_estimate;
      tap_early_seen[1] <= bank_dfe_coef_used;
      for (int age = 2; age <= EARLY_AGE; age++) begin
        ffe_seen[age] <= ffe_seen[age-1];
        echo_seen[age] <= echo_seen[age-1];
        next_seen[age] <= next_seen[age-1];
        tap_early_seen[age] <= tap_early_seen[age-1];
      end

      tap_loop_seen[1] <= bank_dfe_coef_used;
      training_seen[1] <= reg_dfe_training;
      for (int age = 2; age <= LOOP_AGE; age++) begin
        tap_loop_seen[age] <= tap_loop_seen[age-1];
        training_seen[age] <= training_seen[age-1];
      end

      for (int l = 0; l < LANES; l++) begin
        decision_seen[LANES-1-l] <= dfe_dsk_decision[l];
      end
      for (int i = LANES; i < TAPS; i++) begin
        decision_seen[i] <= decision_seen[i-LANES];
      end

      early_sum_s2 <= early_sum_s1;
    end
  end

  // Compute y and r of the output pair 2n, 2n+1. Entry i of decision_seen holds a[2n-1-i], and
  // the odd symbol takes a[2n] from the expected even symbol. A tap whose decision belongs to
  // pair n - 1 or n is read in the loop cycle.
  always_comb begin
    int index;
    longint tap;
    longint decision;
    longint rounded;
    longint decided;

    decided = 0;
    for (int l = 0; l < LANES; l++) begin
      cancel_value[l] = wide(64'(ffe_seen[EARLY_AGE][l]), FFE_OUT_W) * (64'sd1 << SUM_EXTRA_FRAC) -
          wide(64'(echo_seen[EARLY_AGE][l]), EC_EST_W) -
          wide(64'(next_seen[EARLY_AGE][l]), NEXT_EST_W);
      early_value[l] = cancel_value[l];
      sum_value[l] = cancel_value[l];

      for (int k = 1; k <= TAPS; k++) begin
        index = k - l - 1;
        decision = index < 0 ? decided : wide(64'(decision_seen[index]), CODE_W);
        if (index < LANES) begin
          tap = wide(64'(tap_loop_seen[LOOP_AGE][k-1]), DFE_USED_W);
        end else begin
          tap = wide(64'(tap_early_seen[EARLY_AGE][k-1]), DFE_USED_W);
          early_value[l] -= tap * decision;
        end
        sum_value[l] -= tap * decision;
      end

      rounded = rnd(sum_value[l], SUM_EXTRA_FRAC);
      expected_soft[l] = sat(rounded, SOFT_W);
      expected_sat[l] = expected_soft[l] != rounded;
      decided = slice(expected_soft[l], training_seen[LOOP_AGE]);
      expected_residual[l] = sat(rnd(cancel_value[l], SUM_EXTRA_FRAC), SOFT_W);
    end
  end

  // Apply the updates of the output pair 2n, 2n+1, even symbol first, then a reinitialization
  // and the load. Symbol m moves D[k] by rnde(e[m] * a[m-k] * 2**B, u) and clamps it. Entry i of
  // decision_seen holds a[2n-1-i], and a[2n] is on the decision port.
  always_comb begin
    int offset;
    longint regressor;
    longint product;
    longint delta;
    longint value;

    model_next = model_stored;
    for (int l = 0; l < LANES; l++) begin
      update_clamp[l] = 1'b0;
      if (!reg_dfe_adapt_enable) continue;
      for (int k = 1; k <= TAPS; k++) begin
        offset = l - k;
        regressor = offset >= 0 ? decision_out[offset] :
            wide(64'(decision_seen[-offset-1]), CODE_W);
        product = error_out[l] * regressor * (64'sd1 << LMS_SCALE);
        delta = reg_dfe_adapt_step == '0 ? product : rnde(product, int'(reg_dfe_adapt_step));
        value = model_next[k-1] + LMS_SIGN * delta;
        if (value > STORED_MAX || value < -STORED_MAX) update_clamp[l] = 1'b1;
        model_next[k-1] = clamp(value, -STORED_MAX, STORED_MAX);
      end
    end

    if (seq_dfe_reinit) begin
      model_next = '{default: 0};
    end

    for (int k = 0; k < TAPS; k++) begin
      if (reg_dfe_coef_req.load && reg_dfe_coef_req.tap == COEF_TAP_W'(k)) begin
        model_next[k] =
            clamp(wide(64'(reg_dfe_coef_req.data), COEF_DATA_W), -STORED_MAX, STORED_MAX);
      end
    end
  end

  // Step the tap model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) begin
        model_stored[k] <= 0;
      end
      expected_clamp_s1 <= '0;
    end else begin
      model_stored <= model_next;
      for (int l = 0; l < LANES; l++) begin
        expected_clamp_s1[l] <= update_clamp[l];
      end
    end
  end

  // Check each output lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_soft :
    assert property (@(posedge clk) disable iff (!rst_n) soft_out[l] == expected_soft[l]);

    a_decision :
    assert property (@(posedge clk) disable iff (!rst_n) decision_out[l] == slice(
        soft_out[l], training_seen[LOOP_AGE]
    ));

    a_sat_flag :
    assert property (@(posedge clk) disable iff (!rst_n) dfe_reg_sat[l] == expected_sat[l]);

    a_residual :
    assert property (@(posedge clk) disable iff (!rst_n) residual_out[l] == expected_residual[l]);

    a_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_out[l] == soft_out[l] - SOFT_LEVEL * decision_out[l]);

    a_clamp_flag :
    assert property (@(posedge clk) disable iff (!rst_n) dfe_reg_clamp[l] == expected_clamp_s1[l]);

    c_clamp :
    cover property (@(posedge clk) disable iff (!rst_n) dfe_reg_clamp[l]);

    a_error_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_out[l] >= ERROR_MIN && error_out[l] <= ERROR_MAX);

    a_early_register :
    assert property (@(posedge clk) disable iff (!rst_n) early_register[l] == early_value[l]);

    a_early_bound :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(early_register[l]) < SUM_BOUND);
  end

  // Check the taps and coefficient access
  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    a_stored_range :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(stored_value[k]) <= STORED_MAX);

    a_used_rounding :
    assert property (@(posedge clk) disable iff (!rst_n) used_value[k] == rnd(
        stored_value[k], DFE_DROP
    ) && magnitude(
        used_value[k]
    ) <= USED_MAX);

    a_tap_model :
    assert property (@(posedge clk) disable iff (!rst_n) stored_value[k] == model_stored[k]);

    // A load wins over an update of the same cycle
    a_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_dfe_coef_req.load && reg_dfe_coef_req.tap == COEF_TAP_W'(k) |=>
        stored_value[k] == clamp(
        load_data_s1, -STORED_MAX, STORED_MAX
    ));

    // A disabled unit changes a tap only by a load or a reinitialization
    a_tap_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
        !reg_dfe_adapt_enable && !seq_dfe_reinit &&
        !(reg_dfe_coef_req.load && reg_dfe_coef_req.tap == COEF_TAP_W'(k))
        |=> stored_value[k] == stored_value_s1[k]);

    // After a reinitialization only a load leaves a tap off zero
    a_reinit :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_dfe_reinit && !(reg_dfe_coef_req.load && reg_dfe_coef_req.tap == COEF_TAP_W'(k))
        |=> stored_value[k] == 0);

    c_load_meets_update :
    cover property (@(posedge clk) disable iff (!rst_n)
        reg_dfe_adapt_enable && reg_dfe_coef_req.load && reg_dfe_coef_req.tap == COEF_TAP_W'(k));

    a_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_dfe_coef_req.read && reg_dfe_coef_req.tap == COEF_TAP_W'(k) |=>
        read_data == stored_value_s1[k]);
  end

  a_request_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_dfe_coef_req.read || reg_dfe_coef_req.load |-> reg_dfe_coef_req.tap < COEF_TAP_W'(TAPS));

  a_rdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_dfe_coef_req.read |=> $stable(
      dfe_reg_coef_rdata
  ));

  // Check the reset state
  // Export the first tap as the bank holds it in this cycle
  a_first_tap_export :
  assert property (@(posedge clk) disable iff (!rst_n)
      longint'(dfe_tr_first_tap) == (longint'($signed(
      bank_lms_coef_stored[0]
  )) >>> DFE_DROP));

  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> dfe_dsk_decision == '0 && dfe_dsk_soft == '0 &&
      dfe_lms_error == '0 && dfe_lms_residual == '0 && dfe_reg_sat == '0 && dfe_reg_clamp == '0);

endmodule

bind bgt_dfe_slicer bgt_dfe_checker #(
    .TAPS(TAPS)
) u_dfe_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ffe_dfe_out         (ffe_dfe_out),
    .ec_dfe_estimate     (ec_dfe_estimate),
    .nx_dfe_estimate     (nx_dfe_estimate),
    .reg_dfe_training    (reg_dfe_training),
    .reg_dfe_coef_req    (reg_dfe_coef_req),
    .dfe_reg_coef_rdata  (dfe_reg_coef_rdata),
    .dfe_dsk_soft        (dfe_dsk_soft),
    .dfe_dsk_decision    (dfe_dsk_decision),
    .dfe_lms_error       (dfe_lms_error),
    .dfe_lms_residual    (dfe_lms_residual),
    .dfe_tr_first_tap    (dfe_tr_first_tap),
    .dfe_reg_sat         (dfe_reg_sat),
    .reg_dfe_adapt_enable(reg_dfe_adapt_enable),
    .reg_dfe_adapt_step  (reg_dfe_adapt_step),
    .dfe_reg_clamp       (dfe_reg_clamp),
    .seq_dfe_reinit      (seq_dfe_reinit),
    .bank_lms_coef_stored(bank_lms_coef_stored),
    .bank_dfe_coef_used  (bank_dfe_coef_used),
    .early_sum_s1        (early_sum_s1)
);
