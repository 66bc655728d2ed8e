// Sequencer exponential average

module bgt_seq_average
  import bgt_pkg::*;
#(
    parameter int       SAMPLE_W    = SOFT_W,
    parameter int       SCALE_SHIFT = AVERAGE_FRAC,
    parameter average_t CLEAR_VALUE = '0
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic     [          LANES-1:0][SAMPLE_W-1:0] pair_avg_sample,
    input  logic     [AVERAGE_SHIFT_W-1:0]               reg_avg_shift,
    input  logic                                         seq_avg_enable,
    input  logic                                         seq_avg_clear,
    output average_t                                     avg_seq_value
);

  localparam int SQUARE_BITS = 2 * SAMPLE_W - 1;
  localparam int MAX_SHIFT = 2 ** AVERAGE_SHIFT_W - 1;
  localparam int FRACTION_W = 2 * MAX_SHIFT;
  localparam int TOTAL_W = FRACTION_W + AVERAGE_W;
  localparam int SCALED_W = SQUARE_BITS + SCALE_SHIFT;
  localparam int EVEN = 0;
  localparam int ODD = 1;

  typedef logic [TOTAL_W-1:0] total_t;

  logic [LANES-1:0][SCALED_W-1:0] sample_scaled;
  logic [AVERAGE_SHIFT_W-1:0] shift_left;
  logic [MAX_SHIFT-1:0] remainder_mask;
  logic [MAX_SHIFT-1:0] even_remainder;
  total_t sample_term;
  total_t average_term;
  total_t remainder_term;
  logic [FRACTION_W-1:0] fraction_unused;
  average_t average_next;

  if (SQUARE_BITS + SCALE_SHIFT > AVERAGE_W) begin : g_width_check
    $error(
        "bgt_seq_average: a scaled square of %0d bits does not fit the average",
        SQUARE_BITS + SCALE_SHIFT
    );
  end

  if (LANES != 2) begin : g_lane_check
    $error("bgt_seq_average: the joined update is written for two lanes, not %0d", LANES);
  end

  // Square and scale each sample
  // An element of the packed sample array is unsigned, so it is taken as signed before squaring.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_square
    logic signed [  SAMPLE_W-1:0] sample;
    logic signed [2*SAMPLE_W-1:0] square;

    assign sample = $signed(pair_avg_sample[lane]);
    assign square = sample * sample;
    assign sample_scaled[lane] = SCALED_W'(square) << SCALE_SHIFT;
  end

  // Apply both symbols in one sum
  // The even step A1 = A + floor((S0 - A) / 2**s) and the odd step A2 = A1 + floor((S1 - A1) / 2**s)
  // together give exactly A2 = floor((2**s S1 + m S0 + m**2 A - m r0) / 2**(2s)), with m = 2**s - 1
  // and r0 = (S0 - A) mod 2**s, the remainder that the even step drops. Scaled by
  // 2**(2 MAX_SHIFT - 2s), each term is a left shift and A2 is a fixed slice of one sum, so the
  // squares reach the register through one carry chain instead of three. The true sum lies in
  // 0 to 2**TOTAL_W - 1, so it is formed modulo 2**TOTAL_W.
  assign shift_left = ~reg_avg_shift;
  assign remainder_mask = ~(MAX_SHIFT'('1) << reg_avg_shift);
  assign even_remainder = (sample_scaled[EVEN][MAX_SHIFT-1:0] - avg_seq_value[MAX_SHIFT-1:0])
      & remainder_mask;

  assign sample_term = ((TOTAL_W'(sample_scaled[ODD]) << MAX_SHIFT) << shift_left)
      + ((TOTAL_W'(sample_scaled[EVEN]) << MAX_SHIFT) << shift_left)
      - (TOTAL_W'(sample_scaled[EVEN]) << (2 * shift_left));
  assign average_term = (TOTAL_W'(avg_seq_value) << FRACTION_W)
      - ((TOTAL_W'(avg_seq_value) << (MAX_SHIFT + 1)) << shift_left)
      + (TOTAL_W'(avg_seq_value) << (2 * shift_left));
  assign remainder_term = (TOTAL_W'(even_remainder) << (2 * shift_left))
      - ((TOTAL_W'(even_remainder) << MAX_SHIFT) << shift_left);

  assign {average_next, fraction_unused} = sample_term + average_term + remainder_term;

  // Hold the average
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_seq_value <= CLEAR_VALUE;
    end else if (seq_avg_clear) begin
      avg_seq_value <= CLEAR_VALUE;
    end else if (seq_avg_enable) begin
      avg_seq_value <= average_next;
    end
  end

endmodule
