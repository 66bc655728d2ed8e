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
    input  logic [EVENTS-1:0] event_flags,
    input  logic              clear,
    output logic [ WIDTH-1:0] count
);

  logic [EVENTS_W-1:0] event_total;
  logic [     WIDTH:0] count_sum;
  logic [   WIDTH-1:0] count_next;
  logic                count_load;

  // Add up the flags of this cycle
  always_comb begin
    event_total = '0;
    for (int index = 0; index < EVENTS; index++) begin
      event_total = event_total + EVENTS_W'(event_flags[index]);
    end
  end

  // Stop at the top value
  assign count_sum = {1'b0, count} + (WIDTH + 1)'(event_total);

  // A clear keeps the events of its own cycle
  always_comb begin
    if (clear) begin
      count_next = WIDTH'(event_total);
    end else if (count_sum[WIDTH]) begin
      count_next = '1;
    end else begin
      count_next = count_sum[WIDTH-1:0];
    end
  end

  assign count_load = clear || (event_flags != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (count_load) begin
      count <= count_next;
    end
  end

endmodule
