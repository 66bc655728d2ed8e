// Canceller LMS update

module bgt_cancel_lms
  import bgt_pkg::*;
#(
    parameter int FILTERS    = 1,
    parameter int TAPS       = EC_TAPS,
    parameter int HIST_DEPTH = TX_HIST_DEPTH
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the update window of each history is read.
    input  pam_code_t     [     FILTERS-1:0][   HIST_DEPTH-1:0] txh_lms_hist,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [FILTERS*TAPS-1:0][CANCEL_COEF_W-1:0] cbk_lms_coef,
    input  logic                                                reg_lms_enable,
    input  step_t                                               reg_lms_step,
    input  slicer_error_t [       LANES-1:0]                    pair_lms_error,
    output logic          [FILTERS*TAPS-1:0]                    lms_cbk_write,
    output logic          [FILTERS*TAPS-1:0][CANCEL_COEF_W-1:0] lms_cbk_coef,
    output logic          [       LANES-1:0]                    lms_reg_clamp
);

  // Symbol m updates the taps k with k mod 4 = m mod 4. The even symbol of a
  // cycle takes the even taps and the odd symbol the odd ones, and the residue
  // alternates between cycles, so taps k and k + 2 share one adder.
  localparam int TAP_PHASES = 2 * LANES;
  localparam int GROUPS = (TAPS + TAP_PHASES - 1) / TAP_PHASES;
  localparam int SLOTS = FILTERS * GROUPS;
  localparam int CODE_STEPS = 2 * CODE_MAX;

  // Error scale B of the echo and NEXT updates
  localparam int ERROR_SHIFT = 10;
  localparam int PRODUCT_W = ERR_W + 2;
  localparam int DELTA_W = PRODUCT_W + ERROR_SHIFT;
  localparam int UPDATE_W = CANCEL_COEF_W + 1;

  // In cycle q = n + LMS_UPDATE_CYCLE entry h[j] holds t[2q-1-j]. Tap k of symbol
  // 2n + lane needs t[2n + lane - CANCEL_WINDOW_START - k], which is therefore
  // h[HIST_BASE - lane + k].
  localparam int HIST_BASE = LANES * LMS_UPDATE_CYCLE - 1 + CANCEL_WINDOW_START;

  // Cycle 0 updates the pair n = -LMS_UPDATE_CYCLE, so the parity starts there
  localparam logic ODD_PAIR_RESET = 1'(LMS_UPDATE_CYCLE % 2);

  // The bank holds every tap plus half a used LSB, so the range moves with it
  localparam longint COEF_OFFSET = longint'(1) << (CANCEL_DROP - 1);
  localparam longint UPDATE_MAX = longint'(CANCEL_COEF_MAX) + COEF_OFFSET;
  localparam longint UPDATE_MIN = -longint'(CANCEL_COEF_MAX) + COEF_OFFSET;

  // Check the build parameters
  if (HIST_BASE + TAPS > HIST_DEPTH) begin : g_depth_check
    $error("bgt_cancel_lms needs HIST_DEPTH of at least %0d", HIST_BASE + TAPS);
  end
  if (CANCEL_COEF_W < DELTA_W) begin : g_width_check
    $error("bgt_cancel_lms needs stored coefficients of at least %0d bits", DELTA_W);
  end

  typedef logic signed [CANCEL_COEF_W-1:0] stored_coef_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  logic                               lms_odd_pair_s1;
  delta_t [LANES-1:0][CODE_STEPS-1:0] pair_lms_delta;
  logic   [LANES-1:0][     SLOTS-1:0] lms_slot_clamp;
  logic   [LANES-1:0]                 lms_lane_clamp;
  logic   [LANES-1:0]                 lms_clamp_s1;

  // Pick the step of a regressor code
  function automatic delta_t select_delta(pam_code_t code, delta_t [CODE_STEPS-1:0] delta);
    case (code)
      -3'sd2:  return delta[0];
      -3'sd1:  return delta[1];
      3'sd1:   return delta[2];
      3'sd2:   return delta[3];
      default: return '0;
    endcase
  endfunction

  // Track the pair parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_odd_pair_s1 <= ODD_PAIR_RESET;
    end else begin
      lms_odd_pair_s1 <= !lms_odd_pair_s1;
    end
  end

  // Compute the four steps of each symbol
  bgt_lms_delta #(
      .ERROR_SHIFT(ERROR_SHIFT)
  ) u_delta (
      .err_lms_error(pair_lms_error),
      .reg_lms_step (reg_lms_step),
      .lms_tap_delta(pair_lms_delta)
  );

  for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        localparam int SLOT = filter * GROUPS + group;
        localparam int FIRST = group * TAP_PHASES + lane;
        localparam int SECOND = FIRST + LANES;
        localparam int BASE = filter * TAPS;

        if (FIRST >= TAPS) begin : g_idle
          assign lms_slot_clamp[lane][SLOT] = 1'b0;
        end else begin : g_slot
          stored_coef_t                slot_coef;
          pam_code_t                   slot_code;
          logic signed  [UPDATE_W-1:0] slot_sum;
          stored_coef_t                slot_result;
          logic                        slot_clamp;

          // Take the tap of this cycle
          if (SECOND < TAPS) begin : g_pair
            assign slot_coef = lms_odd_pair_s1 ? cbk_lms_coef[BASE+SECOND] :
                cbk_lms_coef[BASE+FIRST];
            assign slot_code = lms_odd_pair_s1 ? txh_lms_hist[filter][HIST_BASE-lane+SECOND] :
                txh_lms_hist[filter][HIST_BASE-lane+FIRST];
            assign lms_cbk_write[BASE+SECOND] = reg_lms_enable && lms_odd_pair_s1;
            assign lms_cbk_coef[BASE+SECOND] = slot_result;
          end else begin : g_single
            assign slot_coef = cbk_lms_coef[BASE+FIRST];
            assign slot_code = lms_odd_pair_s1 ? '0 : txh_lms_hist[filter][HIST_BASE-lane+FIRST];
          end

          // Add the step and clamp
          assign slot_sum = UPDATE_W'(slot_coef) + UPDATE_W'(select_delta(
              slot_code, pair_lms_delta[lane]
          ));

          bgt_coef_clamp #(
              .VALUE_W(UPDATE_W),
              .COEF_W (CANCEL_COEF_W),
              .LOW    (UPDATE_MIN),
              .HIGH   (UPDATE_MAX)
          ) u_clamp (
              .sum_clamp_value(slot_sum),
              .clamp_sum_coef (slot_result),
              .clamp_sum_hit  (slot_clamp)
          );

          // Count the clamp even when a same-cycle load discards the update
          assign lms_slot_clamp[lane][SLOT] = reg_lms_enable && slot_clamp;

          assign lms_cbk_write[BASE+FIRST]  = reg_lms_enable && !lms_odd_pair_s1;
          assign lms_cbk_coef[BASE+FIRST]   = slot_result;
        end
      end
    end
  end

  // Register the clamp flags
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lms_lane_clamp[lane] = |lms_slot_clamp[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_clamp_s1 <= '0;
    end else begin
      lms_clamp_s1 <= lms_lane_clamp;
    end
  end

  assign lms_reg_clamp = lms_clamp_s1;

endmodule
