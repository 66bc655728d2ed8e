// DFE, slicer and canceller sum

module bgt_dfe_slicer
  import bgt_pkg::*;
#(
    int TAPS = DFE_TAPS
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
    output logic           [      LANES-1:0] dfe_reg_sat
);

  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam int LEVELS = 5;
  localparam int LEVEL_LOW = -2;
  localparam int TERM_W = DFE_USED_W + 1;
  localparam int EARLY_W = TERM_W + $clog2(TAPS);
  localparam int HELD_PAIRS = (TAPS - 1) / 2;
  localparam int OLDER_PAIRS = HELD_PAIRS - 1;
  localparam int EARLY_DECISIONS = LANES * HELD_PAIRS;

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

  // Coefficients and decision history
  logic [TAPS-1:0][DFE_USED_W-1:0] coef_used;
  pam_code_t [LANES-1:0] decision_s2;
  pam_code_t [OLDER_PAIRS-1:0][LANES-1:0] decision_older_s3;
  pam_code_t [EARLY_DECISIONS-1:0] early_decision;

  // Early stage
  sum_t [LANES-1:0] sum_cancel;
  early_t [LANES-1:0] sum_dfe_early;
  sum_t [LANES-1:0] sum_cancel_s1;
  sum_t [LANES-1:0] sum_early_s1;

  // Loop stage
  term_t late_even_tap2;
  term_t late_odd_tap2;
  term_t late_odd_tap3;
  sum_t [LANES-1:0] sum_loop;
  term_t [LEVELS-1:0] first_term;
  candidate_t [LANES-1:0][LEVELS-1:0] candidate;
  candidate_t [LANES-1:0] chosen;
  soft_symbol_t [LANES-1:0] residual;
  logic [LANES-1:0] residual_sat_unused;

  // Form the product of a tap and a decision by symbol select
  function automatic term_t select_term(logic signed [DFE_USED_W-1:0] coef, pam_code_t code);
    term_t single;
    single = TERM_W'(coef);
    case (code)
      3'sd1:   return single;
      -3'sd1:  return -single;
      3'sd2:   return single <<< 1;
      -3'sd2:  return -(single <<< 1);
      default: return '0;
    endcase
  endfunction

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

  bgt_dfe_coef_bank #(
      .TAPS(TAPS)
  ) u_coef_bank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_bank_coef_req   (reg_dfe_coef_req),
      .lms_bank_coef_update('0),
      .lms_bank_coef_value ('0),
      .bank_dfe_coef_used  (coef_used),
      .bank_reg_coef_rdata (dfe_reg_coef_rdata)
  );

  // Flatten the held decisions, newest first
  for (genvar p = 0; p < HELD_PAIRS; p++) begin : g_held
    if (p == 0) begin : g_loop_pair
      assign early_decision[0] = decision_s2[ODD];
      assign early_decision[1] = decision_s2[EVEN];
    end else begin : g_older_pair
      assign early_decision[2*p]   = decision_older_s3[p-1][ODD];
      assign early_decision[2*p+1] = decision_older_s3[p-1][EVEN];
    end
  end

  // Sum the canceller estimates
  for (genvar l = 0; l < LANES; l++) begin : g_cancel
    assign sum_cancel[l] = (SUM_W'(ffe_dfe_out[l]) <<< SUM_EXTRA_FRAC) -
        SUM_W'(ec_dfe_estimate[l]) - SUM_W'(nx_dfe_estimate[l]);
  end

  // Sum the DFE terms whose decisions are already held
  always_comb begin
    sum_dfe_early[EVEN] = '0;
    for (int k = 3; k <= TAPS; k++) begin
      sum_dfe_early[EVEN] += EARLY_W'(select_term(coef_used[k-1], early_decision[k-3]));
    end
    sum_dfe_early[ODD] = '0;
    for (int k = 4; k <= TAPS; k++) begin
      sum_dfe_early[ODD] += EARLY_W'(select_term(coef_used[k-1], early_decision[k-4]));
    end
  end

  // Register the early part of the sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_cancel_s1 <= '0;
      sum_early_s1  <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        sum_cancel_s1[l] <= sum_cancel[l];
        sum_early_s1[l]  <= sum_cancel[l] - SUM_W'(sum_dfe_early[l]);
      end
    end
  end

  // Add the late terms from the decision register
  assign late_even_tap2 = select_term(coef_used[1], decision_s2[EVEN]);
  assign late_odd_tap2  = select_term(coef_used[1], decision_s2[ODD]);
  assign late_odd_tap3  = select_term(coef_used[2], decision_s2[EVEN]);
  assign sum_loop[EVEN] = sum_early_s1[EVEN] - SUM_W'(late_even_tap2);
  assign sum_loop[ODD]  = sum_early_s1[ODD] - SUM_W'(late_odd_tap2) - SUM_W'(late_odd_tap3);

  // Form the first tap term of every level
  for (genvar j = 0; j < LEVELS; j++) begin : g_level
    assign first_term[j] = select_term(coef_used[0], pam_code_t'(j + LEVEL_LOW));
  end

  // Build the five candidates of each symbol
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar j = 0; j < LEVELS; j++) begin : g_candidate
      bgt_dfe_candidate #(
          .TERM_W(TERM_W)
      ) u_candidate (
          .dfe_cand_sum       (sum_loop[l]),
          .dfe_cand_first_term(first_term[j]),
          .dfe_cand_training  (reg_dfe_training),
          .cand_dfe_soft      (candidate[l][j].symbol),
          .cand_dfe_decision  (candidate[l][j].decision),
          .cand_dfe_error     (candidate[l][j].error),
          .cand_dfe_sat       (candidate[l][j].sat)
      );
    end
  end

  // Resolve the first tap, even symbol first. Only the odd selection may follow the even
  // one, because both together close the loop in one cycle.
  assign chosen[EVEN] = select_candidate(candidate[EVEN], decision_s2[ODD]);
  assign chosen[ODD]  = select_candidate(candidate[ODD], chosen[EVEN].decision);

  // Round the residual
  for (genvar l = 0; l < LANES; l++) begin : g_residual
    bgt_dfe_round_sat u_round_sat (
        .sum_rnd_value(sum_cancel_s1[l]),
        .rnd_sum_soft (residual[l]),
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
        decision_s2[l] <= chosen[l].decision;
        dfe_dsk_soft[l] <= chosen[l].symbol;
        dfe_lms_error[l] <= chosen[l].error;
        dfe_lms_residual[l] <= residual[l];
        dfe_reg_sat[l] <= chosen[l].sat;
      end
    end
  end

  assign dfe_dsk_decision = decision_s2;

  // Shift the older decisions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_older_s3 <= '0;
    end else begin
      decision_older_s3[0] <= decision_s2;
      for (int p = 1; p < OLDER_PAIRS; p++) begin
        decision_older_s3[p] <= decision_older_s3[p-1];
      end
    end
  end

endmodule
