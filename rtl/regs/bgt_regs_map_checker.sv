// Register map checker

module bgt_regs_map_checker
  import bgt_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic           [    APB_ADDR_W-1:0] paddr,
    input logic           [    APB_DATA_W-1:0] pwdata,
    input logic           [    APB_DATA_W-1:0] prdata,
    input logic                                pready,
    input logic                                pslverr,
    input phase_e                              phs_reg_phase,
    input role_e                               phs_reg_role,
    input logic                                seq_reg_loc_rcvr_status,
    input seq_status_t                         seq_reg_status,
    input pair_average_t  [     NUM_PAIRS-1:0] seq_reg_average,
    input afe_phase_t                          tr_reg_phase_cmd,
    input logic           [TIMING_PHASE_W-1:0] tr_reg_phase,
    input logic signed    [ TIMING_FREQ_W-1:0] tr_reg_freq,
    input afe_gain_t                           agc_reg_gain,
    input port_events_t                        top_reg_events,
    input logic           [    APB_DATA_W-1:0] cnt_sticky_word,
    input port_config_t                        reg_top_port_config,
    input pair_config_t   [     NUM_PAIRS-1:0] reg_pair_config,
    input coef_init_t                          reg_pair_coef_init,
    input seq_config_t                         reg_seq_config,
    input sched_step_t    [   SCHED_STEPS-1:0] reg_seq_sched,
    input timing_config_t                      reg_tr_config,
    input agc_config_t                         reg_agc_config,
    input logic                                reg_seq_retrain,
    input logic                                reg_tr_phase_load,
    input logic                                reg_agc_gain_load
);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  typedef struct packed {
    addr_t addr;
    word_t reset;
    word_t bits;
  } rw_entry_t;

  localparam int WORD_LSB = 2;
  localparam int FIXED_WORDS = 33;
  localparam int RW_WORDS = FIXED_WORDS + 2 * SCHED_STEPS;
  localparam int FFE_INIT_MAX = 524255;
  localparam int GAIN_INIT_MAX = 1048567;

  // Named registers
  localparam addr_t ADDR_ID = 'h000;
  localparam addr_t ADDR_CTRL = 'h004;
  localparam addr_t ADDR_STATUS = 'h008;
  localparam addr_t ADDR_AFE = 'h00C;
  localparam addr_t ADDR_SHAPER = 'h010;
  localparam addr_t ADDR_DESKEW = 'h014;
  localparam addr_t ADDR_CANCEL_SHIFT = 'h018;
  localparam addr_t ADDR_FFE_MAIN_INIT = 'h034;
  localparam addr_t ADDR_GAIN_INIT = 'h038;
  localparam addr_t ADDR_RETRAIN = 'h03C;
  localparam addr_t ADDR_ADAPT_CTRL = 'h070;
  localparam addr_t ADDR_ADAPT_STEP = 'h074;
  localparam addr_t ADDR_FREEZE = 'h078;
  localparam addr_t ADDR_STICKY = 'h07C;
  localparam addr_t ADDR_TIMING_GAIN = 'h100;
  localparam addr_t ADDR_TIMING_TARGET = 'h104;
  localparam addr_t ADDR_TIMING_SCALE = 'h108;
  localparam addr_t ADDR_TIMING_PHASE = 'h10C;
  localparam addr_t ADDR_TIMING_FREQ = 'h110;
  localparam addr_t ADDR_TIMING_LIMIT = 'h114;
  localparam addr_t ADDR_MSE = 'h0C0;
  localparam addr_t ADDR_SIGNAL = 'h0D0;
  localparam addr_t ADDR_RESIDUAL = 'h0E0;
  localparam addr_t ADDR_POLARITY = 'h0F0;
  localparam addr_t ADDR_AGC_CTRL = 'h120;
  localparam addr_t ADDR_AGC_BAND = 'h124;
  localparam addr_t ADDR_SCHED_START = 'h140;
  localparam addr_t ADDR_TIMERS = 'h144;
  localparam addr_t ADDR_STATUS_HOLD = 'h148;
  localparam addr_t ADDR_HOLD_TIMES = 'h14C;
  localparam addr_t ADDR_AVERAGE = 'h150;
  localparam addr_t ADDR_MSE_OK_PAM5 = 'h160;
  localparam addr_t ADDR_MSE_FAIL_PAM5 = 'h164;
  localparam addr_t ADDR_MSE_OK_TRAINING = 'h168;
  localparam addr_t ADDR_MSE_FAIL_TRAINING = 'h16C;
  localparam addr_t ADDR_SIGNAL_PAM5 = 'h170;
  localparam addr_t ADDR_SIGNAL_TRAINING = 'h174;
  localparam addr_t ADDR_FAR_END_LEVEL = 'h178;
  localparam addr_t ADDR_MSE_GATE = 'h17C;
  localparam addr_t ADDR_COLLAPSE_HOLD = 'h180;
  localparam addr_t ADDR_COLLAPSE_STEP = 'h184;
  localparam addr_t ADDR_FFE_ALT_PRE_INIT = 'h188;
  localparam addr_t ADDR_FFE_ALT_POST_INIT = 'h18C;
  localparam addr_t ADDR_COLLAPSE_START = 'h190;
  localparam addr_t ADDR_STEP = 'h200;

  // Read-write words: offset, reset value and stored bits
  localparam rw_entry_t FIXED_MAP[FIXED_WORDS] = '{
      '{ADDR_CTRL, 32'h0000_0000, 32'h0000_0013},
      '{ADDR_AFE, 32'h0000_2000, 32'h0001_3F7F},
      '{ADDR_SHAPER, 32'h0000_2060, 32'h0000_7F7F},
      '{ADDR_DESKEW, 32'h0000_0000, 32'h0000_FFFF},
      '{ADDR_CANCEL_SHIFT, 32'h0000_0000, 32'h7777_7777},
      '{ADDR_FFE_MAIN_INIT, 32'h0004_0000, 32'h000F_FFFF},
      '{ADDR_GAIN_INIT, 32'h0003_0000, 32'h000F_FFFF},
      '{ADDR_ADAPT_CTRL, 32'h0000_0000, 32'h8000_077F},
      '{ADDR_ADAPT_STEP, 32'h0000_0000, 32'h01FF_FFFF},
      '{ADDR_FREEZE, 32'h0000_0000, 32'h8000_001F},
      '{ADDR_TIMING_GAIN, 32'h0005_9CA4, 32'h000F_FFFF},
      '{ADDR_TIMING_TARGET, 32'h0000_0000, 32'hFFFF_FFFF},
      '{ADDR_TIMING_SCALE, 32'h0000_1010, 32'h0000_1F1F},
      '{ADDR_TIMING_LIMIT, 32'h0000_1000, 32'h007F_FFFF},
      '{ADDR_AGC_CTRL, 32'h0000_1008, 32'h0000_FF0F},
      '{ADDR_AGC_BAND, 32'h0140_00A0, 32'h03FF_03FF},
      '{ADDR_SCHED_START, 32'h0F8F_0F30, 32'h0FFF_0FFF},
      '{ADDR_TIMERS, 32'h0400_0004, 32'hFFFF_FFFF},
      '{ADDR_STATUS_HOLD, 32'h0800_2000, 32'hFFFF_FFFF},
      '{ADDR_HOLD_TIMES, 32'h0100_0400, 32'hFFFF_FFFF},
      '{ADDR_AVERAGE, 32'h00FF_088A, 32'h00FF_0FFF},
      '{ADDR_MSE_OK_PAM5, 32'h0008_2000, 32'h7FFF_FFFF},
      '{ADDR_MSE_FAIL_PAM5, 32'h0010_3000, 32'h7FFF_FFFF},
      '{ADDR_MSE_OK_TRAINING, 32'h0008_2000, 32'h7FFF_FFFF},
      '{ADDR_MSE_FAIL_TRAINING, 32'h0033_3000, 32'h7FFF_FFFF},
      '{ADDR_SIGNAL_PAM5, 32'h0080_0000, 32'h7FFF_FFFF},
      '{ADDR_SIGNAL_TRAINING, 32'h0080_0000, 32'h7FFF_FFFF},
      '{ADDR_FAR_END_LEVEL, 32'h0019_0000, 32'h7FFF_FFFF},
      '{ADDR_MSE_GATE, 32'h0020_4D5C, 32'h7FFF_FFFF},
      '{ADDR_COLLAPSE_HOLD, 32'h8000_2000, 32'hFFFF_FFFF},
      '{ADDR_COLLAPSE_STEP, 32'h0000_000C, 32'h0000_000F},
      '{ADDR_FFE_ALT_PRE_INIT, 32'h0003_0000, 32'h000F_FFFF},
      '{ADDR_FFE_ALT_POST_INIT, 32'h000F_0000, 32'h000F_FFFF}
  };

  // Reset schedule, STEP_CTRL and STEP_SHIFT of steps 0 to 15
  localparam word_t STEP_CTRL_RESET[SCHED_STEPS] = '{
      32'h0010_0020,
      32'h0020_021C,
      32'h0000_241C,
      32'h0008_0E60,
      32'h0008_0F03,
      32'h0008_0F03,
      32'h0020_4C1F,
      32'h0000_641F,
      32'h0010_0020,
      32'h0020_0103,
      32'h0010_1103,
      32'h0040_0173,
      32'h0020_011B,
      32'h0020_001F,
      32'h0000_A01F,
      32'h0000_241F
  };

  localparam word_t STEP_SHIFT_RESET[SCHED_STEPS] = '{
      32'h0000_0000,
      32'h0084_1400,
      32'h0094_9C00,
      32'h0000_0000,
      32'h0000_00E7,
      32'h0000_0108,
      32'h0094_9D08,
      32'h00A5_214A,
      32'h0000_0000,
      32'h0000_00E7,
      32'h0000_014A,
      32'h0080_0108,
      32'h0084_154A,
      32'h0094_9D29,
      32'h00A5_214A,
      32'h00A5_214A
  };

  localparam word_t STEP_CTRL_BITS = 32'hFFFF_FF7F;
  localparam word_t STEP_SHIFT_BITS = 32'h01FF_FFFF;
  localparam word_t STICKY_BITS = 32'h0000_0F1F;

  // Build the table of every read-write word
  function automatic rw_entry_t map_entry(int entry);
    int step;
    if (entry < FIXED_WORDS) return FIXED_MAP[entry];
    step = (entry - FIXED_WORDS) / 2;
    if ((entry - FIXED_WORDS) % 2 == 0) begin
      return '{ADDR_STEP + addr_t'(8 * step), STEP_CTRL_RESET[step], STEP_CTRL_BITS};
    end
    return '{ADDR_STEP + addr_t'(8 * step + 4), STEP_SHIFT_RESET[step], STEP_SHIFT_BITS};
  endfunction

  // Apply the clamps that a write makes
  function automatic word_t stored_value(addr_t addr, word_t data);
    word_t value = data;
    int    signed_init;
    case (addr)
      ADDR_DESKEW: begin
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          if (int'(value[4*pair+:4]) > DESKEW_MAX) value[4*pair+:4] = 4'(DESKEW_MAX);
        end
      end
      ADDR_FFE_MAIN_INIT, ADDR_FFE_ALT_PRE_INIT, ADDR_FFE_ALT_POST_INIT: begin
        signed_init = int'($signed(data[19:0]));
        if (signed_init > FFE_INIT_MAX) signed_init = FFE_INIT_MAX;
        if (signed_init < -FFE_INIT_MAX) signed_init = -FFE_INIT_MAX;
        value = word_t'(signed_init);
      end
      ADDR_GAIN_INIT: begin
        if (int'(data[19:0]) > GAIN_INIT_MAX) value = word_t'(GAIN_INIT_MAX);
      end
      default: ;
    endcase
    return value;
  endfunction

  logic        edge_seen;
  word_t       status_expected;
  logic  [1:0] average_pair;
  word_t       polarity_word;
  logic        apb_complete;
  addr_t       word_addr;
  logic        write_done;
  logic        read_done;
  word_t       model           [RW_WORDS];
  int          entry_hit;
  word_t       sticky_model;
  word_t       sticky_set;
  logic        retrain_written;
  logic        afe_written;
  logic        retrain_c1;
  logic        afe_c1;

  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Classify the transfer
  assign apb_complete = psel && penable && pready;
  assign word_addr = {paddr[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign write_done = apb_complete && pwrite && !pslverr;
  assign read_done = apb_complete && !pwrite && !pslverr;

  always_comb begin
    entry_hit = -1;
    for (int entry = 0; entry < RW_WORDS; entry++) begin
      if (map_entry(entry).addr == word_addr) entry_hit = entry;
    end
  end

  // Keep every read-write word as written
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < RW_WORDS; entry++) model[entry] <= map_entry(entry).reset;
    end else if (write_done && (entry_hit >= 0)) begin
      model[entry_hit] <= stored_value(word_addr, pwdata) & map_entry(entry_hit).bits;
    end
  end

  // Set STICKY with the events and clear it by writing 1
  always_comb begin
    sticky_set       = '0;
    sticky_set[0]    = top_reg_events.maxwait;
    sticky_set[1]    = top_reg_events.retrain;
    sticky_set[2]    = top_reg_events.rail_step;
    sticky_set[3]    = top_reg_events.timing_limit;
    sticky_set[4]    = top_reg_events.freq_clamp;
    sticky_set[11:8] = top_reg_events.overload;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_model <= '0;
    end else if (write_done && (word_addr == ADDR_STICKY)) begin
      sticky_model <= (sticky_model & ~(pwdata & STICKY_BITS)) | sticky_set;
    end else begin
      sticky_model <= sticky_model | sticky_set;
    end
  end

  // Record the writes that pulse in C1
  assign retrain_written = write_done && (word_addr == ADDR_RETRAIN) && pwdata[0];
  assign afe_written = write_done && (word_addr == ADDR_AFE);

  always @(posedge clk) begin
    if (!rst_n) begin
      retrain_c1 <= 1'b0;
      afe_c1     <= 1'b0;
    end else begin
      retrain_c1 <= retrain_written;
      afe_c1     <= afe_written;
    end
  end

  // Assemble STATUS from the unit outputs
  always_comb begin
    status_expected        = '0;
    status_expected[1:0]   = phs_reg_phase;
    status_expected[2]     = phs_reg_role;
    status_expected[3]     = seq_reg_loc_rcvr_status;
    status_expected[7:4]   = seq_reg_status.step;
    status_expected[8]     = seq_reg_status.far_end;
    status_expected[15:12] = seq_reg_status.holdoff;
    status_expected[22:16] = tr_reg_phase_cmd;
    status_expected[29:24] = agc_reg_gain;
  end

  assign average_pair  = paddr[3:2];
  assign polarity_word = APB_DATA_W'($signed(seq_reg_average[average_pair].polarity));

  // Look up a word of the model by offset
  function automatic word_t held(addr_t addr);
    for (int entry = 0; entry < RW_WORDS; entry++) begin
      if (map_entry(entry).addr == addr) return model[entry];
    end
    return '0;
  endfunction

  // Name the words of the model
  word_t ctrl_held;
  word_t afe_held;
  word_t shaper_held;
  word_t deskew_held;
  word_t cancel_shift_held;
  word_t ffe_main_init_held;
  word_t gain_init_held;
  word_t adapt_ctrl_held;
  word_t adapt_step_held;
  word_t freeze_held;
  word_t timing_gain_held;
  word_t timing_target_held;
  word_t timing_scale_held;
  word_t timing_limit_held;
  word_t agc_ctrl_held;
  word_t agc_band_held;
  word_t sched_start_held;
  word_t timers_held;
  word_t status_hold_held;
  word_t hold_times_held;
  word_t average_held;
  word_t mse_ok_pam5_held;
  word_t mse_fail_pam5_held;
  word_t mse_ok_training_held;
  word_t mse_fail_training_held;
  word_t signal_pam5_held;
  word_t signal_training_held;
  word_t far_end_level_held;
  word_t mse_gate_held;
  word_t collapse_hold_held;
  word_t collapse_step_held;
  word_t ffe_alt_pre_init_held;
  word_t ffe_alt_post_init_held;
  word_t step_ctrl_held[SCHED_STEPS];
  word_t step_shift_held[SCHED_STEPS];

  always_comb begin
    ctrl_held = held(ADDR_CTRL);
    afe_held = held(ADDR_AFE);
    shaper_held = held(ADDR_SHAPER);
    deskew_held = held(ADDR_DESKEW);
    cancel_shift_held = held(ADDR_CANCEL_SHIFT);
    ffe_main_init_held = held(ADDR_FFE_MAIN_INIT);
    gain_init_held = held(ADDR_GAIN_INIT);
    adapt_ctrl_held = held(ADDR_ADAPT_CTRL);
    adapt_step_held = held(ADDR_ADAPT_STEP);
    freeze_held = held(ADDR_FREEZE);
    timing_gain_held = held(ADDR_TIMING_GAIN);
    timing_target_held = held(ADDR_TIMING_TARGET);
    timing_scale_held = held(ADDR_TIMING_SCALE);
    timing_limit_held = held(ADDR_TIMING_LIMIT);
    agc_ctrl_held = held(ADDR_AGC_CTRL);
    agc_band_held = held(ADDR_AGC_BAND);
    sched_start_held = held(ADDR_SCHED_START);
    timers_held = held(ADDR_TIMERS);
    status_hold_held = held(ADDR_STATUS_HOLD);
    hold_times_held = held(ADDR_HOLD_TIMES);
    average_held = held(ADDR_AVERAGE);
    mse_ok_pam5_held = held(ADDR_MSE_OK_PAM5);
    mse_fail_pam5_held = held(ADDR_MSE_FAIL_PAM5);
    mse_ok_training_held = held(ADDR_MSE_OK_TRAINING);
    mse_fail_training_held = held(ADDR_MSE_FAIL_TRAINING);
    signal_pam5_held = held(ADDR_SIGNAL_PAM5);
    signal_training_held = held(ADDR_SIGNAL_TRAINING);
    far_end_level_held = held(ADDR_FAR_END_LEVEL);
    mse_gate_held = held(ADDR_MSE_GATE);
    collapse_hold_held = held(ADDR_COLLAPSE_HOLD);
    collapse_step_held = held(ADDR_COLLAPSE_STEP);
    ffe_alt_pre_init_held = held(ADDR_FFE_ALT_PRE_INIT);
    ffe_alt_post_init_held = held(ADDR_FFE_ALT_POST_INIT);
    for (int step = 0; step < SCHED_STEPS; step++) begin
      step_ctrl_held[step]  = held(ADDR_STEP + addr_t'(8 * step));
      step_shift_held[step] = held(ADDR_STEP + addr_t'(8 * step + 4));
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Read every read-write word as written, clamped and masked
  a_rw_read :
  assert property (edge_seen && read_done && (entry_hit >= 0) |-> prdata == model[entry_hit]);

  // Read the identifier and the status words as the units hold them
  a_id_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_ID) |-> prdata == 32'h4247_5403);

  a_status_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_STATUS) |->
                   prdata == status_expected);

  a_average_read :
  assert property (edge_seen && read_done && (word_addr[11:4] >= ADDR_MSE[11:4]) &&
                   (word_addr[11:4] <= ADDR_RESIDUAL[11:4]) |->
                   prdata == ((word_addr[11:4] == ADDR_MSE[11:4]) ?
                              {1'b0, seq_reg_average[average_pair].mse} :
                              (word_addr[11:4] == ADDR_SIGNAL[11:4]) ?
                              {1'b0, seq_reg_average[average_pair].signal} :
                              {1'b0, seq_reg_average[average_pair].residual}));

  a_polarity_read :
  assert property (edge_seen && read_done && (word_addr[11:4] == ADDR_POLARITY[11:4]) |->
                   prdata == polarity_word);

  a_timing_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_TIMING_PHASE) |->
                   prdata == {9'b0, tr_reg_phase});

  a_frequency_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_TIMING_FREQ) |->
                   prdata == word_t'(tr_reg_freq));

  a_collapse_start_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_COLLAPSE_START) |->
                   prdata == {28'b0, seq_reg_status.alt_start});

  // Read RETRAIN as zero
  a_retrain_reads_zero :
  assert property (edge_seen && read_done && (word_addr == ADDR_RETRAIN) |-> prdata == '0);

  // Keep STICKY set over a same-cycle clear
  a_sticky_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_STICKY) |-> prdata == sticky_model);

  a_sticky_held :
  assert property (edge_seen |-> cnt_sticky_word == sticky_model);

  // Pulse only in the cycle after the write that asks for it
  a_retrain_pulse :
  assert property (edge_seen |-> reg_seq_retrain == retrain_c1);

  a_phase_load_pulse :
  assert property (edge_seen |-> reg_tr_phase_load == afe_c1);

  a_gain_load_pulse :
  assert property (edge_seen |-> reg_agc_gain_load == afe_c1);

  // Drive the unit settings from the words held in the same cycle
  a_port_config :
  assert property (edge_seen |->
                   (reg_top_port_config.slicer_mode == slicer_mode_e'(ctrl_held[1:0])) &&
                   (reg_top_port_config.afe_phase == afe_held[6:0]) &&
                   (reg_top_port_config.afe_gain == afe_held[13:8]) &&
                   (reg_top_port_config.shaper_main == shaper_held[6:0]) &&
                   (reg_top_port_config.shaper_post == shaper_held[14:8]));

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    a_pair_config :
    assert property (edge_seen |->
                     (reg_pair_config[pair].deskew == deskew_held[4*pair+:4]) &&
                     (reg_pair_config[pair].echo_shift == cancel_shift_held[8*pair+:3]) &&
                     (reg_pair_config[pair].next_shift == cancel_shift_held[8*pair+4+:3]));
  end

  a_coef_init :
  assert property (edge_seen |->
                   (reg_pair_coef_init.ffe_main == ffe_main_init_held[19:0]) &&
                   (reg_pair_coef_init.gain == gain_init_held[19:0]) &&
                   (reg_pair_coef_init.ffe_alt_pre == ffe_alt_pre_init_held[19:0]) &&
                   (reg_pair_coef_init.ffe_alt_post == ffe_alt_post_init_held[19:0]));

  a_software_control :
  assert property (edge_seen |->
                   (reg_seq_config.software == adapt_ctrl_held[31]) &&
                   (reg_seq_config.software_adapt.enable == adapt_ctrl_held[4:0]) &&
                   (reg_seq_config.software_adapt.residual == adapt_ctrl_held[8]) &&
                   (reg_seq_config.software_adapt.step == adapt_step_held[24:0]));

  a_software_step :
  assert property (edge_seen |->
                   32'(reg_seq_config.software_ctrl) == (adapt_ctrl_held & 32'h0000_077F));

  a_freeze_global :
  assert property (edge_seen |-> reg_seq_config.freeze == (freeze_held[4:0] | {5{freeze_held[31]}}));

  a_restart_and_start :
  assert property (edge_seen |->
                   (reg_seq_config.warm_restart == ctrl_held[4]) &&
                   (reg_seq_config.start[0][1] == sched_start_held[3:0]) &&
                   (reg_seq_config.start[0][2] == sched_start_held[7:4]) &&
                   (reg_seq_config.start[0][3] == sched_start_held[11:8]) &&
                   (reg_seq_config.start[1][1] == sched_start_held[19:16]) &&
                   (reg_seq_config.start[1][2] == sched_start_held[23:20]) &&
                   (reg_seq_config.start[1][3] == sched_start_held[27:24]));

  a_hold_times :
  assert property (edge_seen |->
                   ({reg_seq_config.maxwait, reg_seq_config.minwait} == timers_held) &&
                   ({reg_seq_config.fail_hold, reg_seq_config.ok_hold} == status_hold_held) &&
                   ({reg_seq_config.overload_fail, reg_seq_config.far_end_hold} ==
                    hold_times_held));

  a_averages :
  assert property (edge_seen |->
                   (reg_seq_config.mse_shift == average_held[3:0]) &&
                   (reg_seq_config.signal_shift == average_held[7:4]) &&
                   (reg_seq_config.residual_shift == average_held[11:8]) &&
                   (reg_seq_config.status_pairs == average_held[19:16]) &&
                   (reg_seq_config.timing_pairs == average_held[23:20]));

  a_thresholds :
  assert property (edge_seen |->
                   (reg_seq_config.threshold[0].mse_ok == mse_ok_pam5_held[30:0]) &&
                   (reg_seq_config.threshold[0].mse_fail == mse_fail_pam5_held[30:0]) &&
                   (reg_seq_config.threshold[0].signal == signal_pam5_held[30:0]) &&
                   (reg_seq_config.threshold[1].mse_ok == mse_ok_training_held[30:0]) &&
                   (reg_seq_config.threshold[1].mse_fail == mse_fail_training_held[30:0]) &&
                   (reg_seq_config.threshold[1].signal == signal_training_held[30:0]) &&
                   (reg_seq_config.far_end_level == far_end_level_held[30:0]) &&
                   (reg_seq_config.mse_gate == mse_gate_held[30:0]));

  a_collapse_config :
  assert property (edge_seen |->
                   ({reg_seq_config.collapse_slow_hold, reg_seq_config.collapse_failing_hold} ==
                    collapse_hold_held) &&
                   (reg_seq_config.collapse_step == collapse_step_held[3:0]));

  a_timing_config :
  assert property (edge_seen |->
                   (reg_tr_config.kp_acquire == timing_gain_held[4:0]) &&
                   (reg_tr_config.ki_acquire == timing_gain_held[9:5]) &&
                   (reg_tr_config.kp_track == timing_gain_held[14:10]) &&
                   (reg_tr_config.ki_track == timing_gain_held[19:15]) &&
                   (reg_tr_config.scale[0] == timing_scale_held[4:0]) &&
                   (reg_tr_config.scale[1] == timing_scale_held[12:8]) &&
                   (reg_tr_config.target[0] == timing_target_held[15:0]) &&
                   (reg_tr_config.target[1] == timing_target_held[31:16]) &&
                   (reg_tr_config.freq_limit == timing_limit_held[22:0]) &&
                   (reg_tr_config.pairs == average_held[23:20]));

  a_agc_config :
  assert property (edge_seen |->
                   (reg_agc_config.window == agc_ctrl_held[3:0]) &&
                   (reg_agc_config.rail_limit == agc_ctrl_held[15:8]) &&
                   (reg_agc_config.low == agc_band_held[9:0]) &&
                   (reg_agc_config.high == agc_band_held[25:16]) &&
                   (reg_agc_config.gain_override == afe_held[16]));

  for (genvar step = 0; step < SCHED_STEPS; step++) begin : g_step
    a_schedule :
    assert property (edge_seen |->
                     (32'(reg_seq_sched[step].ctrl) == step_ctrl_held[step]) &&
                     (reg_seq_sched[step].step == step_shift_held[step][24:0]));
  end

endmodule

bind bgt_apb_regs bgt_regs_map_checker u_map_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .paddr                  (paddr),
    .pwdata                 (pwdata),
    .prdata                 (prdata),
    .pready                 (pready),
    .pslverr                (pslverr),
    .phs_reg_phase          (phs_reg_phase),
    .phs_reg_role           (phs_reg_role),
    .seq_reg_loc_rcvr_status(seq_reg_loc_rcvr_status),
    .seq_reg_status         (seq_reg_status),
    .seq_reg_average        (seq_reg_average),
    .tr_reg_phase_cmd       (tr_reg_phase_cmd),
    .tr_reg_phase           (tr_reg_phase),
    .tr_reg_freq            (tr_reg_freq),
    .agc_reg_gain           (agc_reg_gain),
    .top_reg_events         (top_reg_events),
    .cnt_sticky_word        (u_counter_bank.sticky_word),
    .reg_top_port_config    (reg_top_port_config),
    .reg_pair_config        (reg_pair_config),
    .reg_pair_coef_init     (reg_pair_coef_init),
    .reg_seq_config         (reg_seq_config),
    .reg_seq_sched          (reg_seq_sched),
    .reg_tr_config          (reg_tr_config),
    .reg_agc_config         (reg_agc_config),
    .reg_seq_retrain        (reg_seq_retrain),
    .reg_tr_phase_load      (reg_tr_phase_load),
    .reg_agc_gain_load      (reg_agc_gain_load)
);
