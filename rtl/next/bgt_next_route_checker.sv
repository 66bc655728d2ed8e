// NEXT history routing checker

module bgt_next_route_checker
  import bgt_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic      [NUM_PAIRS-1:0][       LANES-1:0][       CODE_W-1:0] pcs_dsp_tx_code,
    input pam_code_t [NUM_PAIRS-1:0][NEXT_FILTERS-1:0][TX_HIST_DEPTH-1:0] txh_nx_hist
);


  pam_code_t [NUM_PAIRS-1:0][        LANES-1:0] port_checked;
  pam_code_t [NUM_PAIRS-1:0][TX_HIST_DEPTH-1:0] port_record;
  logic                                         edge_seen;

  // Skip the first edge after power-up. A reset that is already low then gives
  // no falling edge, so the flops take it only at that edge.
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Replace illegal port codes by zero
  always_comb begin
    int code;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        code = int'(pam_code_t'(pcs_dsp_tx_code[pair][lane]));
        port_checked[pair][lane] = (code > CODE_MAX || code < -CODE_MAX) ? '0 : pam_code_t'(code);
      end
    end
  end

  // Record t[2q-1-j] of every pair in entry j, so a symbol that arrives on lane
  // l in cycle q-1 is LANES-1-l symbols old in cycle q
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_record <= '0;
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int j = TX_HIST_DEPTH - 1; j >= LANES; j--) begin
          port_record[pair][j] <= port_record[pair][j-LANES];
        end
        for (int lane = 0; lane < LANES; lane++) begin
          port_record[pair][LANES-1-lane] <= port_checked[pair][lane];
        end
      end
    end
  end

  // Check that NEXT filter j of pair p sees pair (p + 1 + j) mod 4
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    for (genvar filter = 0; filter < NEXT_FILTERS; filter++) begin : g_filter
      localparam int SOURCE = (pair + 1 + filter) % NUM_PAIRS;

      a_next_route :
      assert property (@(posedge clk) disable iff (!rst_n || !edge_seen)
          txh_nx_hist[pair][filter] == port_record[SOURCE]);
    end
  end

endmodule

bind bgt_top bgt_next_route_checker u_next_route_checker (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .pcs_dsp_tx_code(pcs_dsp_tx_code),
    .txh_nx_hist    (txh_nx_hist)
);
