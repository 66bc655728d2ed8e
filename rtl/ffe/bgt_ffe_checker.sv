// Gain trim and FFE checker

module bgt_ffe_checker
  import bgt_pkg::*;
#(
    int TAPS   = FFE_TAPS,
    int CURSOR = FFE_CURSOR
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pair and filter fields are matched by the pair wrapper.
    input coef_req_t                                                    reg_ffe_coef_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                         sum_enable,
    input logic      [      LANES-1:0][       TAPS-1:0][     ADC_W-1:0] tap_sample_s1,
    input logic      [       TAPS-1:0][ FFE_COEF_W-1:0]                 bank_ffe_tap_stored,
    input logic      [GAIN_COEF_W-1:0]                                  bank_ffe_gain_stored,
    input logic      [GAIN_USED_W-1:0]                                  bank_ffe_gain_used,
    input logic      [      LANES-1:0][       TAPS-1:0][FFE_PROD_W-1:0] tap_product_s2,
    input logic      [      LANES-1:0][  FFE_ACC_W-1:0]                 tap_sum_s3,
    input logic      [      LANES-1:0][GAIN_PROD_W-1:0]                 gain_product_s4,
    input logic      [      LANES-1:0][  FFE_OUT_W-1:0]                 ffe_dfe_out,
    input logic      [      LANES-1:0]                                  ffe_reg_sat,
    input logic      [COEF_DATA_W-1:0]                                  ffe_reg_coef_rdata
);

  // Node bounds
  localparam longint PRODUCT_BOUND = longint'(1) << ((ADC_W - 1) + (FFE_USED_W - 1));
  localparam longint SUM_BOUND = TAPS * PRODUCT_BOUND;
  localparam longint GAIN_BOUND = SUM_BOUND << GAIN_USED_W;
  localparam longint OUT_MAX = (longint'(1) << (FFE_OUT_W - 1)) - 1;
  localparam longint OUT_MIN = -OUT_MAX - 1;
  localparam longint TAP_MAX = longint'(FFE_COEF_MAX);
  localparam longint GAIN_MAX = longint'(GAIN_COEF_MAX);

  longint tap_used[TAPS];
  longint gain_used;
  longint load_data;
  longint tap_clamped;
  longint gain_clamped;
  logic [COEF_DATA_W-1:0] expected_rdata;
  logic main_load;
  logic gain_load;

  // Reference values sampled one edge earlier. They are registered here rather than taken with
  // $past, because Verilator 5.052 returned zero for $past of the generate-local references.
  longint tap_clamped_s1;
  longint gain_clamped_s1;
  logic [COEF_DATA_W-1:0] expected_rdata_s1;
  logic [COEF_DATA_W-1:0] coef_rdata_s1;
  logic [FFE_COEF_W-1:0] main_tap_s1;
  logic main_load_s1;
  logic gain_load_s1;
  logic read_s1;
  logic rst_n_s1;

  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint saturate(longint value);
    if (value > OUT_MAX) begin
      return OUT_MAX;
    end else if (value < OUT_MIN) begin
      return OUT_MIN;
    end
    return value;
  endfunction

  // Used coefficients at full width
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      tap_used[k] = rnd(longint'($signed(bank_ffe_tap_stored[k])), FFE_DROP);
    end
    gain_used = rnd(longint'(bank_ffe_gain_stored), GAIN_DROP);
  end

  // Expected load and read results
  always_comb begin
    load_data = longint'(reg_ffe_coef_req.data);
    tap_clamped = (load_data > TAP_MAX) ? TAP_MAX : (load_data < -TAP_MAX) ? -TAP_MAX : load_data;
    gain_clamped = (load_data > GAIN_MAX) ? GAIN_MAX : (load_data < 0) ? 0 : load_data;
    main_load = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_FFE) &&
        (reg_ffe_coef_req.tap == COEF_TAP_W'(CURSOR));
    gain_load = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_GAIN);

    if (reg_ffe_coef_req.unit == COEF_UNIT_GAIN) begin
      expected_rdata = COEF_DATA_W'(bank_ffe_gain_stored);
    end else begin
      expected_rdata =
          COEF_DATA_W'($signed(bank_ffe_tap_stored[reg_ffe_coef_req.tap[$clog2(TAPS)-1:0]]));
    end
  end

  // Sample the coefficient references
  always_ff @(posedge clk) begin
    tap_clamped_s1    <= tap_clamped;
    gain_clamped_s1   <= gain_clamped;
    expected_rdata_s1 <= expected_rdata;
    coef_rdata_s1     <= ffe_reg_coef_rdata;
    main_tap_s1       <= bank_ffe_tap_stored[CURSOR];
    main_load_s1      <= main_load;
    gain_load_s1      <= gain_load;
    read_s1           <= reg_ffe_coef_req.read;
    rst_n_s1          <= rst_n;
  end

  // Products, sums and gain products
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    longint sum_value;
    longint gain_value;
    longint out_value;
    longint product_total;
    longint expected_sum_s3;
    longint expected_gain_s4;
    longint expected_round_s5;

    assign sum_value  = longint'($signed(tap_sum_s3[l]));
    assign gain_value = longint'($signed(gain_product_s4[l]));
    assign out_value  = longint'($signed(ffe_dfe_out[l]));

    // Recompute every stage at full width
    always_comb begin
      product_total = 0;
      for (int k = 0; k < TAPS; k++) begin
        product_total += longint'($signed(tap_product_s2[l][k]));
      end
    end

    always_ff @(posedge clk) begin
      expected_sum_s3   <= sum_enable ? product_total : sum_value;
      expected_gain_s4  <= sum_value * gain_used;
      expected_round_s5 <= rnd(gain_value, GAIN_ROUND_SHIFT);
    end

    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      longint product_value;
      longint expected_product_s2;

      assign product_value = longint'($signed(tap_product_s2[l][k]));

      always_ff @(posedge clk) begin
        expected_product_s2 <= longint'($signed(tap_sample_s1[l][k])) * tap_used[k];
      end

      a_product_value :
      assert property (@(posedge clk) disable iff (!rst_n) product_value == expected_product_s2);

      a_product_bound :
      assert property (@(posedge clk) disable iff (!rst_n) magnitude(
          product_value
      ) <= PRODUCT_BOUND);
    end

    a_sum_value :
    assert property (@(posedge clk) disable iff (!rst_n) sum_value == expected_sum_s3);

    a_sum_bound :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(sum_value) <= SUM_BOUND);

    a_gain_value :
    assert property (@(posedge clk) disable iff (!rst_n) gain_value == expected_gain_s4);

    a_gain_bound :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(gain_value) < GAIN_BOUND);

    // Output saturation
    a_out_value :
    assert property (@(posedge clk) disable iff (!rst_n) out_value == saturate(expected_round_s5));

    a_sat_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        ffe_reg_sat[l] == (out_value != expected_round_s5));
  end

  // Stored coefficients
  for (genvar k = 0; k < TAPS; k++) begin : g_coef
    longint tap_value;
    logic   tap_load_s1;

    assign tap_value = longint'($signed(bank_ffe_tap_stored[k]));

    always_ff @(posedge clk) begin
      tap_load_s1 <= reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_FFE) &&
          (reg_ffe_coef_req.tap == COEF_TAP_W'(k));
    end

    a_tap_range :
    assert property (@(posedge clk) disable iff (!rst_n) magnitude(tap_value) <= TAP_MAX);

    a_tap_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_s1 && tap_load_s1 |-> tap_value == tap_clamped_s1);
  end

  a_gain_range :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(bank_ffe_gain_stored) <= GAIN_MAX);

  a_gain_used :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(bank_ffe_gain_used) == gain_used);

  a_gain_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_s1 && gain_load_s1 |-> longint'(bank_ffe_gain_stored) == gain_clamped_s1);

  // Main tap changes only by a load
  a_main_tap_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_s1 && (bank_ffe_tap_stored[CURSOR] != main_tap_s1) |-> main_load_s1);

  // Coefficient read
  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_s1 && read_s1 |-> ffe_reg_coef_rdata == expected_rdata_s1);

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_s1 && !read_s1 |-> ffe_reg_coef_rdata == coef_rdata_s1);

  // Start of the sum stage
  a_start_sums :
  assert property (@(posedge clk) disable iff (!rst_n) !sum_enable |-> tap_sum_s3 == '0);

  // Reset state, one edge after reset is seen, because a reset that is low from
  // power-up gives no falling edge and the flops take it only at that edge
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> ffe_dfe_out == '0 && ffe_reg_sat == '0 &&
                   ffe_reg_coef_rdata == '0 &&
                   bank_ffe_tap_stored[CURSOR] == FFE_MAIN_RESET &&
                   bank_ffe_gain_stored == GAIN_RESET);

endmodule

bind bgt_ffe bgt_ffe_checker #(
    .TAPS  (TAPS),
    .CURSOR(CURSOR)
) u_ffe_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .reg_ffe_coef_req    (reg_ffe_coef_req),
    .sum_enable          (sum_enable),
    .tap_sample_s1       (tap_sample_s1),
    .bank_ffe_tap_stored (bank_ffe_tap_stored),
    .bank_ffe_gain_stored(u_coef_bank.gain_stored),
    .bank_ffe_gain_used  (bank_ffe_gain_used),
    .tap_product_s2      (tap_product_s2),
    .tap_sum_s3          (tap_sum_s3),
    .gain_product_s4     (gain_product_s4),
    .ffe_dfe_out         (ffe_dfe_out),
    .ffe_reg_sat         (ffe_reg_sat),
    .ffe_reg_coef_rdata  (ffe_reg_coef_rdata)
);
