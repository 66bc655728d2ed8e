// Deskew checker

module bgt_deskew_checker
  import bgt_pkg::*;
#(
    parameter int MAX_DELAY = DESKEW_MAX
) (
    input logic                     clk,
    input logic                     rst_n,
    input soft_symbol_t [LANES-1:0] dfe_dsk_soft,
    input pam_code_t    [LANES-1:0] dfe_dsk_decision,
    input deskew_t                  reg_dsk_delay,
    input soft_symbol_t [LANES-1:0] dsk_pcs_soft,
    input pam_code_t    [LANES-1:0] dsk_pcs_decision
);

  localparam int HISTORY = MAX_DELAY / 2 + 2;
  localparam int COUNT_W = $clog2(HISTORY + 1);
  localparam int HELD_MAX = (MAX_DELAY + 1) / 2;
  localparam int HELD_W = $clog2(HELD_MAX + 1);

  logic [COUNT_W-1:0] cycles_out_of_reset;
  soft_symbol_t [MAX_DELAY-1:0] soft_sent;
  pam_code_t [MAX_DELAY-1:0] decision_sent;
  deskew_t delay_last;
  logic [HELD_W-1:0] delay_held;

  // Count cycles since reset, up to the deepest history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= '0;
    end else if (cycles_out_of_reset < COUNT_W'(HISTORY)) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1'b1;
    end
  end

  // Keep the symbols sent, newest first, and how long the delay has been held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_sent <= '0;
      decision_sent <= '0;
      delay_last <= '0;
      delay_held <= '0;
    end else begin
      soft_sent <= {soft_sent[MAX_DELAY-3:0], dsk_pcs_soft[0], dsk_pcs_soft[1]};
      decision_sent <= {decision_sent[MAX_DELAY-3:0], dsk_pcs_decision[0], dsk_pcs_decision[1]};
      delay_last <= reg_dsk_delay;
      if (reg_dsk_delay != delay_last) begin
        delay_held <= '0;
      end else if (delay_held < HELD_W'(HELD_MAX)) begin
        delay_held <= delay_held + 1'b1;
      end
    end
  end

  // Check the delay range, which the register block guarantees
  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n) reg_dsk_delay <= deskew_t'(MAX_DELAY));

  // Compare each lane with the input a delay back. Output lane l with delay k carries input
  // lane (l + k) mod 2 from DEPTH cycles back.
  for (genvar k = 0; k <= MAX_DELAY; k++) begin : g_delay
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam int SOURCE = (l + k) % LANES;
      localparam int DEPTH = 1 + (k - l + SOURCE) / 2;

      a_symbol :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          reg_dsk_delay
      ) == deskew_t'(k) && cycles_out_of_reset >= COUNT_W'(DEPTH) |-> dsk_pcs_soft[l] == $past(
          dfe_dsk_soft[SOURCE], DEPTH
      ) && dsk_pcs_decision[l] == $past(
          dfe_dsk_decision[SOURCE], DEPTH
      ));

      a_symbol_before_reset :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          reg_dsk_delay
      ) == deskew_t'(k) && cycles_out_of_reset < COUNT_W'(DEPTH) |-> dsk_pcs_soft[l] == '0 &&
          dsk_pcs_decision[l] == '0);
    end
  end

  // Repeat the last r symbols sent when a held delay rises by r
  for (genvar r = 1; r <= MAX_DELAY; r++) begin : g_raise
    for (genvar l = 0; l < LANES && l < r; l++) begin : g_lane
      a_repeat :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(reg_dsk_delay) == int'(delay_last) + r && delay_held >= HELD_W'((r + 1) / 2) |=>
          dsk_pcs_soft[l] == soft_sent[r-1-l] && dsk_pcs_decision[l] == decision_sent[r-1-l]);
    end
  end

  // Check the reset state
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> dsk_pcs_soft == '0 && dsk_pcs_decision == '0);

endmodule

bind bgt_deskew bgt_deskew_checker #(
    .MAX_DELAY(MAX_DELAY)
) u_deskew_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .dfe_dsk_soft    (dfe_dsk_soft),
    .dfe_dsk_decision(dfe_dsk_decision),
    .reg_dsk_delay   (reg_dsk_delay),
    .dsk_pcs_soft    (dsk_pcs_soft),
    .dsk_pcs_decision(dsk_pcs_decision)
);
