// DFE lookahead candidate

module bgt_dfe_candidate
  import bgt_pkg::*;
#(
    parameter int TERM_W = DFE_USED_W + 1
) (
    input  logic signed   [ SUM_W-1:0] dfe_cand_sum,
    input  logic signed   [TERM_W-1:0] dfe_cand_first_term,
    input  logic                       dfe_cand_training,
    output soft_symbol_t               cand_dfe_soft,
    output pam_code_t                  cand_dfe_decision,
    output slicer_error_t              cand_dfe_error,
    output logic                       cand_dfe_sat
);

  logic signed [SUM_W-1:0] candidate_value;

  // Remove the first tap for this candidate level
  assign candidate_value = dfe_cand_sum - SUM_W'(dfe_cand_first_term);

  bgt_dfe_round_sat u_round_sat (
      .sum_rnd_value(candidate_value),
      .rnd_sum_soft (cand_dfe_soft),
      .rnd_sum_sat  (cand_dfe_sat)
  );

  bgt_dfe_slice u_slice (
      .dfe_slice_soft    (cand_dfe_soft),
      .dfe_slice_training(dfe_cand_training),
      .slice_dfe_decision(cand_dfe_decision)
  );

  // Form the slicer error
  assign cand_dfe_error = ERR_W'(cand_dfe_soft) - (ERR_W'(cand_dfe_decision) <<< SOFT_FRAC);

endmodule
