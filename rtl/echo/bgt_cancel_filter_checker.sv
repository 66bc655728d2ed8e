// Canceller filter checker

module bgt_cancel_filter_checker
  import bgt_pkg::*;
#(
    parameter  int TERMS    = EC_TAPS,
    parameter  int EST_W    = EC_EST_W,
    parameter  int S1_LEVEL = 0,
    parameter  int S2_LEVEL = 0,
    localparam int S1_COUNT = (TERMS + (1 << S1_LEVEL) - 1) >> S1_LEVEL,
    localparam int S2_COUNT = (TERMS + (1 << S2_LEVEL) - 1) >> S2_LEVEL
) (
    input logic clk,
    input logic rst_n,
    input pam_code_t [LANES-1:0][TERMS-1:0] hist_tree_code,
    input logic [TERMS-1:0][CANCEL_USED_W-1:0] cbk_flt_coef,
    input cancel_shift_t reg_flt_shift,
    input logic [LANES-1:0][EST_W-1:0] flt_dfe_estimate,
    input logic signed [CANCEL_USED_W+S1_LEVEL:0] tree_sum_s1[LANES][S1_COUNT],
    input logic signed [CANCEL_USED_W+S2_LEVEL:0] tree_sum_s2[LANES][S2_COUNT]
);

  localparam int S1_SPAN = 1 << S1_LEVEL;
  localparam int S2_SPAN = 1 << S2_LEVEL;
  localparam int USED_MAX = (1 << (CANCEL_USED_W - 1)) - 1;
  localparam int PRODUCT_MAX = CODE_MAX * USED_MAX;
  localparam int ROUND_SHIFT = 1 << (CANCEL_SHIFT_W - 1);

  // Scale a sum by 2**(shift + 4) and round it half up by 4 bits
  function automatic longint scale_round(longint sum, int shift);
    longint scaled;
    scaled = sum * (longint'(1) << (shift + ROUND_SHIFT));
    return (scaled + (longint'(1) << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
  endfunction

  // Both stage levels come from the filter through the bind
  if (S1_LEVEL < 1 || S2_LEVEL <= S1_LEVEL) begin : g_level_check
    $error("bgt_cancel_filter_checker: stage levels %0d and %0d", S1_LEVEL, S2_LEVEL);
  end

  longint product     [LANES] [   TERMS];
  longint s1_expected [LANES] [S1_COUNT];
  longint s2_expected [LANES] [S2_COUNT];
  longint sum_expected[LANES];
  int     coef_value  [TERMS];
  longint estimate    [LANES];
  longint rounded_sum [LANES];

  // Keep last cycle's references in registers, because $past() of a signal
  // declared in a generate block is stale in Verilator 5.052.
  longint s1_held     [LANES] [S1_COUNT];
  longint s2_held     [LANES] [S2_COUNT];
  longint sum_held    [LANES];
  int     shift_held;
  logic   edge_seen;

  // Skip the first edge after power-up. A reset that is already low then gives
  // no falling edge, so the flops take it only at that edge.
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Recompute every stage at full width
  always_comb begin
    for (int term = 0; term < TERMS; term++) begin
      coef_value[term] = int'($signed(cbk_flt_coef[term]));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      estimate[lane] = longint'($signed(flt_dfe_estimate[lane]));
      rounded_sum[lane] = scale_round(sum_held[lane], shift_held);
      for (int term = 0; term < TERMS; term++) begin
        product[lane][term] = longint'(hist_tree_code[lane][term]) * longint'(coef_value[term]);
      end
      for (int node = 0; node < S1_COUNT; node++) begin
        s1_expected[lane][node] = 0;
      end
      for (int term = 0; term < TERMS; term++) begin
        s1_expected[lane][term>>S1_LEVEL] += product[lane][term];
      end
      for (int node = 0; node < S2_COUNT; node++) begin
        s2_expected[lane][node] = 0;
      end
      for (int node = 0; node < S1_COUNT; node++) begin
        s2_expected[lane][node>>(S2_LEVEL-S1_LEVEL)] += longint'(tree_sum_s1[lane][node]);
      end
      sum_expected[lane] = 0;
      for (int node = 0; node < S2_COUNT; node++) begin
        sum_expected[lane] += longint'(tree_sum_s2[lane][node]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_held    <= '{default: '{default: 0}};
      s2_held    <= '{default: '{default: 0}};
      sum_held   <= '{default: 0};
      shift_held <= 0;
    end else begin
      s1_held    <= s1_expected;
      s2_held    <= s2_expected;
      sum_held   <= sum_expected;
      shift_held <= int'(reg_flt_shift);
    end
  end

  // Check the operands
  for (genvar term = 0; term < TERMS; term++) begin : g_term
    a_coef_range :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        coef_value[term] >= -USED_MAX && coef_value[term] <= USED_MAX);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      a_code_legal :
      assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
          int'(hist_tree_code[lane][term]) >= -CODE_MAX &&
          int'(hist_tree_code[lane][term]) <= CODE_MAX);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // Check the stage sums
    for (genvar node = 0; node < S1_COUNT; node++) begin : g_s1
      localparam int LEAVES = (TERMS - node * S1_SPAN < S1_SPAN) ? TERMS - node * S1_SPAN : S1_SPAN;

      a_s1_exact :
      assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
          longint'(tree_sum_s1[lane][node]) == s1_held[lane][node]);

      a_s1_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
          int'(tree_sum_s1[lane][node]) >= -LEAVES * PRODUCT_MAX &&
          int'(tree_sum_s1[lane][node]) <= LEAVES * PRODUCT_MAX);
    end

    for (genvar node = 0; node < S2_COUNT; node++) begin : g_s2
      localparam int LEAVES = (TERMS - node * S2_SPAN < S2_SPAN) ? TERMS - node * S2_SPAN : S2_SPAN;

      a_s2_exact :
      assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
          longint'(tree_sum_s2[lane][node]) == s2_held[lane][node]);

      a_s2_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
          int'(tree_sum_s2[lane][node]) >= -LEAVES * PRODUCT_MAX &&
          int'(tree_sum_s2[lane][node]) <= LEAVES * PRODUCT_MAX);
    end

    // Check the final sum and shift
    a_sum_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        sum_expected[lane] >= -longint'(TERMS * PRODUCT_MAX) &&
        sum_expected[lane] <= longint'(TERMS * PRODUCT_MAX));

    a_estimate_exact :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        estimate[lane] == rounded_sum[lane]);
  end

endmodule

bind bgt_cancel_filter bgt_cancel_filter_checker #(
    .TERMS   (TERMS),
    .EST_W   (EST_W),
    .S1_LEVEL(S1_LEVEL),
    .S2_LEVEL(S2_LEVEL)
) u_filter_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .hist_tree_code  (hist_tree_code),
    .cbk_flt_coef    (cbk_flt_coef),
    .reg_flt_shift   (reg_flt_shift),
    .flt_dfe_estimate(flt_dfe_estimate),
    .tree_sum_s1     (tree_sum_s1),
    .tree_sum_s2     (tree_sum_s2)
);
