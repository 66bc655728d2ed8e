// Gain trim and FFE

module bgt_ffe
  import bgt_pkg::*;
#(
    parameter int TAPS   = FFE_TAPS,
    parameter int CURSOR = FFE_CURSOR
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  adc_sample_t   [      LANES-1:0] adc_ffe_sample,
    input  coef_req_t                       reg_ffe_coef_req,
    output logic          [COEF_DATA_W-1:0] ffe_reg_coef_rdata,
    output ffe_out_t      [      LANES-1:0] ffe_dfe_out,
    output logic          [      LANES-1:0] ffe_reg_sat,
    output ffe_tap_t                        ffe_tr_precursor_tap,
    output ffe_tap_t                        ffe_tr_postcursor_tap,
    output adc_sample_t   [        LANES:0] ffe_seq_regressor,
    input  logic                            reg_ffe_adapt_enable,
    input  step_t                           reg_ffe_adapt_step,
    input  logic                            reg_gain_adapt_enable,
    input  step_t                           reg_gain_adapt_step,
    input  slicer_error_t [      LANES-1:0] dfe_ffe_error,
    input  pam_code_t     [      LANES-1:0] dfe_ffe_decision,
    output logic          [      LANES-1:0] ffe_reg_clamp,
    input  logic                            seq_ffe_reinit,
    input  logic                            seq_gain_reinit,
    input  coef_init_t                      reg_ffe_coef_init,
    input  logic                            seq_ffe_alt_start,
    input  gain_step_t                      agc_ffe_gain_step
);

  // Read the taps of pair n in stage s1, cycle n + FFE_TAP_READ_CYCLE. The input register then
  // holds the samples of the port cycle before, so window entry j holds x[2n + WINDOW_NEWEST - j].
  localparam int WINDOW_NEWEST = LANES * FFE_TAP_READ_CYCLE - 1;
  localparam int WINDOW_OFFSET = WINDOW_NEWEST - CURSOR - (LANES - 1);

  // Extend the window to the regressors x[m + P - k] of the updates in cycle n + LMS_UPDATE_CYCLE
  localparam int REGRESSOR_NEWEST = LANES * LMS_UPDATE_CYCLE - 1;
  localparam int REGRESSOR_OFFSET = REGRESSOR_NEWEST - CURSOR - (LANES - 1);
  localparam int WINDOW_DEPTH = REGRESSOR_OFFSET + (LANES - 1) + TAPS;
  localparam int PRODUCT_CYCLE = FFE_TAP_READ_CYCLE + 1;
  localparam int SUM_CYCLE = PRODUCT_CYCLE + 1;
  localparam int START_W = $clog2(PRODUCT_CYCLE + 1);

  // Reset the main tap to 1.0
  localparam logic [TAPS-1:0][FFE_COEF_W-1:0] TAP_RESET =
      (TAPS * FFE_COEF_W)'(FFE_MAIN_RESET) << (CURSOR * FFE_COEF_W);
  localparam logic [TAPS-1:0] ADAPTIVE_TAPS = ~(TAPS'(1) << CURSOR);

  // Set the output limits
  localparam int ROUND_W = GAIN_PROD_W - GAIN_ROUND_SHIFT;
  localparam logic signed [ROUND_W-1:0] OUT_MAX = ROUND_W'((1 << (FFE_OUT_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] OUT_MIN = -OUT_MAX - 1;
  localparam logic signed [GAIN_PROD_W-1:0] ROUND_BIAS = GAIN_PROD_W'(1) << (GAIN_ROUND_SHIFT - 1);

  typedef logic signed [FFE_USED_W-1:0] tap_used_t;
  typedef logic signed [FFE_PROD_W-1:0] tap_product_t;
  typedef logic signed [FFE_ACC_W-1:0] tap_sum_t;
  typedef logic signed [GAIN_PROD_W-1:0] gain_product_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  logic [START_W-1:0] start_sum_count;
  logic start_sum_enable_s2;

  adc_sample_t [LANES-1:0] adc_ffe_sample_s1;
  adc_sample_t [WINDOW_DEPTH-1:LANES] adc_tap_history_s1;
  adc_sample_t [WINDOW_DEPTH-1:0] adc_tap_window_s1;
  adc_sample_t [LANES-1:0][TAPS-1:0] adc_tap_sample_s1;
  adc_sample_t [LANES-1:0][TAPS-1:0] adc_lms_regressor_s1;

  logic [TAPS-1:0][FFE_COEF_W-1:0] bank_ffe_tap_stored;
  logic [GAIN_COEF_W-1:0] bank_ffe_gain_stored;
  logic [GAIN_USED_W-1:0] bank_ffe_gain_used;
  logic [TAPS-1:0][FFE_COEF_W-1:0] reg_tap_init;
  logic [COEF_DATA_W-1:0] bank_reg_tap_read;
  logic [COEF_DATA_W-1:0] bank_reg_gain_read;
  logic [COEF_DATA_W-1:0] ffe_reg_rdata_s1;
  logic reg_tap_load;
  logic reg_gain_load;
  logic reg_request_unused;
  logic [TAPS-1:0] lms_bank_tap_update;
  logic [TAPS-1:0][FFE_COEF_W-1:0] lms_bank_tap_value;
  logic lms_bank_gain_update;
  logic [GAIN_COEF_W-1:0] lms_bank_gain_value;
  tap_used_t [TAPS-1:0] bank_tap_used_s1;
  logic signed [GAIN_USED_W:0] bank_gain_operand_s3;

  tap_product_t [LANES-1:0][TAPS-1:0] tap_sum_product_s2;
  tap_sum_t [LANES-1:0] sum_gain_acc_s3;
  gain_product_t [LANES-1:0] gain_out_product_s4;
  round_t [LANES-1:0] gain_out_round_s4;

  // Add the products of one lane in a balanced tree
  function automatic tap_sum_t sum_products(tap_product_t [TAPS-1:0] products);
    tap_sum_t [TAPS-1:0] partial;
    for (int k = 0; k < TAPS; k++) begin
      partial[k] = FFE_ACC_W'(products[k]);
    end
    for (int span = 1; span < TAPS; span = 2 * span) begin
      for (int k = 0; k + span < TAPS; k = k + 2 * span) begin
        partial[k] = partial[k] + partial[k+span];
      end
    end
    return partial[0];
  endfunction

  // Check the pipeline against the read cycles
  if (WINDOW_OFFSET < 0) begin : g_cursor_check
    $error("bgt_ffe: CURSOR %0d needs samples not yet registered", CURSOR);
  end

  if (LMS_UPDATE_CYCLE <= FFE_TAP_READ_CYCLE) begin : g_update_cycle_check
    $error("bgt_ffe: update cycle %0d before the tap read cycle", LMS_UPDATE_CYCLE);
  end

  if (CURSOR < 1 || CURSOR + 1 >= TAPS) begin : g_side_tap_check
    $error("bgt_ffe: CURSOR %0d has no tap on each side", CURSOR);
  end

  if (SUM_CYCLE != GAIN_READ_CYCLE) begin : g_gain_cycle_check
    $error("bgt_ffe: sum stage in cycle %0d, gain read cycle %0d", SUM_CYCLE, GAIN_READ_CYCLE);
  end

  // Register the port samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_ffe_sample_s1 <= '0;
    end else begin
      adc_ffe_sample_s1 <= adc_ffe_sample;
    end
  end

  // Assemble the window, newest first
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      adc_tap_window_s1[j] = adc_ffe_sample_s1[LANES-1-j];
    end
    for (int j = LANES; j < WINDOW_DEPTH; j++) begin
      adc_tap_window_s1[j] = adc_tap_history_s1[j];
    end
  end

  // Shift the window by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_tap_history_s1 <= '0;
    end else begin
      for (int j = LANES; j < WINDOW_DEPTH; j++) begin
        adc_tap_history_s1[j] <= adc_tap_window_s1[j-LANES];
      end
    end
  end

  // Pick the operand and the regressor of every tap
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < TAPS; k++) begin
        adc_tap_sample_s1[l][k] = adc_tap_window_s1[WINDOW_OFFSET+(LANES-1-l)+k];
        adc_lms_regressor_s1[l][k] = adc_tap_window_s1[REGRESSOR_OFFSET+(LANES-1-l)+k];
      end
    end
  end

  // Decode the request. The pair wrapper has matched the pair, and the FFE has no filters.
  assign reg_tap_load = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_FFE);
  assign reg_gain_load = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_GAIN);
  assign reg_request_unused = ^{reg_ffe_coef_req.pair, reg_ffe_coef_req.filter};

  // Reinitialize every tap to zero but the main tap, and the side taps in the second start
  always_comb begin
    reg_tap_init = '0;
    reg_tap_init[CURSOR] = reg_ffe_coef_init.ffe_main;
    if (seq_ffe_alt_start) begin
      reg_tap_init[CURSOR-1] = reg_ffe_coef_init.ffe_alt_pre;
      reg_tap_init[CURSOR+1] = reg_ffe_coef_init.ffe_alt_post;
    end
  end

  // Store the taps and the gain trim
  bgt_coef_bank #(
      .TAPS       (TAPS),
      .COEF_W     (FFE_COEF_W),
      .USED_W     (FFE_USED_W),
      .SIGNED     (1'b1),
      .COEF_MAX   (longint'(FFE_COEF_MAX)),
      .ADAPTIVE   (ADAPTIVE_TAPS),
      .RESET_VALUE(TAP_RESET)
  ) u_tap_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_bank_load  (reg_tap_load),
      .reg_bank_tap   (reg_ffe_coef_req.tap),
      .reg_bank_data  (reg_ffe_coef_req.data),
      .seq_bank_reinit(seq_ffe_reinit),
      .seq_bank_init  (reg_tap_init),
      .lms_bank_update(lms_bank_tap_update),
      .lms_bank_value (lms_bank_tap_value),
      .bank_lms_stored(bank_ffe_tap_stored),
      .bank_used      (bank_tap_used_s1),
      .bank_read_value(bank_reg_tap_read)
  );

  bgt_coef_bank #(
      .TAPS       (1),
      .COEF_W     (GAIN_COEF_W),
      .USED_W     (GAIN_USED_W),
      .SIGNED     (1'b0),
      .COEF_MAX   (longint'(GAIN_COEF_MAX)),
      .RESET_VALUE(GAIN_RESET)
  ) u_gain_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_bank_load  (reg_gain_load),
      .reg_bank_tap   (reg_ffe_coef_req.tap),
      .reg_bank_data  (reg_ffe_coef_req.data),
      .seq_bank_reinit(seq_gain_reinit),
      .seq_bank_init  (reg_ffe_coef_init.gain),
      .lms_bank_update(lms_bank_gain_update),
      .lms_bank_value (lms_bank_gain_value),
      .bank_lms_stored(bank_ffe_gain_stored),
      .bank_used      (bank_ffe_gain_used),
      .bank_read_value(bank_reg_gain_read)
  );

  // Hold the read value until the next read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_reg_rdata_s1 <= '0;
    end else if (reg_ffe_coef_req.read) begin
      if (reg_ffe_coef_req.unit == COEF_UNIT_GAIN) begin
        ffe_reg_rdata_s1 <= bank_reg_gain_read;
      end else begin
        ffe_reg_rdata_s1 <= bank_reg_tap_read;
      end
    end
  end

  assign ffe_reg_coef_rdata = ffe_reg_rdata_s1;

  // Share the taps next to the main tap with the timing detector
  // They are the flop outputs, so the detector of cycle c sees every update written up to the
  // end of cycle c - 1.
  assign ffe_tr_precursor_tap = bank_tap_used_s1[CURSOR-1];
  assign ffe_tr_postcursor_tap = bank_tap_used_s1[CURSOR+1];

  // Adapt the taps and the gain trim
  bgt_ffe_lms #(
      .TAPS  (TAPS),
      .CURSOR(CURSOR)
  ) u_lms (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_lms_tap_enable  (reg_ffe_adapt_enable),
      .reg_lms_tap_step    (reg_ffe_adapt_step),
      .reg_lms_gain_enable (reg_gain_adapt_enable),
      .reg_lms_gain_step   (reg_gain_adapt_step),
      .agc_lms_gain_step   (agc_ffe_gain_step),
      .dfe_lms_error       (dfe_ffe_error),
      .dfe_lms_decision    (dfe_ffe_decision),
      .adc_lms_regressor_s1(adc_lms_regressor_s1),
      .bank_lms_tap_stored (bank_ffe_tap_stored),
      .bank_lms_gain_stored(bank_ffe_gain_stored),
      .lms_bank_tap_update (lms_bank_tap_update),
      .lms_bank_tap_value  (lms_bank_tap_value),
      .lms_bank_gain_update(lms_bank_gain_update),
      .lms_bank_gain_value (lms_bank_gain_value),
      .lms_reg_clamp       (ffe_reg_clamp)
  );

  // Multiply every tap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_sum_product_s2 <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < TAPS; k++) begin
          tap_sum_product_s2[l][k] <= adc_tap_sample_s1[l][k] * bank_tap_used_s1[k];
        end
      end
    end
  end

  // Hold the sums at zero until the products of pair 0 arrive. Otherwise f[-4] to f[-1] would
  // pick up the first samples through the precursor taps, and every stream must be zero at
  // negative symbol indices.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_sum_count <= '0;
    end else if (!start_sum_enable_s2) begin
      start_sum_count <= start_sum_count + 1'b1;
    end
  end

  assign start_sum_enable_s2 = (start_sum_count == START_W'(PRODUCT_CYCLE));

  // Sum the products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_gain_acc_s3 <= '0;
    end else if (start_sum_enable_s2) begin
      for (int l = 0; l < LANES; l++) begin
        sum_gain_acc_s3[l] <= sum_products(tap_sum_product_s2[l]);
      end
    end
  end

  // Apply the gain trim
  assign bank_gain_operand_s3 = $signed({1'b0, bank_ffe_gain_used});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_out_product_s4 <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        gain_out_product_s4[l] <= sum_gain_acc_s3[l] * bank_gain_operand_s3;
      end
    end
  end

  // Round half up
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      gain_out_round_s4[l] = ROUND_W'((gain_out_product_s4[l] + ROUND_BIAS) >>> GAIN_ROUND_SHIFT);
    end
  end

  // Saturate to the output width and flag the event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_dfe_out <= '0;
      ffe_reg_sat <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (gain_out_round_s4[l] > OUT_MAX) begin
          ffe_dfe_out[l] <= FFE_OUT_W'(OUT_MAX);
          ffe_reg_sat[l] <= 1'b1;
        end else if (gain_out_round_s4[l] < OUT_MIN) begin
          ffe_dfe_out[l] <= FFE_OUT_W'(OUT_MIN);
          ffe_reg_sat[l] <= 1'b1;
        end else begin
          ffe_dfe_out[l] <= FFE_OUT_W'(gain_out_round_s4[l]);
          ffe_reg_sat[l] <= 1'b0;
        end
      end
    end
  end

  // Pass the samples of the main tap and tap P-1 to the sequencer
  // They are the regressors of this cycle's updates, x[2n + l] of the main tap for each lane and
  // x[2n + 2] of tap P-1 for the odd lane, so they come straight from the window flops.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ffe_seq_regressor[l] = adc_lms_regressor_s1[l][CURSOR];
    end
    ffe_seq_regressor[LANES] = adc_lms_regressor_s1[LANES-1][CURSOR-1];
  end

endmodule
