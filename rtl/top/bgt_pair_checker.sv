// Pair checker

module bgt_pair_checker
  import bgt_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic       [ADAPT_UNITS-1:0]                 seq_pair_reinit,
    input logic       [ADAPT_UNITS-1:0]                 seq_pair_own_reinit,
    input logic                                         seq_pair_alt_start,
    input logic                                         echo_reinit,
    input logic                                         next_reinit,
    input logic                                         ffe_reinit,
    input logic                                         dfe_reinit,
    input logic                                         gain_reinit,
    input coef_init_t                                   reg_pair_coef_init,
    input coef_req_t                                    reg_ffe_coef_req,
    input coef_req_t                                    reg_dfe_coef_req,
    input logic       [   FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_tap_stored,
    input logic       [GAIN_COEF_W-1:0]                 gain_stored,
    input logic       [   DFE_TAPS-1:0][DFE_COEF_W-1:0] dfe_tap_stored
);

  localparam logic [FFE_COEF_W-1:0] FFE_OFFSET = FFE_COEF_W'(1 << (FFE_DROP - 1));
  localparam logic [GAIN_COEF_W-1:0] GAIN_OFFSET = GAIN_COEF_W'(1 << (GAIN_DROP - 1));
  localparam logic [DFE_COEF_W-1:0] DFE_OFFSET = DFE_COEF_W'(1 << (DFE_DROP - 1));

  logic [ADAPT_UNITS-1:0] unit_reinit;
  logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_init_stored;
  logic [GAIN_COEF_W-1:0] gain_init_stored;
  logic gain_load;

  assign unit_reinit[ADAPT_ECHO] = echo_reinit;
  assign unit_reinit[ADAPT_NEXT] = next_reinit;
  assign unit_reinit[ADAPT_FFE]  = ffe_reinit;
  assign unit_reinit[ADAPT_DFE]  = dfe_reinit;
  assign unit_reinit[ADAPT_GAIN] = gain_reinit;

  // Store the initial values with the half-LSB offset of the banks
  always_comb begin
    for (int k = 0; k < FFE_TAPS; k++) begin
      ffe_init_stored[k] = FFE_OFFSET;
    end
    ffe_init_stored[FFE_CURSOR] = reg_pair_coef_init.ffe_main + FFE_OFFSET;
    if (seq_pair_alt_start) begin
      ffe_init_stored[FFE_CURSOR-1] = reg_pair_coef_init.ffe_alt_pre + FFE_OFFSET;
      ffe_init_stored[FFE_CURSOR+1] = reg_pair_coef_init.ffe_alt_post + FFE_OFFSET;
    end
  end

  assign gain_init_stored = reg_pair_coef_init.gain + GAIN_OFFSET;

  assign gain_load = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_GAIN);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reinitialize every unit on the port pulse or the pair's own
  a_unit_reinit :
  assert property (unit_reinit == (seq_pair_reinit | seq_pair_own_reinit));

  // Start the pair's FFE, DFE and gain trim from their initial values after its own restart
  // The FFE takes the second start where the pair's start bit is set after the restart.
  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_ffe_tap
    logic tap_load;

    assign tap_load = reg_ffe_coef_req.load && (reg_ffe_coef_req.unit == COEF_UNIT_FFE)
        && (reg_ffe_coef_req.tap == COEF_TAP_W'(k));

    a_own_ffe_init :
    assert property (seq_pair_own_reinit[ADAPT_FFE] && !tap_load |=> ffe_tap_stored[k] == $past(
        ffe_init_stored[k]
    ));
  end

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_dfe_tap
    logic tap_load;

    assign tap_load = reg_dfe_coef_req.load && (reg_dfe_coef_req.tap == COEF_TAP_W'(k));

    a_own_dfe_init :
    assert property (seq_pair_own_reinit[ADAPT_DFE] && !tap_load |=>
        dfe_tap_stored[k] == DFE_OFFSET);
  end

  a_own_gain_init :
  assert property (seq_pair_own_reinit[ADAPT_GAIN] && !gain_load |=> gain_stored == $past(
      gain_init_stored
  ));

endmodule

bind bgt_pair bgt_pair_checker u_pair_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_pair_reinit    (seq_pair_reinit),
    .seq_pair_own_reinit(seq_pair_own_reinit),
    .seq_pair_alt_start (seq_pair_alt_start),
    .echo_reinit        (u_echo_canceller.seq_ec_reinit),
    .next_reinit        (u_next_canceller.seq_nx_reinit),
    .ffe_reinit         (u_ffe.seq_ffe_reinit),
    .dfe_reinit         (u_dfe_slicer.seq_dfe_reinit),
    .gain_reinit        (u_ffe.seq_gain_reinit),
    .reg_pair_coef_init (reg_pair_coef_init),
    .reg_ffe_coef_req   (reg_ffe_coef_req),
    .reg_dfe_coef_req   (reg_dfe_coef_req),
    .ffe_tap_stored     (u_ffe.bank_ffe_tap_stored),
    .gain_stored        (u_ffe.bank_ffe_gain_stored),
    .dfe_tap_stored     (u_dfe_slicer.bank_lms_coef_stored)
);
