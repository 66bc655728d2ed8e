// Top level checker

module bgt_top_checker
  import bgt_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_sync_n,
    input logic       [   NUM_PAIRS-1:0][LANES-1:0][ DAC_W-1:0] dsp_dac_word,
    input logic       [   NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] dsp_dec_soft,
    input logic       [   NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] dsp_dec_symbol,
    input logic                                                 dsp_dec_valid,
    input logic       [ AFE_PHASE_W-1:0]                        dsp_afe_phase,
    input logic       [  AFE_GAIN_W-1:0]                        dsp_afe_gain,
    input logic                                                 dsp_ctl_loc_rcvr_status,
    input logic       [PHASE_CODE_W-1:0]                        ctl_dsp_phase,
    input logic                                                 psel,
    input logic                                                 penable,
    input logic                                                 pwrite,
    input logic       [  APB_ADDR_W-1:0]                        paddr,
    input logic       [  APB_DATA_W-1:0]                        pwdata,
    input logic       [  APB_STRB_W-1:0]                        pstrb,
    input logic                                                 pready,
    input afe_phase_t                                           tr_top_phase,
    input afe_gain_t                                            agc_top_gain,
    input logic                                                 seq_ctl_loc_rcvr_status,
    input logic       [ ADAPT_UNITS-1:0]                        reg_seq_freeze,
    input gain_step_t                                           agc_pair_gain_step,
    input gain_step_t                                           top_pair_gain_step,
    input phase_e                                               phs_seq_phase,
    input slicer_mode_e                                         reg_slicer_mode,
    input logic                                                 top_seq_training,
    input logic                                                 top_tr_training,
    input logic       [   NUM_PAIRS-1:0]                        top_pair_training
);

  localparam int WORD_LSB = 2;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = APB_ADDR_W'('h004);
  localparam int PHASE_LEGAL_CODES = 4;
  localparam afe_phase_t AFE_PHASE_RESET = '0;
  localparam afe_gain_t AFE_GAIN_RESET = 6'd32;
  localparam int RESET_EDGES_SHOWN = 2;

  logic                                      edge_seen;
  logic                                      sync_previous;
  logic                                      reset_released;
  logic         [AFE_PHASE_W+AFE_GAIN_W-1:0] afe_previous;
  logic                                      ctrl_written;
  phase_e                                    phase_held;
  slicer_mode_e                              mode_held;
  logic                                      mode_follows_phase;
  logic                                      phase_trains;
  logic                                      training_expected;
  logic                                      training_decoded;
  logic         [             NUM_PAIRS+1:0] training_copies;
  logic                                      outputs_quiet;
  int                                        reset_edges;

  // Keep the previous cycle of reset and AFE register
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen     <= 1'b1;
    sync_previous <= rst_sync_n;
    afe_previous  <= {tr_top_phase, agc_top_gain};
  end

  // Count the edges since reset asserted
  always @(posedge clk) begin
    if (rst_sync_n) begin
      reset_edges <= 0;
    end else if (reset_edges < RESET_EDGES_SHOWN) begin
      reset_edges <= reset_edges + 1;
    end
  end

  assign reset_released = rst_sync_n && !sync_previous;

  // Record the held phase and CTRL.SLICER_MODE from the ports
  assign ctrl_written = psel && penable && pready && pwrite && (pstrb == '1) &&
      (paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_CTRL[APB_ADDR_W-1:WORD_LSB]);

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      phase_held <= PHASE_IDLE;
      mode_held  <= SLICER_BY_PHASE;
    end else begin
      if (int'(ctl_dsp_phase) < PHASE_LEGAL_CODES) begin
        phase_held <= phase_e'(ctl_dsp_phase[$bits(phase_e)-1:0]);
      end
      if (ctrl_written) begin
        mode_held <= slicer_mode_e'(pwdata[$bits(slicer_mode_e)-1:0]);
      end
    end
  end

  // Train in SILENT and TRAINING unless CTRL forces a set
  assign mode_follows_phase = (mode_held == SLICER_BY_PHASE) || (mode_held == SLICER_RESERVED);
  assign phase_trains = (phase_held == PHASE_SILENT) || (phase_held == PHASE_TRAINING);
  assign training_expected = (mode_held == SLICER_TRAINING) || (mode_follows_phase && phase_trains);

  // Decode the set from the held phase and CTRL.SLICER_MODE
  always_comb begin
    case (reg_slicer_mode)
      SLICER_TRAINING: training_decoded = 1'b1;
      SLICER_PAM5: training_decoded = 1'b0;
      default:
      training_decoded = (phs_seq_phase == PHASE_SILENT) || (phs_seq_phase == PHASE_TRAINING);
    endcase
  end

  assign training_copies = {top_pair_training, top_tr_training, top_seq_training};

  default clocking @(posedge clk);
  endclocking

  // Raise RX valid in cycle 10 and hold it
  a_valid_rise :
  assert property (disable iff (!rst_sync_n)
                   reset_released |-> !dsp_dec_valid [* RX_LATENCY] ##1 dsp_dec_valid);

  a_valid_stays :
  assert property (disable iff (!rst_sync_n) dsp_dec_valid |=> dsp_dec_valid);

  // Keep the outputs quiet in reset
  assign outputs_quiet = !dsp_dec_valid && (dsp_dac_word == '0) && (dsp_dec_soft == '0) &&
      (dsp_dec_symbol == '0) && !dsp_ctl_loc_rcvr_status;

  // Skip the first edge, because a reset that is low from power-up gives no
  // falling edge and the flops take it only at that edge.
  a_reset_outputs :
  assert property (edge_seen && !rst_sync_n |-> outputs_quiet);

  // Drive Loc_rcvr_status from the sequencer
  a_loc_rcvr_status :
  assert property (dsp_ctl_loc_rcvr_status == seq_ctl_loc_rcvr_status);

  // Follow the phase command and gain code one cycle later, also in reset
  a_afe_follows :
  assert property (edge_seen |-> {dsp_afe_phase, dsp_afe_gain} == afe_previous);

  // Show the AFE reset values from the second edge in reset
  a_afe_reset :
  assert property (reset_edges >= RESET_EDGES_SHOWN |->
                   (dsp_afe_phase == AFE_PHASE_RESET) && (dsp_afe_gain == AFE_GAIN_RESET));

  // Compensate the gain trim only when it is not frozen
  a_gain_step_gate :
  assert property (disable iff (!rst_sync_n)
                   top_pair_gain_step.valid ==
                   (agc_pair_gain_step.valid && !reg_seq_freeze[ADAPT_GAIN]));

  a_gain_step_direction :
  assert property (disable iff (!rst_sync_n) top_pair_gain_step.down == agc_pair_gain_step.down);

  // Select the slicer set from the port phase and CTRL
  a_training_select :
  assert property (disable iff (!rst_sync_n)
                   edge_seen |-> training_copies == {(NUM_PAIRS + 2) {training_expected}});

  // Match every registered copy to the decode of the held values
  a_training_registered :
  assert property (disable iff (!rst_sync_n)
                   training_copies == {(NUM_PAIRS + 2) {training_decoded}});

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
    .ctl_dsp_phase          (ctl_dsp_phase),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .paddr                  (paddr),
    .pwdata                 (pwdata),
    .pstrb                  (pstrb),
    .pready                 (pready),
    .tr_top_phase           (tr_top_phase),
    .agc_top_gain           (agc_top_gain),
    .seq_ctl_loc_rcvr_status(seq_ctl_loc_rcvr_status),
    .reg_seq_freeze         (reg_seq_config.freeze),
    .agc_pair_gain_step     (agc_pair_gain_step),
    .top_pair_gain_step     (top_pair_gain_step),
    .phs_seq_phase          (phs_seq_phase),
    .reg_slicer_mode        (reg_top_port_config.slicer_mode),
    .top_seq_training       (top_seq_training),
    .top_tr_training        (top_tr_training),
    .top_pair_training      (top_pair_training)
);
