// Register block checker

module bgt_regs_checker
  import bgt_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic         [APB_ADDR_W-1:0] paddr,
    input logic         [APB_DATA_W-1:0] pwdata,
    input logic         [APB_STRB_W-1:0] pstrb,
    input logic         [APB_DATA_W-1:0] prdata,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          coef_issue,
    input logic                          coef_busy,
    input logic                          coef_request_read,
    input logic                          coef_request_load,
    input pair_config_t [ NUM_PAIRS-1:0] reg_pair_config
);

  logic apb_setup;
  logic apb_access;
  logic apb_wait;
  logic request_active;
  logic [APB_ADDR_W+APB_DATA_W+APB_STRB_W:0] apb_request;

  assign apb_setup      = psel && !penable;
  assign apb_access     = psel && penable;
  assign apb_wait       = apb_access && !pready;
  assign request_active = coef_request_read || coef_request_load;
  assign apb_request    = {paddr, pwrite, pwdata, pstrb};

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Access follows setup
  a_setup_then_access :
  assert property (apb_setup |=> apb_access);

  a_access_after_setup :
  assert property (apb_access |-> $past(apb_setup) || $past(apb_wait));

  // Hold the transfer while waiting
  a_wait_holds :
  assert property (apb_wait |=> apb_access);

  a_stable_after_setup :
  assert property ((apb_setup || apb_wait) |=> $stable(apb_request));

  // Error and read data only on completion
  a_slverr_with_ready :
  assert property (pslverr |-> apb_access && pready);

  a_prdata_zero :
  assert property (apb_access && pready && (pwrite || pslverr) |-> prdata == '0);

  // No transfer completes in reset
  always_comb begin
    a_ready_low_in_reset : assert (rst_n || !pready);
  end

  // Wait states only while busy
  a_wait_only_busy :
  assert property (apb_wait |-> coef_busy);

  // BUSY lasts two cycles after a command
  a_busy_after_issue :
  assert property (coef_issue |=> coef_busy ##1 coef_busy ##1 !coef_busy);

  a_busy_cause :
  assert property ($rose(coef_busy) |-> $past(coef_issue));

  // Request is a one-hot pulse
  a_request_onehot :
  assert property (!(coef_request_read && coef_request_load));

  a_request_pulse :
  assert property (request_active |=> !request_active);

  a_request_cause :
  assert property (request_active == $past(coef_issue));

  // Stored delays stay in range
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    a_deskew_max :
    assert property (reg_pair_config[pair].deskew <= deskew_t'(DESKEW_MAX));
  end

endmodule

bind bgt_apb_regs bgt_regs_checker u_regs_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .coef_issue       (coef_issue),
    .coef_busy        (coef_busy),
    .coef_request_read(reg_pair_coef_req.read),
    .coef_request_load(reg_pair_coef_req.load),
    .reg_pair_config  (reg_pair_config)
);
