// Canceller checker

module bgt_cancel_checker
  import bgt_pkg::*;
#(
    parameter int FILTERS    = 1,
    parameter int TAPS       = EC_TAPS,
    parameter int HIST_DEPTH = TX_HIST_DEPTH,
    parameter int EST_W      = EC_EST_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input pam_code_t     [     FILTERS-1:0][   HIST_DEPTH-1:0] cancel_hist,
    input cancel_shift_t                                       cancel_shift,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pair and unit fields are matched before the canceller.
    input coef_req_t                                           cancel_coef_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [ COEF_DATA_W-1:0]                    cancel_coef_rdata,
    input logic          [       LANES-1:0][        EST_W-1:0] cancel_estimate,
    input pam_code_t     [       LANES-1:0][ FILTERS*TAPS-1:0] cancel_window,
    input logic                                                cancel_adapt_enable,
    input step_t                                               cancel_adapt_step,
    input slicer_error_t [       LANES-1:0]                    cancel_error,
    input logic          [       LANES-1:0]                    cancel_clamp,
    input logic                                                cancel_reinit,
    input logic          [FILTERS*TAPS-1:0][CANCEL_COEF_W-1:0] cancel_stored
);

  localparam int COEFS = FILTERS * TAPS;
  localparam int STORED_MAX = int'(CANCEL_COEF_MAX);
  localparam int ROUND_HALF = 1 << (CANCEL_DROP - 1);
  localparam int ROUND_SHIFT = 1 << (CANCEL_SHIFT_W - 1);

  // The bank holds every tap plus half a used LSB
  localparam int COEF_OFFSET = ROUND_HALF;

  // The estimate register follows the shift, so E of the symbol pair that is on
  // the ports in cycle n is on the output in cycle n + ESTIMATE_CYCLE.
  localparam int ESTIMATE_CYCLE = CANCEL_SHIFT_READ_CYCLE + 1;
  localparam int COEF_DELAY = ESTIMATE_CYCLE - CANCEL_TAP_READ_CYCLE;

  // Echo and NEXT update W[k] += rnde(err * t[m - L0 - k] * 2**10, u) for the
  // taps with k mod 4 = m mod 4
  localparam int ERROR_SCALE = 10;
  localparam int TAP_PHASES = 4;

  // Find t[m - CANCEL_WINDOW_START - k] of symbol m = 2n + lane in the history of
  // cycle n + cycle, where h[j] = t[2(n + cycle) - 1 - j]
  function automatic int operand_age(int cycle, int lane, int tap);
    int newest;
    int operand;
    newest  = LANES * cycle - 1;
    operand = lane - CANCEL_WINDOW_START - tap;
    return newest - operand;
  endfunction

  // Round to nearest even, rnde(v, s) = rshift(v + 2**(s-1) - 1 + b, s) with b bit s of v
  function automatic longint round_even(longint value, int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (longint'(1) << (shift - 1)) - 1 + ((value >>> shift) & 1)) >>> shift;
  endfunction

  // Scale a sum by 2**(shift + 4) and round it half up by 4 bits
  function automatic longint scale_round(longint sum, int shift);
    longint scaled;
    scaled = sum * (longint'(1) << (shift + ROUND_SHIFT));
    return (scaled + (longint'(1) << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
  endfunction

  localparam int OLDEST_AGE = operand_age(ESTIMATE_CYCLE, 0, TAPS - 1);
  localparam int OLDEST_UPDATE_AGE = operand_age(LMS_UPDATE_CYCLE, 0, TAPS - 1);

  // Check the build parameters
  if (OLDEST_AGE >= HIST_DEPTH || OLDEST_UPDATE_AGE >= HIST_DEPTH) begin : g_depth_check
    $error("bgt_cancel_checker needs HIST_DEPTH of at least %0d", OLDEST_UPDATE_AGE + 1);
  end

  int                        request_index;
  int                        request_clamped;
  int                        used_now        [     COEFS];
  logic                      hist_legal;
  pam_code_t     [COEFS-1:0] window_expected [     LANES];
  longint                    sum_expected    [     LANES];
  longint                    estimate_value  [     LANES];
  longint                    rounded_sum     [     LANES];
  int                        rdata_value;
  int                        coef_store      [     COEFS];
  int                        used_delay      [COEF_DELAY] [COEFS];
  cancel_shift_t             shift_held;
  int                        read_held;
  logic                      edge_seen;

  // Adaptation model and the values it held last cycle
  int                        cycle_count;
  int                        coef_next       [     COEFS];
  logic                      in_round        [     COEFS];
  logic                      load_hit        [     COEFS];
  logic          [LANES-1:0] clamp_expected;
  int                        stored_value    [     COEFS];
  logic                      enable_held;
  logic                      reinit_held;
  logic                      in_round_held   [     COEFS];
  logic                      load_hit_held   [     COEFS];
  int                        clamped_held;
  int                        stored_held     [     COEFS];
  logic          [LANES-1:0] clamp_held;

  // Skip the first edge after power-up. A reset that is already low then gives
  // no falling edge, so the flops take it only at that edge.
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Decode the request
  always_comb begin
    request_index   = int'(cancel_coef_req.filter) * TAPS + int'(cancel_coef_req.tap);
    request_clamped = int'(cancel_coef_req.data);
    if (request_clamped > STORED_MAX) request_clamped = STORED_MAX;
    if (request_clamped < -STORED_MAX) request_clamped = -STORED_MAX;
    for (int index = 0; index < COEFS; index++) begin
      load_hit[index] = cancel_coef_req.load && request_index == index;
    end
  end

  // Apply this cycle's updates, symbol by symbol, then a reinitialization and the load over them
  always_comb begin
    int     pair_index;
    int     symbol;
    int     residue;
    longint code;
    longint value;
    logic   clamped;
    code           = 0;
    value          = 0;
    clamped        = 1'b0;
    coef_next      = coef_store;
    in_round       = '{default: 1'b0};
    clamp_expected = '0;
    pair_index     = cycle_count - LMS_UPDATE_CYCLE;
    for (int lane = 0; lane < LANES; lane++) begin
      symbol  = LANES * pair_index + lane;
      residue = ((symbol % TAP_PHASES) + TAP_PHASES) % TAP_PHASES;
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = residue; tap < TAPS; tap += TAP_PHASES) begin
          in_round[filter*TAPS+tap] = 1'b1;
          if (cancel_adapt_enable) begin
            code = longint'(cancel_hist[filter][operand_age(LMS_UPDATE_CYCLE, lane, tap)]);
            value = longint'(coef_next[filter*TAPS+tap]) + round_even(
              longint'(cancel_error[lane]) * code * (longint'(1) << ERROR_SCALE),
              int'(cancel_adapt_step)
            );
            clamped = 1'b0;
            if (value > longint'(STORED_MAX)) begin
              value   = longint'(STORED_MAX);
              clamped = 1'b1;
            end
            if (value < -longint'(STORED_MAX)) begin
              value   = -longint'(STORED_MAX);
              clamped = 1'b1;
            end
            clamp_expected[lane] |= clamped;
            if (!load_hit[filter*TAPS+tap]) begin
              coef_next[filter*TAPS+tap] = int'(value);
            end
          end
        end
      end
    end
    if (cancel_reinit) begin
      coef_next = '{default: 0};
    end
    if (cancel_coef_req.load && request_index < COEFS) begin
      coef_next[request_index] = request_clamped;
    end
  end

  // Round the recorded taps to the used width
  always_comb begin
    for (int index = 0; index < COEFS; index++) begin
      used_now[index] = (coef_store[index] + ROUND_HALF) >>> CANCEL_DROP;
      stored_value[index] = int'($signed(cancel_stored[index])) - COEF_OFFSET;
    end
  end

  // Check that every history entry is a PAM5 code
  always_comb begin
    int code;
    hist_legal = 1'b1;
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int j = 0; j < HIST_DEPTH; j++) begin
        code = int'(cancel_hist[filter][j]);
        if (code > CODE_MAX || code < -CODE_MAX) hist_legal = 1'b0;
      end
    end
  end

  // Build the window of the tap-read cycle and the estimate of the output cycle
  always_comb begin
    int read_age;
    int output_age;
    int index;
    for (int lane = 0; lane < LANES; lane++) begin
      sum_expected[lane] = 0;
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          read_age = operand_age(CANCEL_TAP_READ_CYCLE, lane, tap);
          output_age = operand_age(ESTIMATE_CYCLE, lane, tap);
          index = filter * TAPS + tap;
          window_expected[lane][index] = cancel_hist[filter][read_age];
          sum_expected[lane] += longint'(cancel_hist[filter][output_age]) *
              longint'(used_delay[COEF_DELAY-1][index]);
        end
      end
      estimate_value[lane] = longint'($signed(cancel_estimate[lane]));
      rounded_sum[lane] = scale_round(sum_expected[lane], int'(shift_held));
    end
    rdata_value = int'($signed(cancel_coef_rdata));
  end

  // Record the taps, their recent used values, the shift and the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_store <= '{default: 0};
      used_delay <= '{default: '{default: 0}};
      shift_held <= '0;
      read_held  <= 0;
    end else begin
      coef_store <= coef_next;
      if (cancel_coef_req.read) begin
        read_held <= request_index < COEFS ? coef_store[request_index] : 0;
      end
      used_delay[0] <= used_now;
      for (int stage = 1; stage < COEF_DELAY; stage++) begin
        used_delay[stage] <= used_delay[stage-1];
      end
      shift_held <= cancel_shift;
    end
  end

  // Count the cycles and hold this cycle's adaptation state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count   <= 0;
      enable_held   <= 1'b0;
      reinit_held   <= 1'b0;
      in_round_held <= '{default: 1'b0};
      load_hit_held <= '{default: 1'b0};
      clamped_held  <= 0;
      stored_held   <= '{default: 0};
      clamp_held    <= '0;
    end else begin
      cycle_count   <= cycle_count + 1;
      enable_held   <= cancel_adapt_enable;
      reinit_held   <= cancel_reinit;
      in_round_held <= in_round;
      load_hit_held <= load_hit;
      clamped_held  <= request_clamped;
      stored_held   <= stored_value;
      clamp_held    <= clamp_expected;
    end
  end

  // Check the history and the window
  a_hist_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !edge_seen) hist_legal);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_window :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        cancel_window[lane] == window_expected[lane]);

    // Check the estimate
    a_estimate :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        estimate_value[lane] == rounded_sum[lane]);
  end

  for (genvar index = 0; index < COEFS; index++) begin : g_coef

    // Check every stored tap against the model
    a_coef_model :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        stored_value[index] == coef_store[index]);

    // Check the write rules on their own
    a_disabled_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        !enable_held && !reinit_held && !load_hit_held[index] |->
        stored_value[index] == stored_held[index]);

    a_reinit :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        reinit_held && !load_hit_held[index] |-> stored_value[index] == 0);

    a_load_wins :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        load_hit_held[index] |-> stored_value[index] == clamped_held);

    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        !in_round_held[index] && !reinit_held && !load_hit_held[index] |->
        stored_value[index] == stored_held[index]);
  end

  // Check the clamp flags
  a_clamp_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !edge_seen) cancel_clamp == clamp_held);

  // Check the read data
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n || !edge_seen) rdata_value == read_held);

  // Check the reset state
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> cancel_estimate == '0 && cancel_clamp == '0);

endmodule
