// Bourget-DSP testbench port bundle

interface bgt_tb_if (
    input logic clk
);
  import bgt_pkg::*;

  logic rst_n;

  // AFE and PCS side
  logic [NUM_PAIRS-1:0][LANES-1:0][ADC_W-1:0] adc_dsp_sample;
  logic [NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] pcs_dsp_tx_code;
  logic [NUM_PAIRS-1:0][LANES-1:0][DAC_W-1:0] dsp_dac_word;
  logic [NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] dsp_dec_soft;
  logic [NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] dsp_dec_symbol;
  logic dsp_dec_valid;
  logic [AFE_PHASE_W-1:0] dsp_afe_phase;
  logic [AFE_GAIN_W-1:0] dsp_afe_gain;

  // PHY control
  logic ctl_dsp_role;
  logic [2:0] ctl_dsp_phase;
  logic dsp_ctl_loc_rcvr_status;

  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

endinterface
