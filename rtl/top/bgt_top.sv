// Bourget-DSP top level

module bgt_top
  import bgt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic [   NUM_PAIRS-1:0][LANES-1:0][ ADC_W-1:0] adc_dsp_sample,
    input  logic [   NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] pcs_dsp_tx_code,
    output logic [   NUM_PAIRS-1:0][LANES-1:0][ DAC_W-1:0] dsp_dac_word,
    output logic [   NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] dsp_dec_soft,
    output logic [   NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] dsp_dec_symbol,
    output logic                                           dsp_dec_valid,
    output logic [ AFE_PHASE_W-1:0]                        dsp_afe_phase,
    output logic [  AFE_GAIN_W-1:0]                        dsp_afe_gain,
    input  logic                                           ctl_dsp_role,
    input  logic [PHASE_CODE_W-1:0]                        ctl_dsp_phase,
    output logic                                           dsp_ctl_loc_rcvr_status,
    input  logic                                           psel,
    input  logic                                           penable,
    input  logic                                           pwrite,
    input  logic [  APB_ADDR_W-1:0]                        paddr,
    input  logic [  APB_DATA_W-1:0]                        pwdata,
    input  logic [  APB_STRB_W-1:0]                        pstrb,
    input  logic [  APB_PROT_W-1:0]                        pprot,
    output logic [  APB_DATA_W-1:0]                        prdata,
    output logic                                           pready,
    output logic                                           pslverr
);

  localparam int VALID_COUNT_W = $clog2(RX_LATENCY);

  logic rst_sync_n;
  logic rst_ready_n;
  phase_e seq_phase;
  role_e seq_role;
  logic seq_reg_illegal;
  logic seq_loc_rcvr_status;
  port_config_t reg_top_port_config;
  pair_config_t [NUM_PAIRS-1:0] reg_pair_config;
  coef_req_t reg_pair_coef_req;
  adapt_ctrl_t reg_pair_adapt_ctrl;
  logic top_dfe_training;
  pair_events_t [NUM_PAIRS-1:0] pair_reg_events;
  logic [NUM_PAIRS-1:0][COEF_SLOTS-1:0][COEF_DATA_W-1:0] pair_reg_coef_rdata;
  pam_code_t [NUM_PAIRS-1:0][TX_HIST_DEPTH-1:0] txh_cancel_hist;
  pam_code_t [NUM_PAIRS-1:0][NEXT_FILTERS-1:0][TX_HIST_DEPTH-1:0] txh_nx_hist;
  logic [VALID_COUNT_W-1:0] top_valid_count_s1;

  // Synchronize the reset
  bgt_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_sync_n (rst_sync_n),
      .rst_ready_n(rst_ready_n)
  );

  // Register the phase and role
  bgt_phase_input u_phase_input (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctl_seq_phase  (ctl_dsp_phase),
      .ctl_seq_role   (ctl_dsp_role),
      .seq_phase      (seq_phase),
      .seq_role       (seq_role),
      .seq_reg_illegal(seq_reg_illegal)
  );

  // Hold Loc_rcvr_status low until the sequencer drives it
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      seq_loc_rcvr_status <= 1'b0;
    end else begin
      seq_loc_rcvr_status <= 1'b0;
    end
  end

  assign dsp_ctl_loc_rcvr_status = seq_loc_rcvr_status;

  // Decode the APB registers
  bgt_apb_regs u_apb_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .rst_ready_n            (rst_ready_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .seq_reg_phase          (seq_phase),
      .seq_reg_role           (seq_role),
      .seq_reg_loc_rcvr_status(seq_loc_rcvr_status),
      .seq_reg_illegal        (seq_reg_illegal),
      .pair_reg_events        (pair_reg_events),
      .pair_reg_coef_rdata    (pair_reg_coef_rdata),
      .reg_top_port_config    (reg_top_port_config),
      .reg_pair_config        (reg_pair_config),
      .reg_pair_coef_req      (reg_pair_coef_req),
      .reg_pair_adapt_ctrl    (reg_pair_adapt_ctrl)
  );

  // Resolve the slicer symbol set
  always_comb begin
    case (reg_top_port_config.slicer_mode)
      SLICER_TRAINING: top_dfe_training = 1'b1;
      SLICER_PAM5: top_dfe_training = 1'b0;
      default: top_dfe_training = (seq_phase == PHASE_SILENT) || (seq_phase == PHASE_TRAINING);
    endcase
  end

  // Route the histories in NEXT filter order
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_hist_route
    for (genvar filter = 0; filter < NEXT_FILTERS; filter++) begin : g_filter
      assign txh_nx_hist[pair][filter] = txh_cancel_hist[(pair+1+filter)%NUM_PAIRS];
    end
  end

  // Build the four receive pairs
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    bgt_pair #(
        .PAIR(pair)
    ) u_pair (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .adc_ffe_sample     (adc_dsp_sample[pair]),
        .pcs_txh_code       (pcs_dsp_tx_code[pair]),
        .reg_txh_shaper_main(reg_top_port_config.shaper_main),
        .reg_txh_shaper_post(reg_top_port_config.shaper_post),
        .reg_pair_config    (reg_pair_config[pair]),
        .top_dfe_training   (top_dfe_training),
        .reg_pair_coef_req  (reg_pair_coef_req),
        .reg_pair_adapt_ctrl(reg_pair_adapt_ctrl),
        .txh_nx_hist        (txh_nx_hist[pair]),
        .txh_cancel_hist    (txh_cancel_hist[pair]),
        .txh_dac_word       (dsp_dac_word[pair]),
        .dsk_pcs_soft       (dsp_dec_soft[pair]),
        .dsk_pcs_decision   (dsp_dec_symbol[pair]),
        .pair_reg_events    (pair_reg_events[pair]),
        .pair_reg_coef_rdata(pair_reg_coef_rdata[pair])
    );
  end

  // Raise the RX valid in cycle 10
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      top_valid_count_s1 <= '0;
    end else if (!dsp_dec_valid) begin
      top_valid_count_s1 <= top_valid_count_s1 + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dsp_dec_valid <= 1'b0;
    end else if (top_valid_count_s1 == VALID_COUNT_W'(RX_LATENCY - 1)) begin
      dsp_dec_valid <= 1'b1;
    end
  end

  // Drive the AFE commands from flops without reset
  // They change only on clock edges, also when reset asserts, and follow the
  // AFE register, which is reset.
  always_ff @(posedge clk) begin
    dsp_afe_phase <= reg_top_port_config.afe_phase;
    dsp_afe_gain  <= reg_top_port_config.afe_gain;
  end

endmodule
