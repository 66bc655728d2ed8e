// Deskew formal harness

module bgt_deskew_formal
  import bgt_pkg::*;
#(
    parameter int MAX_DELAY = DESKEW_MAX,
    parameter bit LABELLED  = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input soft_symbol_t [LANES-1:0] free_soft,
    input pam_code_t    [LANES-1:0] free_decision,
    input deskew_t                  reg_dsk_delay
);

  localparam int HISTORY = MAX_DELAY + LANES;
  localparam int FILL_CYCLES = MAX_DELAY / 2 + 2;
  localparam int FILL_W = $clog2(FILL_CYCLES + 1);
  localparam int HELD_MAX = (MAX_DELAY + 1) / 2;
  localparam int HELD_W = $clog2(HELD_MAX + 1);

  typedef struct packed {
    soft_symbol_t soft_value;
    pam_code_t    decision;
  } symbol_t;

  soft_symbol_t [LANES-1:0] dfe_dsk_soft;
  pam_code_t [LANES-1:0] dfe_dsk_decision;
  soft_symbol_t [LANES-1:0] dsk_pcs_soft;
  pam_code_t [LANES-1:0] dsk_pcs_decision;

  logic reset_done;
  soft_symbol_t label_next;
  logic [FILL_W-1:0] cycles_out_of_reset;
  symbol_t [HISTORY-1:0] history;
  symbol_t [HISTORY-1:0] history_next;
  symbol_t [LANES-1:0] expected;
  symbol_t [LANES-1:0] observed;
  deskew_t delay_last;
  deskew_t delay_before_last;
  soft_symbol_t label_last;
  logic stream_valid;
  symbol_t [MAX_DELAY-1:0] sent;
  logic [HELD_W-1:0] delay_held;
  logic [HELD_W-1:0] held_at_change;

  initial reset_done = 1'b0;

  // Start every trace in reset
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) begin
      assume (!rst_n);
    end
    assume (reg_dsk_delay <= deskew_t'(MAX_DELAY));
  end

  // Feed free symbols, or symbols labelled with their index since reset
  for (genvar l = 0; l < LANES; l++) begin : g_input
    assign dfe_dsk_soft[l] = LABELLED ? label_next + soft_symbol_t'(l) : free_soft[l];
    assign dfe_dsk_decision[l] = free_decision[l];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      label_next <= '0;
    end else begin
      label_next <= label_next + soft_symbol_t'(LANES);
    end
  end

  bgt_deskew #(
      .MAX_DELAY(MAX_DELAY)
  ) u_deskew (
      .clk             (clk),
      .rst_n           (rst_n),
      .dfe_dsk_soft    (dfe_dsk_soft),
      .dfe_dsk_decision(dfe_dsk_decision),
      .reg_dsk_delay   (reg_dsk_delay),
      .dsk_pcs_soft    (dsk_pcs_soft),
      .dsk_pcs_decision(dsk_pcs_decision)
  );

  // Keep the input symbols one at a time, newest at index 0
  always_comb begin
    history_next = history;
    for (int l = 0; l < LANES; l++) begin
      history_next = {
        history_next[HISTORY-2:0],
        symbol_t'{soft_value: dfe_dsk_soft[l], decision: dfe_dsk_decision[l]}
      };
    end
  end

  // Expect each output lane the programmed number of symbols back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history  <= '0;
      expected <= '0;
    end else begin
      history <= history_next;
      for (int l = 0; l < LANES; l++) begin
        expected[l] <= history_next[LANES-1-l+int'(reg_dsk_delay)];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_observed
    assign observed[l] = '{soft_value: dsk_pcs_soft[l], decision: dsk_pcs_decision[l]};
  end

  // Track the stream of output labels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= '0;
      delay_last <= '0;
      delay_before_last <= '0;
      label_last <= '0;
    end else begin
      if (cycles_out_of_reset < FILL_W'(FILL_CYCLES)) begin
        cycles_out_of_reset <= cycles_out_of_reset + 1'b1;
      end
      delay_last <= reg_dsk_delay;
      delay_before_last <= delay_last;
      label_last <= dsk_pcs_soft[LANES-1];
    end
  end

  // Keep the symbols sent, newest first, and how long the delay had been held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent <= '0;
      delay_held <= '0;
      held_at_change <= '0;
    end else begin
      sent <= {sent[MAX_DELAY-3:0], observed[0], observed[1]};
      held_at_change <= delay_held;
      if (reg_dsk_delay != delay_last) begin
        delay_held <= '0;
      end else if (delay_held < HELD_W'(HELD_MAX)) begin
        delay_held <= delay_held + 1'b1;
      end
    end
  end

  assign stream_valid = LABELLED && (cycles_out_of_reset == FILL_W'(FILL_CYCLES));

  // Check every symbol against the reference, across any change of the delay
  always_ff @(posedge clk) begin
    if (reset_done && rst_n) begin
      a_symbol : assert (observed == expected);
    end
  end

  // Repeat the last r symbols sent when a held delay rises by r
  for (genvar r = 1; r <= MAX_DELAY; r++) begin : g_raise
    for (genvar l = 0; l < LANES && l < r; l++) begin : g_lane
      always_ff @(posedge clk) begin
        if (reset_done && rst_n && int'(delay_last) == int'(delay_before_last) + r &&
            held_at_change >= HELD_W'((r + 1) / 2)) begin
          a_repeat : assert (observed[l] == sent[r-1-l]);
        end
      end
    end
  end

  // Check the labels: in order and once each, one skip or repeat at a change of the delay
  always_ff @(posedge clk) begin
    if (reset_done && rst_n && stream_valid) begin
      a_lane_order : assert (dsk_pcs_soft[1] == dsk_pcs_soft[0] + soft_symbol_t'(1));
      a_stream_order :
      assert (dsk_pcs_soft[0] == label_last + soft_symbol_t'(1) +
              soft_symbol_t'(delay_before_last) - soft_symbol_t'(delay_last));
    end
  end

endmodule
