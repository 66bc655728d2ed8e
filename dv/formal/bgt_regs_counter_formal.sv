// Event counter formal harness

module bgt_regs_counter_formal
  import bgt_pkg::*;
#(
    parameter int WIDTH  = COUNTER_W,
    parameter int EVENTS = LANES
) (
    input logic              clk,
    input logic              rst_n,
    input logic [EVENTS-1:0] regs_cnt_events,
    input logic              regs_cnt_clear
);

  localparam int TOTAL_W = WIDTH + 1;
  localparam logic [TOTAL_W-1:0] TOTAL_CAP = TOTAL_W'(1) << WIDTH;
  localparam logic [WIDTH-1:0] COUNT_MAX = '1;

  logic [WIDTH-1:0] cnt_regs_count;

  logic reset_done;
  logic history_valid;
  logic [TOTAL_W-1:0] event_total;
  logic [TOTAL_W-1:0] events_now;
  logic [TOTAL_W-1:0] events_since_clear;
  logic [WIDTH-1:0] count_expected;
  logic [WIDTH-1:0] count_last;
  logic clear_last;
  logic [TOTAL_W-1:0] events_last;

  initial reset_done = 1'b0;

  // Start every trace in reset
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) begin
      assume (!rst_n);
    end
  end

  bgt_regs_counter #(
      .WIDTH (WIDTH),
      .EVENTS(EVENTS)
  ) u_counter (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_cnt_events(regs_cnt_events),
      .regs_cnt_clear (regs_cnt_clear),
      .cnt_regs_count (cnt_regs_count)
  );

  // Count the events since the last clear, its own cycle included, up to one past the top
  always_comb begin
    events_now = '0;
    for (int index = 0; index < EVENTS; index++) begin
      events_now = events_now + TOTAL_W'(regs_cnt_events[index]);
    end
  end

  always_comb begin
    event_total = (regs_cnt_clear ? '0 : events_since_clear) + events_now;
    if (event_total > TOTAL_CAP) begin
      event_total = TOTAL_CAP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_since_clear <= '0;
      history_valid <= 1'b0;
      count_last <= '0;
      clear_last <= 1'b0;
      events_last <= '0;
    end else begin
      events_since_clear <= event_total;
      history_valid <= 1'b1;
      count_last <= cnt_regs_count;
      clear_last <= regs_cnt_clear;
      events_last <= events_now;
    end
  end

  assign count_expected = (events_since_clear > TOTAL_W'(COUNT_MAX)) ? COUNT_MAX :
      WIDTH'(events_since_clear);

  always_ff @(posedge clk) begin
    if (reset_done && rst_n) begin
      // Lose no event and stop at the top
      a_count : assert (cnt_regs_count == count_expected);
      a_total_range : assert (events_since_clear <= TOTAL_CAP);
    end
  end

  always_ff @(posedge clk) begin
    if (reset_done && rst_n && history_valid) begin
      // Never fall without a clear
      a_no_wrap : assert (clear_last || cnt_regs_count >= count_last);

      // Keep the events of a clearing cycle
      a_clear_keeps_events : assert (!clear_last || TOTAL_W'(cnt_regs_count) == events_last);

      // Hold the top value until a clear
      a_saturate : assert (clear_last || count_last != COUNT_MAX || cnt_regs_count == COUNT_MAX);
    end
  end

endmodule
