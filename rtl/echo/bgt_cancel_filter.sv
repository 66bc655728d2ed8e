// Canceller filter

module bgt_cancel_filter
  import bgt_pkg::*;
#(
    parameter int FILTERS    = 1,
    parameter int TAPS       = EC_TAPS,
    parameter int HIST_DEPTH = TX_HIST_DEPTH,
    parameter int EST_W      = EC_EST_W
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window entries of each history are read.
    input  pam_code_t     [     FILTERS-1:0][   HIST_DEPTH-1:0] txh_flt_hist,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [FILTERS*TAPS-1:0][CANCEL_USED_W-1:0] cbk_flt_coef,
    input  cancel_shift_t                                       reg_flt_shift,
    output logic          [       LANES-1:0][        EST_W-1:0] flt_dfe_estimate
);

  localparam int TERMS = FILTERS * TAPS;
  localparam int PROD_W = CANCEL_USED_W + 1;
  localparam int LEVELS = $clog2(TERMS);
  localparam int TOP_W = PROD_W + LEVELS;
  localparam int SHIFT_MIN = -(1 << (CANCEL_SHIFT_W - 1));
  localparam int SHIFT_MAX = (1 << (CANCEL_SHIFT_W - 1)) - 1;

  // Round half up by adding ROUND_HALF >> (shift + 4) to the sum, shifting it
  // left by shift + 4 and dropping 4 bits. The bias is zero from shift 0 up,
  // where the estimate is exact.
  localparam int ROUND_DROP = -SHIFT_MIN;
  localparam int SCALED_W = EST_W + ROUND_DROP;
  localparam logic [ROUND_DROP-1:0] ROUND_HALF = ROUND_DROP'(1 << (ROUND_DROP - 1));

  // In the tap-read cycle q = n + CANCEL_TAP_READ_CYCLE, entry h[j] holds t[2q-1-j].
  // Tap k of symbol 2n + lane needs t[2n + lane - CANCEL_WINDOW_START - k], which
  // is therefore h[HIST_BASE - lane + k].
  localparam int HIST_BASE = LANES * CANCEL_TAP_READ_CYCLE - 1 + CANCEL_WINDOW_START;

  // Split the tree over the cycles from the tap read to the shift read. The last
  // cycle keeps at least one adder level ahead of the shift.
  localparam int TREE_STAGES = CANCEL_SHIFT_READ_CYCLE - CANCEL_TAP_READ_CYCLE;
  localparam int STAGE_LEVELS = 3;
  localparam int S1_LEVEL = STAGE_LEVELS;
  localparam int S2_LEVEL = (LEVELS - 1 < 2 * STAGE_LEVELS) ? LEVELS - 1 : 2 * STAGE_LEVELS;
  localparam int S1_W = PROD_W + S1_LEVEL;
  localparam int S2_W = PROD_W + S2_LEVEL;

  // Add the rounding bias to the last node of the first level after the
  // second stage register. It then costs no adder level of its own.
  localparam int ROUND_LEVEL = S2_LEVEL + 1;

  // Count the nodes of one tree level
  function automatic int level_count(int level);
    return (TERMS + (1 << level) - 1) >> level;
  endfunction

  localparam int S1_COUNT = level_count(S1_LEVEL);
  localparam int S2_COUNT = level_count(S2_LEVEL);

  // Check the build parameters
  if (HIST_BASE + TAPS > HIST_DEPTH) begin : g_depth_check
    $error("bgt_cancel_filter needs HIST_DEPTH of at least %0d", HIST_BASE + TAPS);
  end
  if (TREE_STAGES != 2) begin : g_stage_check
    $error("bgt_cancel_filter has two tree stages, the read cycles ask for %0d", TREE_STAGES);
  end
  if (S2_LEVEL <= S1_LEVEL) begin : g_terms_check
    $error("bgt_cancel_filter needs more than %0d terms", 1 << (S1_LEVEL + 1));
  end
  if (EST_W < TOP_W + SHIFT_MAX) begin : g_width_check
    $error("bgt_cancel_filter needs EST_W of at least %0d", TOP_W + SHIFT_MAX);
  end

  // A node at level L is at most 2**(L+1) - 1 LSBs short of its positive limit,
  // because a product is never above 2**(PROD_W-1) - 2.
  if ((1 << (ROUND_LEVEL + 1)) - 1 < int'(ROUND_HALF)) begin : g_bias_check
    $error("bgt_cancel_filter has no room for the rounding bias at level %0d", ROUND_LEVEL);
  end

  logic        [CANCEL_SHIFT_W-1:0] shift_offset;
  logic signed [      ROUND_DROP:0] round_bias;

  // Add 4 to the shift by flipping its sign bit
  assign shift_offset = {~reg_flt_shift[CANCEL_SHIFT_W-1], reg_flt_shift[CANCEL_SHIFT_W-2:0]};

  // Decode the rounding bias
  assign round_bias   = $signed({1'b0, ROUND_HALF >> shift_offset});

  pam_code_t   [LANES-1:0][TERMS-1:0]             hist_tree_code;
  logic        [TERMS-1:0][LANES-1:0][PROD_W-1:0] sel_tree_term;
  logic signed [ S1_W-1:0]                        tree_sum_s1     [LANES][S1_COUNT];
  logic signed [ S2_W-1:0]                        tree_sum_s2     [LANES][S2_COUNT];
  logic        [LANES-1:0][EST_W-1:0]             tree_estimate;
  logic        [LANES-1:0][EST_W-1:0]             flt_estimate_s3;

  // Pick the window codes, filter by filter
  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        assign hist_tree_code[lane][filter*TAPS+tap] = txh_flt_hist[filter][HIST_BASE-lane+tap];
      end
    end
  end

  // Select the products of both lanes, sharing the multiples of each tap
  for (genvar term = 0; term < TERMS; term++) begin : g_term
    pam_code_t [LANES-1:0] term_code;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign term_code[lane] = hist_tree_code[lane][term];
    end

    bgt_symbol_select #(
        .COEF_W(CANCEL_USED_W),
        .CODES (LANES)
    ) u_select (
        .coef_sel_value (cbk_flt_coef[term]),
        .code_sel_symbol(term_code),
        .sel_sum_term   (sel_tree_term[term])
    );
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar level = 0; level <= LEVELS; level++) begin : g_level
      localparam int WIDTH = PROD_W + level;

      logic signed [WIDTH-1:0] sum[level_count(level)];

      if (level == 0) begin : g_product

        // Take the products
        for (genvar term = 0; term < TERMS; term++) begin : g_term
          assign sum[term] = sel_tree_term[term][lane];
        end
      end else begin : g_add
        localparam int BELOW_COUNT = level_count(level - 1);

        logic signed [WIDTH-2:0] operand[BELOW_COUNT];

        // Take the level below from the adders or from a stage register
        if (level - 1 == S1_LEVEL) begin : g_from_s1
          assign operand = tree_sum_s1[lane];
        end else if (level - 1 == S2_LEVEL) begin : g_from_s2
          assign operand = tree_sum_s2[lane];
        end else begin : g_from_adders
          assign operand = g_level[level-1].sum;
        end

        // Add pairs and pass an odd last node up
        for (genvar node = 0; node < level_count(level); node++) begin : g_node
          localparam bit PAIRED = 2 * node + 1 < BELOW_COUNT;
          localparam bit BIASED = level == ROUND_LEVEL && node == level_count(level) - 1;

          if (PAIRED && BIASED) begin : g_pair_bias
            assign sum[node] = WIDTH'(operand[2*node]) + WIDTH'(operand[2*node+1]) +
                WIDTH'(round_bias);
          end else if (PAIRED) begin : g_pair
            assign sum[node] = WIDTH'(operand[2*node]) + WIDTH'(operand[2*node+1]);
          end else if (BIASED) begin : g_single_bias
            assign sum[node] = WIDTH'(operand[2*node]) + WIDTH'(round_bias);
          end else begin : g_single
            assign sum[node] = WIDTH'(operand[2*node]);
          end
        end
      end
    end

    // Register the stage sums
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int node = 0; node < S1_COUNT; node++) begin
          tree_sum_s1[lane][node] <= '0;
        end
        for (int node = 0; node < S2_COUNT; node++) begin
          tree_sum_s2[lane][node] <= '0;
        end
      end else begin
        tree_sum_s1[lane] <= g_level[S1_LEVEL].sum;
        tree_sum_s2[lane] <= g_level[S2_LEVEL].sum;
      end
    end

    // Scale the biased sum and drop the rounded bits
    logic signed [TOP_W-1:0] tree_top[1];
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SCALED_W-1:0] tree_scaled;
    /* verilator lint_on UNUSEDSIGNAL */

    assign tree_top = g_level[LEVELS].sum;
    assign tree_scaled = SCALED_W'(tree_top[0]) <<< shift_offset;
    assign tree_estimate[lane] = tree_scaled[SCALED_W-1:ROUND_DROP];
  end

  // Register the estimates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_estimate_s3 <= '0;
    end else begin
      flt_estimate_s3 <= tree_estimate;
    end
  end

  assign flt_dfe_estimate = flt_estimate_s3;

endmodule
