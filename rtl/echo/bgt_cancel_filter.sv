// Canceller filter

module bgt_cancel_filter
  import bgt_pkg::*;
#(
    parameter int TERMS = EC_TAPS,
    parameter int EST_W = EC_EST_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  pam_code_t     [LANES-1:0][        TERMS-1:0] hist_flt_code,
    input  logic          [TERMS-1:0][CANCEL_USED_W-1:0] cbk_flt_coef,
    input  cancel_shift_t                                reg_flt_shift,
    output logic          [LANES-1:0][        EST_W-1:0] flt_dfe_estimate
);

  localparam int PROD_W = CANCEL_USED_W + 1;
  localparam int LEVELS = $clog2(TERMS);
  localparam int SHIFT_MAX = (1 << CANCEL_SHIFT_W) - 1;

  // Register after three adder levels in the tap-read cycle and after three more
  // in the next, which leaves at least one level and the shift for the third.
  localparam int S1_LEVEL = 3;
  localparam int S2_LEVEL = (LEVELS > S1_LEVEL + 3) ? S1_LEVEL + 3 : LEVELS - 1;
  localparam int S1_W = PROD_W + S1_LEVEL;
  localparam int S2_W = PROD_W + S2_LEVEL;

  // Count the nodes of one tree level
  function automatic int level_count(int level);
    return (TERMS + (1 << level) - 1) >> level;
  endfunction

  localparam int S1_COUNT = level_count(S1_LEVEL);
  localparam int S2_COUNT = level_count(S2_LEVEL);

  if (S2_LEVEL <= S1_LEVEL) begin : g_terms_check
    $error("bgt_cancel_filter needs more than %0d terms", 1 << (S1_LEVEL + 1));
  end
  if (EST_W < PROD_W + LEVELS + SHIFT_MAX) begin : g_width_check
    $error("bgt_cancel_filter needs EST_W of at least %0d", PROD_W + LEVELS + SHIFT_MAX);
  end

  logic signed [ S1_W-1:0]            tree_sum_s1   [LANES][S1_COUNT];
  logic signed [ S2_W-1:0]            tree_sum_s2   [LANES][S2_COUNT];
  logic        [LANES-1:0][EST_W-1:0] estimate_next;
  logic        [LANES-1:0][EST_W-1:0] estimate_s3;

  // Multiply a coefficient by a PAM5 code
  function automatic logic signed [PROD_W-1:0] select_product(
      pam_code_t code, logic signed [CANCEL_USED_W-1:0] coef);
    logic signed [PROD_W-1:0] single;
    single = PROD_W'(coef);
    case (code)
      3'sd1:   return single;
      3'sd2:   return single <<< 1;
      -3'sd1:  return -single;
      -3'sd2:  return -(single <<< 1);
      default: return '0;
    endcase
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar level = 0; level <= LEVELS; level++) begin : g_level
      localparam int WIDTH = PROD_W + level;

      logic signed [WIDTH-1:0] sum[level_count(level)];

      if (level == 0) begin : g_product

        // Select the products
        for (genvar term = 0; term < TERMS; term++) begin : g_term
          assign sum[term] = select_product(hist_flt_code[lane][term], cbk_flt_coef[term]);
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

        // Add pairs, passing an odd last node up unchanged
        for (genvar node = 0; node < level_count(level); node++) begin : g_node
          if (2 * node + 1 < BELOW_COUNT) begin : g_pair
            assign sum[node] = WIDTH'(operand[2*node]) + WIDTH'(operand[2*node+1]);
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

    // Apply the output shift
    logic signed [PROD_W+LEVELS-1:0] tree_top[1];

    assign tree_top = g_level[LEVELS].sum;
    assign estimate_next[lane] = EST_W'(tree_top[0]) << reg_flt_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_s3 <= '0;
    end else begin
      estimate_s3 <= estimate_next;
    end
  end

  assign flt_dfe_estimate = estimate_s3;

endmodule

