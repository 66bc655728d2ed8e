// Sequencer polarity average

module bgt_seq_polarity
  import bgt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  adc_sample_t [  LANES:0] pair_pol_sample,
    input  pam_code_t   [LANES-1:0] pair_pol_decision,
    input  logic                    seq_pol_enable,
    input  logic                    seq_pol_clear,
    output polarity_t               pol_seq_value
);

  localparam int DIFF_W = POLARITY_W + 1;

  typedef logic signed [POLARITY_SUM_W-1:0] sample_sum_t;
  typedef logic signed [POLARITY_PRODUCT_W-1:0] product_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  product_t [LANES-1:0] lane_product;
  diff_t [LANES-1:0] lane_step;
  diff_t [LANES-1:0] step_total;
  polarity_t average_next;

  // Weight the two samples of each symbol by its decision
  // Symbol 2n + l takes the samples x[2n + l] and x[2n + l + 1].
  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    adc_sample_t sample_cursor;
    adc_sample_t sample_after;
    pam_code_t   decision;
    sample_sum_t sample_sum;

    assign sample_cursor = pair_pol_sample[lane];
    assign sample_after = pair_pol_sample[lane+1];
    assign decision = pair_pol_decision[lane];
    assign sample_sum = sample_cursor + sample_after;
    assign lane_product[lane] = sample_sum * decision;
  end

  // Apply the symbols in order, even lane first
  // As in the squared averages, each symbol's difference is taken from the held average less the
  // steps of the symbols before it. Every stage is a weighted mean of two values within the range
  // of the scaled product, so the sum needs no clamp.
  assign step_total[0] = '0;

  for (genvar lane = 1; lane < LANES; lane++) begin : g_total
    assign step_total[lane] = step_total[lane-1] + lane_step[lane-1];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_stage
    diff_t gap;
    diff_t difference;

    assign gap = (diff_t'(lane_product[lane]) <<< POLARITY_FRAC) - diff_t'(pol_seq_value);
    assign difference = gap - step_total[lane];
    assign lane_step[lane] = difference >>> POLARITY_SHIFT;
  end

  assign average_next = pol_seq_value + POLARITY_W'(step_total[LANES-1] + lane_step[LANES-1]);

  // Hold the average
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_seq_value <= '0;
    end else if (seq_pol_clear) begin
      pol_seq_value <= '0;
    end else if (seq_pol_enable) begin
      pol_seq_value <= average_next;
    end
  end

endmodule
