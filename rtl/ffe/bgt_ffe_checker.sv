// Gain trim and FFE checker

module bgt_ffe_checker
  import bgt_pkg::*;
#(
    parameter int TAPS   = FFE_TAPS,
    parameter int CURSOR = FFE_CURSOR
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input adc_sample_t   [      LANES-1:0]                                  adc_ffe_sample,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pair and filter fields are not used, because the pair wrapper has matched the pair and
    // the FFE has no filters.
    input coef_req_t                                                        reg_ffe_coef_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [      LANES-1:0][       TAPS-1:0][     ADC_W-1:0] adc_tap_sample_s1,
    input logic          [      LANES-1:0][       TAPS-1:0][     ADC_W-1:0] adc_lms_regressor_s1,
    input logic          [       TAPS-1:0][ FFE_COEF_W-1:0]                 bank_ffe_tap_stored,
    input logic          [GAIN_COEF_W-1:0]                                  bank_ffe_gain_stored,
    input logic          [GAIN_USED_W-1:0]                                  bank_ffe_gain_used,
    input logic          [      LANES-1:0][       TAPS-1:0][FFE_PROD_W-1:0] tap_sum_product_s2,
    input logic          [      LANES-1:0][  FFE_ACC_W-1:0]                 sum_gain_acc_s3,
    input logic          [      LANES-1:0][GAIN_PROD_W-1:0]                 gain_out_product_s4,
    input logic          [      LANES-1:0][  FFE_OUT_W-1:0]                 ffe_dfe_out,
    input logic          [      LANES-1:0]                                  ffe_reg_sat,
    input ffe_tap_t                                                         ffe_tr_precursor_tap,
    input ffe_tap_t                                                         ffe_tr_postcursor_tap,
    input adc_sample_t   [        LANES:0]                                  ffe_seq_regressor,
    input logic          [COEF_DATA_W-1:0]                                  ffe_reg_coef_rdata,
    input logic                                                             reg_ffe_adapt_enable,
    input step_t                                                            reg_ffe_adapt_step,
    input logic                                                             reg_gain_adapt_enable,
    input step_t                                                            reg_gain_adapt_step,
    input slicer_error_t [      LANES-1:0]                                  dfe_ffe_error,
    input pam_code_t     [      LANES-1:0]                                  dfe_ffe_decision,
    input logic          [      LANES-1:0]                                  ffe_reg_clamp,
    input logic                                                             seq_ffe_reinit,
    input logic                                                             seq_gain_reinit,
    input coef_init_t                                                       reg_ffe_coef_init,
    input logic                                                             seq_ffe_alt_start,
    input gain_step_t                                                       agc_ffe_gain_step
);

  // Count cycles from the port cycle n of a pair, f[2n] leaving in cycle n + OUT_CYCLE
  localparam int PRODUCT_CYCLE = FFE_TAP_READ_CYCLE + 1;
  localparam int OUT_CYCLE = 7;
  localparam int SUM_DELAY = GAIN_READ_CYCLE - FFE_TAP_READ_CYCLE;
  localparam int OUT_DELAY = OUT_CYCLE - GAIN_READ_CYCLE;

  // Size the sample record for the oldest regressor, which is older than every operand
  localparam int OLDEST_OFFSET = CURSOR - (TAPS - 1) - LANES * LMS_UPDATE_CYCLE;
  localparam int RECORD_DEPTH = LANES - OLDEST_OFFSET;

  // Scale of the gain-trim step, B
  localparam int GAIN_STEP_SCALE = 10;

  // Bound every node
  localparam longint PRODUCT_BOUND = longint'(1) << ((ADC_W - 1) + (FFE_USED_W - 1));
  localparam longint SUM_BOUND = TAPS * PRODUCT_BOUND;
  localparam longint GAIN_BOUND = SUM_BOUND << GAIN_USED_W;
  localparam longint OUT_MAX = (longint'(1) << (FFE_OUT_W - 1)) - 1;
  localparam longint OUT_MIN = -OUT_MAX - 1;
  localparam longint TAP_MAX = longint'(FFE_COEF_MAX);
  localparam longint GAIN_MAX = longint'(GAIN_COEF_MAX);

  // The banks hold every coefficient plus half a used LSB
  localparam longint TAP_OFFSET = longint'(1) << (FFE_DROP - 1);
  localparam longint GAIN_OFFSET = longint'(1) << (GAIN_DROP - 1);

  logic edge_seen;
  int cycle_count;

  adc_sample_t x_record[RECORD_DEPTH];
  adc_sample_t x_held[LANES:RECORD_DEPTH-1];

  logic signed [FFE_COEF_W-1:0] model_tap_stored[TAPS];
  logic [GAIN_COEF_W-1:0] model_gain_stored;
  logic [COEF_DATA_W-1:0] model_read_value;
  logic [COEF_DATA_W-1:0] model_rdata;
  longint request_data;
  int request_tap;
  longint request_tap_clamped;
  longint request_gain_clamped;
  logic [TAPS-1:0] request_tap_load;
  logic request_gain_load;

  longint regressor_expected[LANES][TAPS];
  longint regressor_value[LANES][TAPS];
  longint tap_next[TAPS];
  longint gain_next;
  logic [LANES-1:0] clamp_expected;
  logic [LANES-1:0] clamp_held;
  longint comp_factor;
  longint comp_value;
  longint init_gain_held;
  longint tap_init[TAPS];
  longint tap_init_held[TAPS];

  longint tap_used[TAPS];
  longint gain_used;
  int operand_offset;
  longint operand_expected[LANES][TAPS];
  longint product_expected[LANES][TAPS];
  longint product_held[LANES][TAPS];
  longint sum_expected[LANES];
  longint sum_delay[SUM_DELAY][LANES];
  longint gain_expected[LANES];
  longint gain_held[LANES];
  longint out_expected[LANES];
  logic sat_expected[LANES];
  longint out_delay[OUT_DELAY][LANES];
  logic sat_delay[OUT_DELAY][LANES];

  longint operand_value[LANES][TAPS];
  longint product_value[LANES][TAPS];
  longint sum_value[LANES];
  longint gain_value[LANES];
  longint out_value[LANES];
  longint tap_value[TAPS];
  longint gain_stored_value;

  function automatic longint rnd(longint value, int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint rnde(longint value, int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (longint'(1) << (shift - 1)) - 1 + ((value >>> shift) & 1)) >>> shift;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  // Find the record entry of x[2c + offset] in cycle c
  function automatic int record_entry(int offset);
    return LANES - 1 - offset;
  endfunction

  // Check that the record reaches the newest operand
  if (CURSOR > LANES * FFE_TAP_READ_CYCLE) begin : g_cursor_check
    $error("bgt_ffe_checker: CURSOR %0d reaches samples after the tap read cycle", CURSOR);
  end

  // Skip the first edge after power-up, because a reset that is low from time zero gives no
  // falling edge and the flops take it only at that edge.
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Count the cycles after reset up to the output cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
    end else if (cycle_count < OUT_CYCLE) begin
      cycle_count <= cycle_count + 1;
    end
  end

  // Record the port samples, newest first
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      x_record[j] = adc_ffe_sample[LANES-1-j];
    end
    for (int j = LANES; j < RECORD_DEPTH; j++) begin
      x_record[j] = x_held[j];
    end
  end

  // Shift the record by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = LANES; j < RECORD_DEPTH; j++) begin
        x_held[j] <= '0;
      end
    end else begin
      for (int j = LANES; j < RECORD_DEPTH; j++) begin
        x_held[j] <= x_record[j-LANES];
      end
    end
  end

  // Decode the request
  always_comb begin
    request_data = longint'(reg_ffe_coef_req.data);
    request_tap = int'(reg_ffe_coef_req.tap);
    request_tap_clamped = clamp(request_data, -TAP_MAX, TAP_MAX);
    request_gain_clamped = clamp(request_data, 0, GAIN_MAX);
    request_gain_load = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_GAIN);
    for (int k = 0; k < TAPS; k++) begin
      request_tap_load[k] = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_FFE) &&
          (request_tap == k);
    end
  end

  // Select the addressed coefficient of the model
  always_comb begin
    model_read_value = '0;
    if (reg_ffe_coef_req.unit == COEF_UNIT_GAIN) begin
      model_read_value = COEF_DATA_W'(model_gain_stored);
    end else if (request_tap < TAPS) begin
      model_read_value = COEF_DATA_W'(model_tap_stored[request_tap]);
    end
  end

  // Find x[m + P - k] of symbol m = 2n + l in cycle n + LMS_UPDATE_CYCLE
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < TAPS; k++) begin
        regressor_expected[l][k] =
            longint'(x_record[record_entry(l+CURSOR-k-LANES*LMS_UPDATE_CYCLE)]);
      end
    end
  end

  // Take the initial taps of the start that the reinitialization uses
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      tap_init[k] = 0;
    end
    tap_init[CURSOR] = longint'(reg_ffe_coef_init.ffe_main);
    if (seq_ffe_alt_start) begin
      tap_init[CURSOR-1] = longint'(reg_ffe_coef_init.ffe_alt_pre);
      tap_init[CURSOR+1] = longint'(reg_ffe_coef_init.ffe_alt_post);
    end
  end

  // Update the model symbol by symbol, then apply a gain-step compensation, a reinitialization and
  // a load, each over the one before
  always_comb begin
    longint err;
    longint unclamped;
    unclamped = 0;
    for (int k = 0; k < TAPS; k++) begin
      tap_next[k] = longint'(model_tap_stored[k]);
    end
    gain_next = longint'(model_gain_stored);
    for (int l = 0; l < LANES; l++) begin
      err = longint'(dfe_ffe_error[l]);
      clamp_expected[l] = 1'b0;
      if (reg_ffe_adapt_enable) begin
        for (int k = 0; k < TAPS; k++) begin
          if (k != CURSOR) begin
            unclamped = tap_next[k] -
                rnde(err * regressor_expected[l][k], int'(reg_ffe_adapt_step));
            tap_next[k] = clamp(unclamped, -TAP_MAX, TAP_MAX);
            if (tap_next[k] != unclamped) begin
              clamp_expected[l] = 1'b1;
            end
          end
        end
      end
      if (reg_gain_adapt_enable) begin
        unclamped = gain_next - rnde(
          err * longint'(dfe_ffe_decision[l]) * (longint'(1) << GAIN_STEP_SCALE),
          int'(reg_gain_adapt_step)
        );
        gain_next = clamp(unclamped, 0, GAIN_MAX);
        if (gain_next != unclamped) begin
          clamp_expected[l] = 1'b1;
        end
      end
    end
    comp_factor = agc_ffe_gain_step.down ? longint'(GAIN_COMP_DOWN) : longint'(GAIN_COMP_UP);
    comp_value  = rnde(longint'(model_gain_stored) * comp_factor, GAIN_COMP_FRAC);
    if (agc_ffe_gain_step.valid) begin
      gain_next = clamp(comp_value, 0, GAIN_MAX);
      if (gain_next != comp_value) begin
        clamp_expected[0] = 1'b1;
      end
    end
    if (seq_ffe_reinit) begin
      for (int k = 0; k < TAPS; k++) begin
        tap_next[k] = tap_init[k];
      end
    end
    if (seq_gain_reinit) begin
      gain_next = longint'(reg_ffe_coef_init.gain);
    end
    for (int k = 0; k < TAPS; k++) begin
      if (request_tap_load[k]) begin
        tap_next[k] = request_tap_clamped;
      end
    end
    if (request_gain_load) begin
      gain_next = request_gain_clamped;
    end
  end

  // Register the model and the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) begin
        model_tap_stored[k] <= (k == CURSOR) ? FFE_MAIN_RESET : '0;
      end
      model_gain_stored <= GAIN_RESET;
      model_rdata <= '0;
      clamp_held <= '0;
      init_gain_held <= 0;
      for (int k = 0; k < TAPS; k++) begin
        tap_init_held[k] <= 0;
      end
    end else begin
      init_gain_held <= longint'(reg_ffe_coef_init.gain);
      for (int k = 0; k < TAPS; k++) begin
        tap_init_held[k] <= tap_init[k];
        model_tap_stored[k] <= FFE_COEF_W'(tap_next[k]);
      end
      model_gain_stored <= GAIN_COEF_W'(gain_next);
      clamp_held <= clamp_expected;
      if (reg_ffe_coef_req.read) begin
        model_rdata <= model_read_value;
      end
    end
  end

  // Round the modelled coefficients to their used values
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      tap_used[k] = rnd(longint'(model_tap_stored[k]), FFE_DROP);
    end
    gain_used = rnd(longint'(model_gain_stored), GAIN_DROP);
  end

  // Form s[m] of pair c - FFE_TAP_READ_CYCLE from the record
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sum_expected[l] = 0;
      for (int k = 0; k < TAPS; k++) begin
        operand_offset = l + CURSOR - k - LANES * FFE_TAP_READ_CYCLE;
        operand_expected[l][k] = longint'(x_record[record_entry(operand_offset)]);
        product_expected[l][k] = operand_expected[l][k] * tap_used[k];
        sum_expected[l] += product_expected[l][k];
      end
    end
  end

  // Form f[m] of pair c - GAIN_READ_CYCLE, zero before pair 0
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      gain_expected[l] = sum_delay[SUM_DELAY-1][l] * gain_used;
      out_expected[l]  = clamp(rnd(gain_expected[l], GAIN_ROUND_SHIFT), OUT_MIN, OUT_MAX);
      sat_expected[l]  = (out_expected[l] != rnd(gain_expected[l], GAIN_ROUND_SHIFT));
      if (cycle_count < GAIN_READ_CYCLE) begin
        out_expected[l] = 0;
        sat_expected[l] = 1'b0;
      end
    end
  end

  // Delay the expected values to the cycles of the design nodes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < TAPS; k++) begin
          product_held[l][k] <= 0;
        end
        for (int d = 0; d < SUM_DELAY; d++) begin
          sum_delay[d][l] <= 0;
        end
        gain_held[l] <= 0;
        for (int d = 0; d < OUT_DELAY; d++) begin
          out_delay[d][l] <= 0;
          sat_delay[d][l] <= 1'b0;
        end
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < TAPS; k++) begin
          product_held[l][k] <= product_expected[l][k];
        end
        sum_delay[0][l] <= sum_expected[l];
        for (int d = 1; d < SUM_DELAY; d++) begin
          sum_delay[d][l] <= sum_delay[d-1][l];
        end
        gain_held[l] <= gain_expected[l];
        out_delay[0][l] <= out_expected[l];
        sat_delay[0][l] <= sat_expected[l];
        for (int d = 1; d < OUT_DELAY; d++) begin
          out_delay[d][l] <= out_delay[d-1][l];
          sat_delay[d][l] <= sat_delay[d-1][l];
        end
      end
    end
  end

  // Widen the design nodes
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < TAPS; k++) begin
        operand_value[l][k]   = longint'($signed(adc_tap_sample_s1[l][k]));
        product_value[l][k]   = longint'($signed(tap_sum_product_s2[l][k]));
        regressor_value[l][k] = longint'($signed(adc_lms_regressor_s1[l][k]));
      end
      sum_value[l]  = longint'($signed(sum_gain_acc_s3[l]));
      gain_value[l] = longint'($signed(gain_out_product_s4[l]));
      out_value[l]  = longint'($signed(ffe_dfe_out[l]));
    end
    for (int k = 0; k < TAPS; k++) begin
      tap_value[k] = longint'($signed(bank_ffe_tap_stored[k])) - TAP_OFFSET;
    end
    gain_stored_value = longint'(bank_ffe_gain_stored) - GAIN_OFFSET;
  end

  default clocking @(posedge clk);
  endclocking

  // Check every lane against the port stream
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      a_tap_operand :
      assert property (disable iff (!rst_n) edge_seen && (cycle_count >= FFE_TAP_READ_CYCLE) |->
                       operand_value[l][k] == operand_expected[l][k]);

      a_product_value :
      assert property (disable iff (!rst_n) edge_seen && (cycle_count >= PRODUCT_CYCLE) |->
                       product_value[l][k] == product_held[l][k]);

      a_regressor_value :
      assert property (disable iff (!rst_n) edge_seen |->
                       regressor_value[l][k] == regressor_expected[l][k]);

      a_product_bound :
      assert property (disable iff (!rst_n) edge_seen |->
                       (product_value[l][k] <= PRODUCT_BOUND) &&
                       (product_value[l][k] >= -PRODUCT_BOUND));
    end

    a_sum_value :
    assert property (disable iff (!rst_n) edge_seen && (cycle_count >= GAIN_READ_CYCLE) |->
                     sum_value[l] == sum_delay[SUM_DELAY-1][l]);

    a_sum_bound :
    assert property (disable iff (!rst_n) edge_seen |->
                     (sum_value[l] <= SUM_BOUND) && (sum_value[l] >= -SUM_BOUND));

    a_gain_value :
    assert property (disable iff (!rst_n) edge_seen && (cycle_count > GAIN_READ_CYCLE) |->
                     gain_value[l] == gain_held[l]);

    a_gain_bound :
    assert property (disable iff (!rst_n) edge_seen |->
                     (gain_value[l] < GAIN_BOUND) && (gain_value[l] > -GAIN_BOUND));

    a_out_value :
    assert property (disable iff (!rst_n) edge_seen |-> out_value[l] == out_delay[OUT_DELAY-1][l]);

    a_sat_flag :
    assert property (disable iff (!rst_n) edge_seen |->
                     ffe_reg_sat[l] == sat_delay[OUT_DELAY-1][l]);

    a_clamp_flag :
    assert property (disable iff (!rst_n) edge_seen |-> ffe_reg_clamp[l] == clamp_held[l]);
  end

  // Compare the stored coefficients with the model
  for (genvar k = 0; k < TAPS; k++) begin : g_coef
    a_tap_stored :
    assert property (disable iff (!rst_n) edge_seen |->
                     tap_value[k] == longint'(model_tap_stored[k]));
  end

  a_gain_stored :
  assert property (disable iff (!rst_n) edge_seen |->
                   gain_stored_value == longint'(model_gain_stored));

  // Check the write rules without the model
  for (genvar k = 0; k < TAPS; k++) begin : g_rule
    a_tap_disabled_hold :
    assert property (disable iff (!rst_n) edge_seen && !reg_ffe_adapt_enable && !seq_ffe_reinit &&
                     !request_tap_load[k] |=> $stable(
        bank_ffe_tap_stored[k]
    ));

    a_tap_load_wins :
    assert property (disable iff (!rst_n) edge_seen && request_tap_load[k] |=>
                     tap_value[k] == $past(
        request_tap_clamped
    ));

    // After a reinitialization only a load leaves a tap off its initial value
    a_tap_reinit :
    assert property (disable iff (!rst_n) edge_seen && seq_ffe_reinit && !request_tap_load[k] |=>
                     tap_value[k] == tap_init_held[k]);
  end

  a_main_tap_hold :
  assert property (disable iff (!rst_n) edge_seen && !request_tap_load[CURSOR] && !seq_ffe_reinit
                   |=> $stable(
      bank_ffe_tap_stored[CURSOR]
  ));

  // The gain trim changes only by a load, a reinitialization, a compensation or an update
  a_gain_disabled_hold :
  assert property (disable iff (!rst_n) edge_seen && !reg_gain_adapt_enable && !request_gain_load &&
                   !seq_gain_reinit && !agc_ffe_gain_step.valid |=> $stable(
      bank_ffe_gain_stored
  ) && $stable(
      bank_ffe_gain_used
  ));

  a_gain_load_wins :
  assert property (disable iff (!rst_n) edge_seen && request_gain_load |=>
                   gain_stored_value == $past(
      request_gain_clamped
  ));

  a_gain_reinit :
  assert property (disable iff (!rst_n) edge_seen && seq_gain_reinit && !request_gain_load |=>
                   gain_stored_value == init_gain_held);

  // Check that the initial values are in range, because a reinitialization stores them unclamped
  a_main_init_range :
  assert property (disable iff (!rst_n) edge_seen && seq_ffe_reinit |->
                   longint'(reg_ffe_coef_init.ffe_main) <= TAP_MAX &&
                   longint'(reg_ffe_coef_init.ffe_main) >= -TAP_MAX);

  a_alt_init_range :
  assert property (disable iff (!rst_n) edge_seen && seq_ffe_reinit && seq_ffe_alt_start |->
                   longint'(reg_ffe_coef_init.ffe_alt_pre) <= TAP_MAX &&
                   longint'(reg_ffe_coef_init.ffe_alt_pre) >= -TAP_MAX &&
                   longint'(reg_ffe_coef_init.ffe_alt_post) <= TAP_MAX &&
                   longint'(reg_ffe_coef_init.ffe_alt_post) >= -TAP_MAX);

  a_gain_init_range :
  assert property (disable iff (!rst_n) edge_seen && seq_gain_reinit |->
                   longint'(reg_ffe_coef_init.gain) <= GAIN_MAX);

  a_gain_used :
  assert property (disable iff (!rst_n) edge_seen |-> longint'(bank_ffe_gain_used) == gain_used);

  // Check the read data, held until the next read
  a_read_data :
  assert property (disable iff (!rst_n) edge_seen |-> ffe_reg_coef_rdata == model_rdata);

  // Check the reset state one edge after reset is seen
  // Export the side taps as the bank holds them in this cycle
  a_side_tap_export :
  assert property (@(posedge clk) disable iff (!rst_n)
      longint'(ffe_tr_precursor_tap) ==
      (longint'($signed(
      bank_ffe_tap_stored[CURSOR-1]
  )) >>> FFE_DROP) && longint'(ffe_tr_postcursor_tap) == (longint'($signed(
      bank_ffe_tap_stored[CURSOR+1]
  )) >>> FFE_DROP));

  // Pass x[2n] and x[2n + 1] of the main tap and x[2n + 2] of tap P-1 to the sequencer
  a_regressor_export :
  assert property (disable iff (!rst_n) edge_seen |->
                   longint'(ffe_seq_regressor[0]) == regressor_expected[0][CURSOR] &&
                   longint'(ffe_seq_regressor[1]) == regressor_expected[1][CURSOR] &&
                   longint'(ffe_seq_regressor[LANES]) == regressor_expected[LANES-1][CURSOR-1]);

  a_reset_state :
  assert property (!rst_n |=> ffe_dfe_out == '0 && ffe_reg_sat == '0 && ffe_reg_clamp == '0 &&
                   ffe_reg_coef_rdata == '0 && tap_value[CURSOR] == longint'(FFE_MAIN_RESET) &&
                   gain_stored_value == longint'(GAIN_RESET));

endmodule

bind bgt_ffe bgt_ffe_checker #(
    .TAPS  (TAPS),
    .CURSOR(CURSOR)
) u_ffe_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .adc_ffe_sample       (adc_ffe_sample),
    .reg_ffe_coef_req     (reg_ffe_coef_req),
    .adc_tap_sample_s1    (adc_tap_sample_s1),
    .adc_lms_regressor_s1 (adc_lms_regressor_s1),
    .bank_ffe_tap_stored  (bank_ffe_tap_stored),
    .bank_ffe_gain_stored (bank_ffe_gain_stored),
    .bank_ffe_gain_used   (bank_ffe_gain_used),
    .tap_sum_product_s2   (tap_sum_product_s2),
    .sum_gain_acc_s3      (sum_gain_acc_s3),
    .gain_out_product_s4  (gain_out_product_s4),
    .ffe_dfe_out          (ffe_dfe_out),
    .ffe_reg_sat          (ffe_reg_sat),
    .ffe_tr_precursor_tap (ffe_tr_precursor_tap),
    .ffe_tr_postcursor_tap(ffe_tr_postcursor_tap),
    .ffe_seq_regressor    (ffe_seq_regressor),
    .ffe_reg_coef_rdata   (ffe_reg_coef_rdata),
    .reg_ffe_adapt_enable (reg_ffe_adapt_enable),
    .reg_ffe_adapt_step   (reg_ffe_adapt_step),
    .reg_gain_adapt_enable(reg_gain_adapt_enable),
    .reg_gain_adapt_step  (reg_gain_adapt_step),
    .dfe_ffe_error        (dfe_ffe_error),
    .dfe_ffe_decision     (dfe_ffe_decision),
    .ffe_reg_clamp        (ffe_reg_clamp),
    .seq_ffe_reinit       (seq_ffe_reinit),
    .seq_gain_reinit      (seq_gain_reinit),
    .reg_ffe_coef_init    (reg_ffe_coef_init),
    .seq_ffe_alt_start    (seq_ffe_alt_start),
    .agc_ffe_gain_step    (agc_ffe_gain_step)
);
