// Port widths, clock, ports and the netlist under test

  localparam NUM_PAIRS = 4;
  localparam LANES = 2;
  localparam ADC_W = 10;
  localparam CODE_W = 3;
  localparam DAC_W = 10;
  localparam SOFT_W = 12;
  localparam AFE_PHASE_W = 7;
  localparam AFE_GAIN_W = 6;
  localparam SYMBOLS = NUM_PAIRS * LANES;
  localparam HALF_PERIOD = 8;

  reg clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // Ports
  reg rst_n;
  reg [SYMBOLS*ADC_W-1:0] adc_dsp_sample;
  reg [SYMBOLS*CODE_W-1:0] pcs_dsp_tx_code;
  reg [2:0] ctl_dsp_phase;
  reg ctl_dsp_role;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [SYMBOLS*DAC_W-1:0] dsp_dac_word;
  wire [SYMBOLS*SOFT_W-1:0] dsp_dec_soft;
  wire [SYMBOLS*CODE_W-1:0] dsp_dec_symbol;
  wire dsp_dec_valid;
  wire [AFE_PHASE_W-1:0] dsp_afe_phase;
  wire [AFE_GAIN_W-1:0] dsp_afe_gain;
  wire dsp_ctl_loc_rcvr_status;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  bgt_top u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adc_dsp_sample         (adc_dsp_sample),
      .pcs_dsp_tx_code        (pcs_dsp_tx_code),
      .dsp_dac_word           (dsp_dac_word),
      .dsp_dec_soft           (dsp_dec_soft),
      .dsp_dec_symbol         (dsp_dec_symbol),
      .dsp_dec_valid          (dsp_dec_valid),
      .dsp_afe_phase          (dsp_afe_phase),
      .dsp_afe_gain           (dsp_afe_gain),
      .ctl_dsp_role           (ctl_dsp_role),
      .ctl_dsp_phase          (ctl_dsp_phase),
      .dsp_ctl_loc_rcvr_status(dsp_ctl_loc_rcvr_status),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr)
  );
