// TX history checker

module bgt_txhist_checker
  import bgt_pkg::*;
#(
    parameter int HIST_DEPTH = TX_HIST_DEPTH
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic        [        LANES-1:0][CODE_W-1:0] pcs_txh_code,
    input logic        [SHAPER_MAIN_W-1:0]             reg_txh_shaper_main,
    input logic signed [SHAPER_POST_W-1:0]             reg_txh_shaper_post,
    input pam_code_t   [   HIST_DEPTH-1:0]             txh_cancel_hist,
    input dac_word_t   [        LANES-1:0]             txh_dac_word,
    input logic        [        LANES-1:0]             txh_reg_illegal
);

  localparam int DAC_BOUND = CODE_MAX * ((1 << SHAPER_MAIN_W) - 1) +
      CODE_MAX * (1 << (SHAPER_POST_W - 1));

  // Hold last cycle's expected values in registers that reset like the design.
  // $past() of a signal declared in a generate block is stale in Verilator 5.052.
  int        checked_code[     LANES];
  logic      illegal_code[     LANES];
  int        dac_expected[     LANES];
  int        checked_held[     LANES];
  logic      illegal_held[     LANES];
  int        dac_held    [     LANES];
  pam_code_t hist_held   [HIST_DEPTH];
  logic      edge_seen;

  // Skip the first edge after power-up. A reset that is already low then gives
  // no falling edge, so the flops take it only at that edge.
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Recompute the checked codes and the DAC words
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      checked_code[lane] = int'(pam_code_t'(pcs_txh_code[lane]));
      illegal_code[lane] = checked_code[lane] > CODE_MAX || checked_code[lane] < -CODE_MAX;
      if (illegal_code[lane]) begin
        checked_code[lane] = 0;
      end
      dac_expected[lane] = int'(reg_txh_shaper_main) * int'(txh_cancel_hist[LANES-1-lane]) +
          int'(reg_txh_shaper_post) * int'(txh_cancel_hist[LANES-lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_held <= '{default: 0};
      illegal_held <= '{default: 1'b0};
      dac_held     <= '{default: 0};
      hist_held    <= '{default: '0};
    end else begin
      checked_held <= checked_code;
      illegal_held <= illegal_code;
      dac_held     <= dac_expected;
      for (int j = 0; j < HIST_DEPTH; j++) begin
        hist_held[j] <= txh_cancel_hist[j];
      end
    end
  end

  // Check the history
  for (genvar j = 0; j < HIST_DEPTH; j++) begin : g_hist
    a_hist_legal :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        int'(txh_cancel_hist[j]) >= -CODE_MAX && int'(txh_cancel_hist[j]) <= CODE_MAX);

    if (j >= LANES) begin : g_shift
      a_hist_shift :
      assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
          txh_cancel_hist[j] == hist_held[j-LANES]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // Check the illegal-code flags and the newest entries
    a_illegal_flag :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        txh_reg_illegal[lane] == illegal_held[lane]);

    a_hist_head :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        int'(txh_cancel_hist[LANES-1-lane]) == checked_held[lane]);

    // Check the DAC words
    a_dac_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        int'(txh_dac_word[lane]) >= -DAC_BOUND && int'(txh_dac_word[lane]) <= DAC_BOUND);

    a_dac_value :
    assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
        int'(txh_dac_word[lane]) == dac_held[lane]);
  end

  // Check the reset state
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> txh_cancel_hist == '0 && txh_dac_word == '0 &&
      txh_reg_illegal == '0);

endmodule

bind bgt_tx_history bgt_txhist_checker #(
    .HIST_DEPTH(HIST_DEPTH)
) u_txhist_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .pcs_txh_code       (pcs_txh_code),
    .reg_txh_shaper_main(reg_txh_shaper_main),
    .reg_txh_shaper_post(reg_txh_shaper_post),
    .txh_cancel_hist    (txh_cancel_hist),
    .txh_dac_word       (txh_dac_word),
    .txh_reg_illegal    (txh_reg_illegal)
);
