// Pair deskew

module bgt_deskew
  import bgt_pkg::*;
#(
    parameter int MAX_DELAY = DESKEW_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  soft_symbol_t [LANES-1:0] dfe_dsk_soft,
    input  pam_code_t    [LANES-1:0] dfe_dsk_decision,
    input  deskew_t                  reg_dsk_delay,
    output soft_symbol_t [LANES-1:0] dsk_pcs_soft,
    output pam_code_t    [LANES-1:0] dsk_pcs_decision
);

  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam int LINE_PAIRS = (MAX_DELAY + 1) / 2;
  localparam int WINDOW = LANES * (LINE_PAIRS + 1);
  localparam int WINDOW_INDEX_W = $clog2(WINDOW);

  typedef struct packed {
    soft_symbol_t soft_value;
    pam_code_t    decision;
  } symbol_t;

  if (MAX_DELAY < 1 || LANES != 2) begin : g_unsupported
    $error("bgt_deskew needs two lanes and a delay range of at least one symbol");
  end

  symbol_t [LANES-1:0] symbol_in;
  symbol_t [LINE_PAIRS-1:0][LANES-1:0] symbol_line_s1;
  symbol_t [WINDOW-1:0] window;
  symbol_t [LANES-1:0] symbol_out;
  deskew_t delay_clamped;

  // Pair the soft symbol with its decision
  for (genvar l = 0; l < LANES; l++) begin : g_lane_in
    assign symbol_in[l] = '{soft_value: dfe_dsk_soft[l], decision: dfe_dsk_decision[l]};
  end

  // Hold the previous input pairs, newest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_line_s1 <= '0;
    end else begin
      symbol_line_s1[0] <= symbol_in;
      for (int p = 1; p < LINE_PAIRS; p++) begin
        symbol_line_s1[p] <= symbol_line_s1[p-1];
      end
    end
  end

  // Order the window by age, newest symbol at index 0
  assign window[0] = symbol_in[ODD];
  assign window[1] = symbol_in[EVEN];
  for (genvar p = 0; p < LINE_PAIRS; p++) begin : g_window
    assign window[2*p+2] = symbol_line_s1[p][ODD];
    assign window[2*p+3] = symbol_line_s1[p][EVEN];
  end

  // Clamp the delay to the window. The register block already limits it, and the clamp keeps
  // a larger value from indexing past the window.
  assign delay_clamped = (reg_dsk_delay > deskew_t'(MAX_DELAY)) ? deskew_t'(MAX_DELAY) :
      reg_dsk_delay;

  // Pick each lane a delay back. Lane 0 is one symbol older than lane 1 at equal delay.
  assign symbol_out[ODD] = window[WINDOW_INDEX_W'(delay_clamped)];
  assign symbol_out[EVEN] = window[WINDOW_INDEX_W'(delay_clamped)+WINDOW_INDEX_W'(1)];

  // Register the outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_pcs_soft <= '0;
      dsk_pcs_decision <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        dsk_pcs_soft[l] <= symbol_out[l].soft_value;
        dsk_pcs_decision[l] <= symbol_out[l].decision;
      end
    end
  end

endmodule
