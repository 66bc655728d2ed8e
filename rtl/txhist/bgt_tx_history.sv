// TX history and shaper

module bgt_tx_history
  import bgt_pkg::*;
#(
    parameter int HIST_DEPTH = TX_HIST_DEPTH
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [        LANES-1:0][CODE_W-1:0] pcs_txh_code,
    input  logic        [SHAPER_MAIN_W-1:0]             reg_txh_shaper_main,
    input  logic signed [SHAPER_POST_W-1:0]             reg_txh_shaper_post,
    output pam_code_t   [   HIST_DEPTH-1:0]             txh_cancel_hist,
    output dac_word_t   [        LANES-1:0]             txh_dac_word,
    output logic        [        LANES-1:0]             txh_reg_illegal
);

  localparam int TAP_W = SHAPER_MAIN_W + 1;
  localparam pam_code_t CODE_LIMIT = pam_code_t'(CODE_MAX);

  // The shaper reads h[2] in the cycle after the codes arrive
  if (HIST_DEPTH < LANES + 1) begin : g_depth_check
    $error("bgt_tx_history needs HIST_DEPTH of at least %0d", LANES + 1);
  end

  typedef logic signed [TAP_W-1:0] shaper_tap_t;

  pam_code_t   [     LANES-1:0] pcs_txh_checked;
  logic        [     LANES-1:0] pcs_txh_illegal;
  pam_code_t   [HIST_DEPTH-1:0] txh_hist_s1;
  logic        [     LANES-1:0] txh_illegal_s1;
  shaper_tap_t                  reg_txh_main_tap;
  shaper_tap_t                  reg_txh_post_tap;
  dac_word_t   [     LANES-1:0] hist_dac_word;
  dac_word_t   [     LANES-1:0] txh_dac_word_s2;

  // Multiply a tap by a PAM5 code
  function automatic dac_word_t select_multiple(pam_code_t code, shaper_tap_t tap);
    dac_word_t single;
    single = DAC_W'(tap);
    case (code)
      3'sd1:   return single;
      3'sd2:   return single <<< 1;
      -3'sd1:  return -single;
      -3'sd2:  return -(single <<< 1);
      default: return '0;
    endcase
  endfunction

  // Check the port codes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pcs_txh_illegal[lane] = pam_code_t'(pcs_txh_code[lane]) > CODE_LIMIT ||
          pam_code_t'(pcs_txh_code[lane]) < -CODE_LIMIT;
      pcs_txh_checked[lane] = pcs_txh_illegal[lane] ? '0 : pam_code_t'(pcs_txh_code[lane]);
    end
  end

  // Shift the history by one symbol pair. The checked codes are written straight
  // into h[1] and h[0], because h[j] = t[2q-1-j] leaves no cycle for an input
  // register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txh_hist_s1    <= '0;
      txh_illegal_s1 <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        txh_hist_s1[LANES-1-lane] <= pcs_txh_checked[lane];
      end
      for (int j = LANES; j < HIST_DEPTH; j++) begin
        txh_hist_s1[j] <= txh_hist_s1[j-LANES];
      end
      txh_illegal_s1 <= pcs_txh_illegal;
    end
  end

  // Shape the DAC words
  assign reg_txh_main_tap = shaper_tap_t'({1'b0, reg_txh_shaper_main});
  assign reg_txh_post_tap = shaper_tap_t'(reg_txh_shaper_post);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hist_dac_word[lane] = select_multiple(txh_hist_s1[LANES-1-lane], reg_txh_main_tap) +
          select_multiple(txh_hist_s1[LANES-lane], reg_txh_post_tap);
    end
  end

  // Register the DAC words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txh_dac_word_s2 <= '0;
    end else begin
      txh_dac_word_s2 <= hist_dac_word;
    end
  end

  assign txh_cancel_hist = txh_hist_s1;
  assign txh_dac_word    = txh_dac_word_s2;
  assign txh_reg_illegal = txh_illegal_s1;

endmodule
