// Canceller coefficient bank checker

module bgt_cancel_bank_checker
  import bgt_pkg::*;
#(
    parameter int FILTERS = 1,
    parameter int TAPS    = EC_TAPS
) (
    input logic                                               clk,
    input logic                                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pair and unit fields are matched before the bank.
    input coef_req_t                                          reg_cbk_coef_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [  COEF_DATA_W-1:0]                    cbk_reg_coef_rdata,
    input logic        [ FILTERS*TAPS-1:0][CANCEL_USED_W-1:0] cbk_flt_coef,
    input logic signed [CANCEL_COEF_W-1:0]                    coef_stored       [FILTERS*TAPS]
);

  localparam int COEFS = FILTERS * TAPS;
  localparam int STORED_MAX = int'(CANCEL_COEF_MAX);
  localparam int USED_MAX = (1 << (CANCEL_USED_W - 1)) - 1;
  localparam int ROUND_HALF = 1 << (CANCEL_DROP - 1);

  int               request_index;
  int               request_clamped;
  int               read_expected;
  int               read_value;
  logic [COEFS-1:0] load_hit;
  int               used_value      [COEFS];

  // Keep the previous cycle in held registers, because $past() of a variable
  // declared inside a generate block is stale in Verilator 5.052. The held
  // registers reset like the bank.
  logic [COEFS-1:0] load_hit_held;
  int               clamped_held;
  int               read_held;
  int               stored_held     [COEFS];

  // Decode the request independently of the bank
  always_comb begin
    request_index   = int'(reg_cbk_coef_req.filter) * TAPS + int'(reg_cbk_coef_req.tap);
    request_clamped = int'(reg_cbk_coef_req.data);
    if (request_clamped > STORED_MAX) request_clamped = STORED_MAX;
    if (request_clamped < -STORED_MAX) request_clamped = -STORED_MAX;
    read_expected = request_index < COEFS ? int'(coef_stored[request_index]) : 0;
    read_value = int'($signed(cbk_reg_coef_rdata));
    for (int index = 0; index < COEFS; index++) begin
      load_hit[index]   = reg_cbk_coef_req.load && request_index == index;
      used_value[index] = int'($signed(cbk_flt_coef[index]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_hit_held <= '0;
      clamped_held  <= 0;
      read_held     <= 0;
      stored_held   <= '{default: 0};
    end else begin
      load_hit_held <= load_hit;
      clamped_held  <= request_clamped;
      read_held     <= read_expected;
      for (int index = 0; index < COEFS; index++) begin
        stored_held[index] <= int'(coef_stored[index]);
      end
    end
  end

  // Requests stay inside the bank
  a_request_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cbk_coef_req.read || reg_cbk_coef_req.load |-> int'(reg_cbk_coef_req.tap) < TAPS &&
      int'(reg_cbk_coef_req.filter) < FILTERS);

  for (genvar index = 0; index < COEFS; index++) begin : g_coef

    // Ranges and rounding
    a_stored_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(coef_stored[index]) >= -STORED_MAX && int'(coef_stored[index]) <= STORED_MAX);

    a_used_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        used_value[index] >= -USED_MAX && used_value[index] <= USED_MAX);

    a_used_rounding :
    assert property (@(posedge clk) disable iff (!rst_n)
        used_value[index] == (int'(coef_stored[index]) + ROUND_HALF) >>> CANCEL_DROP);

    // Writes
    a_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(coef_stored[index]) == (load_hit_held[index] ? clamped_held : stored_held[index]));
  end

  // Read back
  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cbk_coef_req.read |=> read_value == read_held);

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_cbk_coef_req.read |=> $stable(
      cbk_reg_coef_rdata
  ));

endmodule

bind bgt_cancel_bank bgt_cancel_bank_checker #(
    .FILTERS(FILTERS),
    .TAPS   (TAPS)
) u_bank_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .reg_cbk_coef_req  (reg_cbk_coef_req),
    .cbk_reg_coef_rdata(cbk_reg_coef_rdata),
    .cbk_flt_coef      (cbk_flt_coef),
    .coef_stored       (coef_stored)
);

