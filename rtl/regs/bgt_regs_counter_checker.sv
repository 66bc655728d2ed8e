// Event counter checker

module bgt_regs_counter_checker #(
    parameter  int WIDTH    = 16,
    parameter  int EVENTS   = 2,
    localparam int EVENTS_W = $clog2(EVENTS + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [EVENTS-1:0] event_flags,
    input logic              clear,
    input logic [ WIDTH-1:0] count
);

  logic [EVENTS_W-1:0] event_total;
  logic [     WIDTH:0] count_sum;
  logic [   WIDTH-1:0] count_expected;

  always_comb begin
    event_total = '0;
    for (int index = 0; index < EVENTS; index++) begin
      event_total = event_total + EVENTS_W'(event_flags[index]);
    end
  end

  // Compute the next count without a clear
  assign count_sum = {1'b0, count} + (WIDTH + 1)'(event_total);
  assign count_expected = count_sum[WIDTH] ? '1 : count_sum[WIDTH-1:0];

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Never wrap
  a_no_wrap :
  assert property (!clear |=> count >= $past(count));

  a_count_step :
  assert property (!clear |=> count == $past(count_expected));

  // Clear keeps the events of its cycle
  a_clear_keeps_events :
  assert property (clear |=> count == WIDTH'($past(event_total)));

endmodule

bind bgt_regs_counter bgt_regs_counter_checker #(
    .WIDTH (WIDTH),
    .EVENTS(EVENTS)
) u_counter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_flags(event_flags),
    .clear      (clear),
    .count      (count)
);
