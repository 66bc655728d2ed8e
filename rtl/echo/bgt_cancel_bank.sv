// Canceller coefficient bank

module bgt_cancel_bank
  import bgt_pkg::*;
#(
    parameter int FILTERS = 1,
    parameter int TAPS    = EC_TAPS
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pair wrapper has already matched the pair and unit fields.
    input  coef_req_t                                       reg_cbk_coef_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [ COEF_DATA_W-1:0]                    cbk_reg_coef_rdata,
    output logic      [FILTERS*TAPS-1:0][CANCEL_USED_W-1:0] cbk_flt_coef
);

  localparam int COEFS = FILTERS * TAPS;
  localparam logic signed [CANCEL_COEF_W-1:0] COEF_MIN = -CANCEL_COEF_MAX;

  typedef logic signed [CANCEL_COEF_W-1:0] stored_coef_t;

  stored_coef_t                   load_value;
  logic         [      COEFS-1:0] address_hit;
  stored_coef_t                   coef_stored      [COEFS];
  stored_coef_t                   read_value;
  logic         [COEF_DATA_W-1:0] cbk_reg_rdata_s1;

  // Limit a written value to the stored range
  function automatic stored_coef_t clamp_coef(logic signed [COEF_DATA_W-1:0] value);
    if (value > COEF_DATA_W'(CANCEL_COEF_MAX)) begin
      return CANCEL_COEF_MAX;
    end else if (value < COEF_DATA_W'(COEF_MIN)) begin
      return COEF_MIN;
    end
    return CANCEL_COEF_W'(value);
  endfunction

  assign load_value = clamp_coef(reg_cbk_coef_req.data);

  for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      localparam int INDEX = filter * TAPS + tap;

      logic         write_enable;
      stored_coef_t write_value;

      // Decode the address
      assign address_hit[INDEX] = reg_cbk_coef_req.filter == COEF_FILTER_W'(filter) &&
          reg_cbk_coef_req.tap == COEF_TAP_W'(tap);

      // Select the write source
      always_comb begin
        write_enable = 1'b0;
        write_value  = coef_stored[INDEX];
        if (reg_cbk_coef_req.load && address_hit[INDEX]) begin
          write_enable = 1'b1;
          write_value  = load_value;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          coef_stored[INDEX] <= '0;
        end else if (write_enable) begin
          coef_stored[INDEX] <= write_value;
        end
      end

      // Round to the used width
      assign cbk_flt_coef[INDEX] = coef_stored[INDEX][CANCEL_COEF_W-1:CANCEL_DROP] +
          CANCEL_USED_W'(coef_stored[INDEX][CANCEL_DROP-1]);
    end
  end

  // Read through a one-hot mux
  always_comb begin
    read_value = '0;
    for (int index = 0; index < COEFS; index++) begin
      read_value |= address_hit[index] ? coef_stored[index] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbk_reg_rdata_s1 <= '0;
    end else if (reg_cbk_coef_req.read) begin
      cbk_reg_rdata_s1 <= COEF_DATA_W'(read_value);
    end
  end

  assign cbk_reg_coef_rdata = cbk_reg_rdata_s1;

endmodule

