// DFE, slicer and canceller sum

module bgt_dfe_slicer
  import bgt_pkg::*;
#(
    parameter int TAPS = DFE_TAPS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  ffe_out_t       [      LANES-1:0] ffe_dfe_out,
    input  ec_estimate_t   [      LANES-1:0] ec_dfe_estimate,
    input  next_estimate_t [      LANES-1:0] nx_dfe_estimate,
    input  logic                             reg_dfe_training,
    input  coef_req_t                        reg_dfe_coef_req,
    output logic           [COEF_DATA_W-1:0] dfe_reg_coef_rdata,
    output soft_symbol_t   [      LANES-1:0] dfe_dsk_soft,
    output pam_code_t      [      LANES-1:0] dfe_dsk_decision,
    output slicer_error_t  [      LANES-1:0] dfe_lms_error,
    output soft_symbol_t   [      LANES-1:0] dfe_lms_residual,
    output dfe_tap_t                         dfe_tr_first_tap,
    output logic           [      LANES-1:0] dfe_reg_sat,
    input  logic                             reg_dfe_adapt_enable,
    input  step_t                            reg_dfe_adapt_step,
    output logic           [      LANES-1:0] dfe_reg_clamp,
    input  logic                             seq_dfe_reinit
);

  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam int LEVELS = 5;
  localparam int LEVEL_LOW = -2;
  localparam int TERM_W = DFE_USED_W + 1;
  localparam int EARLY_W = TERM_W + $clog2(TAPS);

  // Stages of the decision history, counted from the unit inputs. The updates read the oldest
  // decisions of the early sum two cycles later, so the history is two stages deeper.
  localparam int LOOP_STAGE = DFE_LOOP_READ_CYCLE - DFE_EARLY_READ_CYCLE + 1;
  localparam int HELD_PAIRS = (TAPS - 1) / 2;
  localparam int HELD_DECISIONS = LANES * HELD_PAIRS;
  localparam int REGRESSOR_PAIRS = (TAPS + 1) / 2;
  localparam int OLDEST_STAGE = LOOP_STAGE + REGRESSOR_PAIRS;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [EARLY_W-1:0] early_t;
  typedef logic signed [TERM_W-1:0] term_t;

  typedef struct packed {
    logic          sat;
    slicer_error_t error;
    soft_symbol_t  symbol;
    pam_code_t     decision;
  } candidate_t;

  if (TAPS < 5 || LANES != 2) begin : g_unsupported
    $error("bgt_dfe_slicer needs two lanes and at least five taps");
  end

  if (DFE_LOOP_READ_CYCLE != DFE_EARLY_READ_CYCLE + 1) begin : g_unsupported_timing
    $error("bgt_dfe_slicer closes the loop in the cycle after the early sum");
  end

  if (LMS_UPDATE_CYCLE != DFE_LOOP_READ_CYCLE + 1) begin : g_unsupported_update
    $error("bgt_dfe_slicer updates the taps in the cycle after the loop");
  end

  // Coefficients and decision history
  logic [TAPS-1:0][DFE_COEF_W-1:0] bank_lms_coef_stored;
  logic [TAPS-1:0][DFE_USED_W-1:0] bank_dfe_coef_used;
  logic [TAPS-1:0] lms_bank_coef_update;
  logic [TAPS-1:0][DFE_COEF_W-1:0] lms_bank_coef_value;
  pam_code_t [TAPS:0] decision_history_s2;
  logic [TAPS:1][DFE_USED_W-1:0] tap_used;
  pam_code_t [LANES-1:0] decision_s2;
  pam_code_t [OLDEST_STAGE:LOOP_STAGE+1][LANES-1:0] decision_by_stage;
  pam_code_t [HELD_DECISIONS-1:0] held_decision;
  logic [COEF_DATA_W-1:0] bank_reg_read_value;
  logic [COEF_DATA_W-1:0] dfe_reg_rdata_s1;
  logic reg_request_unused;
  term_t [TAPS:2][LANES-1:0] tap_term;

  // Early sum
  sum_t [LANES-1:0] cancel_sum_s0;
  early_t [LANES-1:0] early_dfe_sum_s0;
  sum_t [LANES-1:0] cancel_sum_s1;
  sum_t [LANES-1:0] early_sum_s1;

  // Loop
  term_t late_tap2_even_s1;
  term_t late_tap2_odd_s1;
  term_t late_tap3_odd_s1;
  sum_t [LANES-1:0] loop_sum_s1;
  pam_code_t [LEVELS-1:0] level_code;
  term_t [LEVELS-1:0] level_term_s1;
  candidate_t [LANES-1:0][LEVELS-1:0] candidate_s1;
  candidate_t [LANES-1:0] selected_s1;
  soft_symbol_t [LANES-1:0] residual_s1;
  logic [LANES-1:0] residual_sat_unused;

  // Pick the candidate of the level given by a decision
  function automatic candidate_t select_candidate(candidate_t [LEVELS-1:0] set, pam_code_t code);
    case (code)
      -3'sd2:  return set[0];
      -3'sd1:  return set[1];
      3'sd1:   return set[3];
      3'sd2:   return set[4];
      default: return set[2];
    endcase
  endfunction

  // Ignore the address fields. The pair wrapper matches the unit and pair, and the register
  // block refuses a DFE filter other than 0.
  assign reg_request_unused = ^{
      reg_dfe_coef_req.unit, reg_dfe_coef_req.pair, reg_dfe_coef_req.filter
  };

  // Store the taps
  bgt_coef_bank #(
      .TAPS    (TAPS),
      .COEF_W  (DFE_COEF_W),
      .USED_W  (DFE_USED_W),
      .SIGNED  (1'b1),
      .COEF_MAX(longint'(DFE_COEF_MAX))
  ) u_coef_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_bank_load  (reg_dfe_coef_req.load),
      .reg_bank_tap   (reg_dfe_coef_req.tap),
      .reg_bank_data  (reg_dfe_coef_req.data),
      .seq_bank_reinit(seq_dfe_reinit),
      .seq_bank_init  ('0),
      .lms_bank_update(lms_bank_coef_update),
      .lms_bank_value (lms_bank_coef_value),
      .bank_lms_stored(bank_lms_coef_stored),
      .bank_used      (bank_dfe_coef_used),
      .bank_read_value(bank_reg_read_value)
  );

  // Hold the read value until the next read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_reg_rdata_s1 <= '0;
    end else if (reg_dfe_coef_req.read) begin
      dfe_reg_rdata_s1 <= bank_reg_read_value;
    end
  end

  assign dfe_reg_coef_rdata = dfe_reg_rdata_s1;

  // Number the taps from 1
  assign tap_used = bank_dfe_coef_used;

  // Share the first tap with the timing detector
  // It is the flop output, so the detector of cycle c sees every update written up to the end
  // of cycle c - 1, the same value that the LMS update of that cycle reads.
  assign dfe_tr_first_tap = tap_used[1];

  // Flatten the held decisions, newest first
  assign held_decision[0] = decision_s2[ODD];
  assign held_decision[1] = decision_s2[EVEN];
  for (genvar p = 1; p < HELD_PAIRS; p++) begin : g_held
    assign held_decision[LANES*p]   = decision_by_stage[LOOP_STAGE+p][ODD];
    assign held_decision[LANES*p+1] = decision_by_stage[LOOP_STAGE+p][EVEN];
  end

  // Sum the canceller estimates
  for (genvar l = 0; l < LANES; l++) begin : g_cancel
    assign cancel_sum_s0[l] = (SUM_W'(ffe_dfe_out[l]) <<< SUM_EXTRA_FRAC) -
        SUM_W'(ec_dfe_estimate[l]) - SUM_W'(nx_dfe_estimate[l]);
  end

  // Select the terms of each tap from d[2] on, sharing its multiples between both symbols. Lane l
  // takes a[2n + l - k] from the decision register in the loop cycle when that decision is one
  // of the previous pair, and from the held decisions of the early sum otherwise. While pair n is
  // at the inputs, decision_s2 holds pair n - 2, so the even symbol starts at d[3] and the odd
  // symbol at d[4].
  for (genvar k = 2; k <= TAPS; k++) begin : g_tap_term
    pam_code_t [LANES-1:0] tap_code;

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam int FIRST_TAP = LANES * LOOP_STAGE - 1 + l;

      if (k - l == 1) begin : g_late_odd
        assign tap_code[l] = decision_s2[ODD];
      end else if (k - l == 2) begin : g_late_even
        assign tap_code[l] = decision_s2[EVEN];
      end else begin : g_early
        assign tap_code[l] = held_decision[k-FIRST_TAP];
      end
    end

    bgt_symbol_select #(
        .COEF_W(DFE_USED_W),
        .CODES (LANES)
    ) u_select (
        .coef_sel_value (tap_used[k]),
        .code_sel_symbol(tap_code),
        .sel_sum_term   (tap_term[k])
    );
  end

  // Sum the DFE terms whose decisions are held
  for (genvar l = 0; l < LANES; l++) begin : g_early
    localparam int FIRST_TAP = LANES * LOOP_STAGE - 1 + l;
    early_t tap_sum;

    always_comb begin
      tap_sum = '0;
      for (int k = FIRST_TAP; k <= TAPS; k++) begin
        tap_sum += EARLY_W'(tap_term[k][l]);
      end
    end

    assign early_dfe_sum_s0[l] = tap_sum;
  end

  // Register the early part of the sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_sum_s1 <= '0;
      early_sum_s1  <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        cancel_sum_s1[l] <= cancel_sum_s0[l];
        early_sum_s1[l]  <= cancel_sum_s0[l] - SUM_W'(early_dfe_sum_s0[l]);
      end
    end
  end

  // Subtract the late terms of the previous pair
  assign late_tap2_even_s1 = tap_term[2][EVEN];
  assign late_tap2_odd_s1 = tap_term[2][ODD];
  assign late_tap3_odd_s1 = tap_term[3][ODD];
  assign loop_sum_s1[EVEN] = early_sum_s1[EVEN] - SUM_W'(late_tap2_even_s1);
  assign loop_sum_s1[ODD] = early_sum_s1[ODD] - SUM_W'(late_tap2_odd_s1) - SUM_W'(late_tap3_odd_s1);

  // Weight each level by the first tap
  for (genvar j = 0; j < LEVELS; j++) begin : g_level
    assign level_code[j] = pam_code_t'(j + LEVEL_LOW);
  end

  bgt_symbol_select #(
      .COEF_W(DFE_USED_W),
      .CODES (LEVELS)
  ) u_level_select (
      .coef_sel_value (tap_used[1]),
      .code_sel_symbol(level_code),
      .sel_sum_term   (level_term_s1)
  );

  // Build the five candidates of each symbol
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar j = 0; j < LEVELS; j++) begin : g_candidate
      bgt_dfe_candidate #(
          .TERM_W(TERM_W)
      ) u_candidate (
          .dfe_cand_sum       (loop_sum_s1[l]),
          .dfe_cand_first_term(level_term_s1[j]),
          .dfe_cand_training  (reg_dfe_training),
          .cand_dfe_soft      (candidate_s1[l][j].symbol),
          .cand_dfe_decision  (candidate_s1[l][j].decision),
          .cand_dfe_error     (candidate_s1[l][j].error),
          .cand_dfe_sat       (candidate_s1[l][j].sat)
      );
    end
  end

  // Resolve the first tap, even symbol first. Only the odd selection may follow the even
  // one, because both together close the loop in one cycle.
  assign selected_s1[EVEN] = select_candidate(candidate_s1[EVEN], decision_s2[ODD]);
  assign selected_s1[ODD]  = select_candidate(candidate_s1[ODD], selected_s1[EVEN].decision);

  // Round the residual
  for (genvar l = 0; l < LANES; l++) begin : g_residual
    bgt_dfe_round_sat u_round_sat (
        .sum_rnd_value(cancel_sum_s1[l]),
        .rnd_sum_soft (residual_s1[l]),
        .rnd_sum_sat  (residual_sat_unused[l])
    );
  end

  // Register the symbol outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_s2 <= '0;
      dfe_dsk_soft <= '0;
      dfe_lms_error <= '0;
      dfe_lms_residual <= '0;
      dfe_reg_sat <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        decision_s2[l] <= selected_s1[l].decision;
        dfe_dsk_soft[l] <= selected_s1[l].symbol;
        dfe_lms_error[l] <= selected_s1[l].error;
        dfe_lms_residual[l] <= residual_s1[l];
        dfe_reg_sat[l] <= selected_s1[l].sat;
      end
    end
  end

  assign dfe_dsk_decision = decision_s2;

  // Flatten the regressors of the updates, a[2n-i] in entry i while pair n is at the outputs
  assign decision_history_s2[0] = decision_s2[EVEN];
  for (genvar p = 1; p <= REGRESSOR_PAIRS; p++) begin : g_history
    assign decision_history_s2[LANES*p-1] = decision_by_stage[LOOP_STAGE+p][ODD];
    if (LANES * p <= TAPS) begin : g_even
      assign decision_history_s2[LANES*p] = decision_by_stage[LOOP_STAGE+p][EVEN];
    end
  end

  // Adapt the taps from the registered errors
  bgt_dfe_lms #(
      .TAPS(TAPS)
  ) u_lms (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_lms_enable      (reg_dfe_adapt_enable),
      .reg_lms_step        (reg_dfe_adapt_step),
      .dfe_lms_error_s2    (dfe_lms_error),
      .dfe_lms_history_s2  (decision_history_s2),
      .bank_lms_coef_stored(bank_lms_coef_stored),
      .lms_bank_coef_update(lms_bank_coef_update),
      .lms_bank_coef_value (lms_bank_coef_value),
      .lms_reg_clamp       (dfe_reg_clamp)
  );

  // Shift the held decisions one stage per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_by_stage <= '0;
    end else begin
      decision_by_stage[LOOP_STAGE+1] <= decision_s2;
      for (int s = LOOP_STAGE + 2; s <= OLDEST_STAGE; s++) begin
        decision_by_stage[s] <= decision_by_stage[s-1];
      end
    end
  end

endmodule
