// Canceller sum rounding and saturation

module bgt_dfe_round_sat
  import bgt_pkg::*;
(
    input  logic signed  [SUM_W-1:0] sum_rnd_value,
    output soft_symbol_t             rnd_sum_soft,
    output logic                     rnd_sum_sat
);

  localparam int ROUND_W = SUM_W - SUM_EXTRA_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'(1 << (SUM_EXTRA_FRAC - 1));

  // The bits below the rounding point are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] biased;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROUND_W-1:0] rounded;
  logic [ROUND_W-SOFT_W:0] rounded_top;
  logic sign;

  // Round half up
  assign biased = sum_rnd_value + ROUND_BIAS;
  assign rounded = biased[SUM_W-1:SUM_EXTRA_FRAC];

  // Saturate to the soft symbol width
  assign rounded_top = rounded[ROUND_W-1:SOFT_W-1];
  assign sign = rounded[ROUND_W-1];
  assign rnd_sum_sat = !((&rounded_top) || !(|rounded_top));
  assign rnd_sum_soft = rnd_sum_sat ? {sign, {(SOFT_W - 1) {!sign}}} : rounded[SOFT_W-1:0];

endmodule
