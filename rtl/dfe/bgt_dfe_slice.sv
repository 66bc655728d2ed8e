// PAM5 and training slicer

module bgt_dfe_slice
  import bgt_pkg::*;
(
    input  soft_symbol_t dfe_slice_soft,
    input  logic         dfe_slice_training,
    output pam_code_t    slice_dfe_decision
);

  localparam soft_symbol_t PAM5_OUTER = soft_symbol_t'(SOFT_LEVEL + SOFT_LEVEL / 2);
  localparam soft_symbol_t PAM5_INNER = soft_symbol_t'(SOFT_LEVEL / 2);
  localparam soft_symbol_t TRAINING_EDGE = soft_symbol_t'(SOFT_LEVEL);

  logic pam5_above_outer;
  logic pam5_above_inner;
  logic pam5_above_lower_inner;
  logic pam5_above_lower_outer;
  logic training_above_upper;
  logic training_above_lower;

  // Compare against every threshold, ties go up
  assign pam5_above_outer = (dfe_slice_soft >= PAM5_OUTER);
  assign pam5_above_inner = (dfe_slice_soft >= PAM5_INNER);
  assign pam5_above_lower_inner = (dfe_slice_soft >= -PAM5_INNER);
  assign pam5_above_lower_outer = (dfe_slice_soft >= -PAM5_OUTER);
  assign training_above_upper = (dfe_slice_soft >= TRAINING_EDGE);
  assign training_above_lower = (dfe_slice_soft >= -TRAINING_EDGE);

  // Pick the level
  always_comb begin
    if (dfe_slice_training) begin
      if (training_above_upper) begin
        slice_dfe_decision = 3'sd2;
      end else if (training_above_lower) begin
        slice_dfe_decision = 3'sd0;
      end else begin
        slice_dfe_decision = -3'sd2;
      end
    end else begin
      if (pam5_above_outer) begin
        slice_dfe_decision = 3'sd2;
      end else if (pam5_above_inner) begin
        slice_dfe_decision = 3'sd1;
      end else if (pam5_above_lower_inner) begin
        slice_dfe_decision = 3'sd0;
      end else if (pam5_above_lower_outer) begin
        slice_dfe_decision = -3'sd1;
      end else begin
        slice_dfe_decision = -3'sd2;
      end
    end
  end

endmodule
