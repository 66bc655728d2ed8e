// Top level checker

module bgt_top_checker
  import bgt_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_sync_n,
    input logic         [  NUM_PAIRS-1:0][LANES-1:0][ DAC_W-1:0] dsp_dac_word,
    input logic         [  NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] dsp_dec_soft,
    input logic         [  NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] dsp_dec_symbol,
    input logic                                                  dsp_dec_valid,
    input logic         [AFE_PHASE_W-1:0]                        dsp_afe_phase,
    input logic         [ AFE_GAIN_W-1:0]                        dsp_afe_gain,
    input logic                                                  dsp_ctl_loc_rcvr_status,
    input afe_phase_t                                            reg_afe_phase,
    input afe_gain_t                                             reg_afe_gain,
    input slicer_mode_e                                          reg_slicer_mode,
    input phase_e                                                seq_phase,
    input logic                                                  reg_pair_training
);

  logic                              edge_seen;
  logic                              sync_previous;
  logic                              reset_released;
  logic [AFE_PHASE_W+AFE_GAIN_W-1:0] afe_previous;
  logic                              training_expected;
  logic                              outputs_quiet;

  // Keep the previous cycle of reset and AFE register
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen     <= 1'b1;
    sync_previous <= rst_sync_n;
    afe_previous  <= {reg_afe_phase, reg_afe_gain};
  end

  assign reset_released = rst_sync_n && !sync_previous;

  always_comb begin
    case (reg_slicer_mode)
      SLICER_TRAINING: training_expected = 1'b1;
      SLICER_PAM5: training_expected = 1'b0;
      default: training_expected = (seq_phase == PHASE_SILENT) || (seq_phase == PHASE_TRAINING);
    endcase
  end

  default clocking @(posedge clk);
  endclocking

  // RX valid rises in cycle 10 and stays high
  a_valid_rise :
  assert property (disable iff (!rst_sync_n)
                   reset_released |-> !dsp_dec_valid [* RX_LATENCY] ##1 dsp_dec_valid);

  a_valid_stays :
  assert property (disable iff (!rst_sync_n) dsp_dec_valid |=> dsp_dec_valid);

  // Quiet outputs in reset
  assign outputs_quiet = !dsp_dec_valid && (dsp_dac_word == '0) && (dsp_dec_soft == '0) &&
      (dsp_dec_symbol == '0) && !dsp_ctl_loc_rcvr_status;

  // Skip the first edge, because a reset that is low from power-up gives no
  // falling edge and the flops take it only at that edge.
  a_reset_outputs :
  assert property (edge_seen && !rst_sync_n |-> outputs_quiet);

  a_loc_rcvr_low :
  assert property (edge_seen |-> !dsp_ctl_loc_rcvr_status);

  // AFE outputs follow the register one cycle later, also in reset
  a_afe_follows :
  assert property (edge_seen |-> {dsp_afe_phase, dsp_afe_gain} == afe_previous);

  // Slicer set
  a_training_select :
  assert property (reg_pair_training == training_expected);

endmodule

bind bgt_top bgt_top_checker u_top_checker (
    .clk                    (clk),
    .rst_sync_n             (rst_sync_n),
    .dsp_dac_word           (dsp_dac_word),
    .dsp_dec_soft           (dsp_dec_soft),
    .dsp_dec_symbol         (dsp_dec_symbol),
    .dsp_dec_valid          (dsp_dec_valid),
    .dsp_afe_phase          (dsp_afe_phase),
    .dsp_afe_gain           (dsp_afe_gain),
    .dsp_ctl_loc_rcvr_status(dsp_ctl_loc_rcvr_status),
    .reg_afe_phase          (reg_top_port_config.afe_phase),
    .reg_afe_gain           (reg_top_port_config.afe_gain),
    .reg_slicer_mode        (reg_top_port_config.slicer_mode),
    .seq_phase              (seq_phase),
    .reg_pair_training      (reg_pair_training)
);
