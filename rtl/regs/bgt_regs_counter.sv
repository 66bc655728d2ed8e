// Saturating event counter

module bgt_regs_counter
  import bgt_pkg::*;
#(
    parameter  int WIDTH    = COUNTER_W,
    parameter  int EVENTS   = LANES,
    localparam int EVENTS_W = $clog2(EVENTS + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [EVENTS-1:0] regs_cnt_events,
    input  logic              regs_cnt_clear,
    output logic [ WIDTH-1:0] cnt_regs_count
);

  logic [EVENTS_W-1:0] event_total;
  logic [     WIDTH:0] count_sum;
  logic [   WIDTH-1:0] count_next;
  logic                count_load;

  // Add up the flags of this cycle
  always_comb begin
    event_total = '0;
    for (int index = 0; index < EVENTS; index++) begin
      event_total = event_total + EVENTS_W'(regs_cnt_events[index]);
    end
  end

  // Add them to the count
  assign count_sum = {1'b0, cnt_regs_count} + (WIDTH + 1)'(event_total);

  // Restart from this cycle's events on a clear, else stop at the top
  always_comb begin
    if (regs_cnt_clear) begin
      count_next = WIDTH'(event_total);
    end else if (count_sum[WIDTH]) begin
      count_next = '1;
    end else begin
      count_next = count_sum[WIDTH-1:0];
    end
  end

  // Load only on events or a clear
  assign count_load = regs_cnt_clear || (regs_cnt_events != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_regs_count <= '0;
    end else if (count_load) begin
      cnt_regs_count <= count_next;
    end
  end

endmodule
