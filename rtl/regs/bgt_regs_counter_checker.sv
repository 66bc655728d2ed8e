// Event counter checker

module bgt_regs_counter_checker
  import bgt_pkg::*;
#(
    parameter int WIDTH  = COUNTER_W,
    parameter int EVENTS = LANES
) (
    input logic              clk,
    input logic              rst_n,
    input logic [EVENTS-1:0] regs_cnt_events,
    input logic              regs_cnt_clear,
    input logic [ WIDTH-1:0] cnt_regs_count
);

  localparam int COUNT_MAX = (1 << WIDTH) - 1;

  logic edge_seen;
  int   events_now;
  int   count_now;
  int   count_stepped;

  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Add this cycle's events, stopping at the top value
  assign events_now    = $countones(regs_cnt_events);
  assign count_now     = int'(cnt_regs_count);
  assign count_stepped = (count_now + events_now > COUNT_MAX) ? COUNT_MAX : count_now + events_now;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count every event and stop at the top
  a_count_step :
  assert property (edge_seen && !regs_cnt_clear |=> int'(cnt_regs_count) == $past(count_stepped));

  // Never wrap to a lower count
  a_no_wrap :
  assert property (edge_seen && !regs_cnt_clear |=> cnt_regs_count >= $past(cnt_regs_count));

  // Keep the events of a clearing cycle
  a_clear_keeps_events :
  assert property (edge_seen && regs_cnt_clear |=> int'(cnt_regs_count) == $past(events_now));

  // Hold the top value until a clear
  a_saturate :
  assert property (edge_seen && !regs_cnt_clear && cnt_regs_count == WIDTH'(COUNT_MAX) |=>
                   cnt_regs_count == WIDTH'(COUNT_MAX));

  // Start from zero after reset
  a_reset_zero :
  assert property (edge_seen && $rose(rst_n) |-> cnt_regs_count == '0);

endmodule

bind bgt_regs_counter bgt_regs_counter_checker #(
    .WIDTH (WIDTH),
    .EVENTS(EVENTS)
) u_counter_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_cnt_events(regs_cnt_events),
    .regs_cnt_clear (regs_cnt_clear),
    .cnt_regs_count (cnt_regs_count)
);
