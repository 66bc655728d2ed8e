// APB4 register block

module bgt_apb_regs
  import bgt_pkg::*;
  import bgt_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_ready_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_PROT_W-1:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    input phase_e phs_reg_phase,
    input role_e phs_reg_role,
    input logic phs_reg_illegal,
    input logic seq_reg_loc_rcvr_status,
    input seq_status_t seq_reg_status,
    input pair_average_t [NUM_PAIRS-1:0] seq_reg_average,
    input afe_phase_t tr_reg_phase_cmd,
    input logic [TIMING_PHASE_W-1:0] tr_reg_phase,
    input logic signed [TIMING_FREQ_W-1:0] tr_reg_freq,
    input afe_gain_t agc_reg_gain,
    input port_events_t top_reg_events,
    input pair_events_t [NUM_PAIRS-1:0] pair_reg_events,
    input logic [NUM_PAIRS-1:0][COEF_SLOTS-1:0][COEF_DATA_W-1:0] pair_reg_coef_rdata,
    output port_config_t reg_top_port_config,
    output slicer_mode_e reg_top_slicer_mode_next,
    output pair_config_t [NUM_PAIRS-1:0] reg_pair_config,
    output coef_req_t reg_pair_coef_req,
    output coef_init_t reg_pair_coef_init,
    output seq_config_t reg_seq_config,
    output sched_step_t [SCHED_STEPS-1:0] reg_seq_sched,
    output timing_config_t reg_tr_config,
    output agc_config_t reg_agc_config,
    output logic reg_seq_retrain,
    output logic reg_tr_phase_load,
    output logic reg_agc_gain_load
);

  reg_decode_t                     apb_decode;
  reg_decode_t                     apb_decode_s1;
  reg_select_e                     reg_select;
  coef_cmd_e                       write_cmd;
  logic                            apb_access;
  logic                            read_access;
  logic                            addr_read_only;
  logic                            write_error;
  logic                            apb_error;
  logic                            apb_stall;
  logic                            apb_complete;
  logic                            write_ok;
  reg_word_t                       local_rdata;
  reg_word_t                       cfg_apb_rdata;
  reg_word_t                       sch_apb_rdata;
  reg_word_t                       cnt_apb_rdata;
  logic        [   PAIR_IDX_W-1:0] average_pair;

  logic        [  COEF_UNIT_W-1:0] coef_unit;
  logic        [   PAIR_IDX_W-1:0] coef_pair;
  logic        [COEF_FILTER_W-1:0] coef_filter;
  logic        [   COEF_TAP_W-1:0] coef_tap;
  logic        [  COEF_DATA_W-1:0] coef_wdata;
  logic                            coef_issue;
  logic                            coef_addr_valid;
  logic                            coef_busy;
  reg_word_t                       coef_rdata;

  logic                            unused_apb_bits;

  // Decode the word address
  bgt_regs_decode u_decode (
      .apb_dec_word   (paddr[APB_ADDR_W-1:WORD_LSB]),
      .dec_regs_decode(apb_decode)
  );

  // Hold the decode for the access phase
  // This flop has no reset because a transfer kept up through a reset must
  // find its decode in cycle 0. It is read only in an access phase, and APB4
  // keeps psel high and paddr stable in the cycle before every access phase.
  always_ff @(posedge clk) begin
    if (psel) begin
      apb_decode_s1 <= apb_decode;
    end
  end

  assign reg_select = apb_decode_s1.select;
  assign average_pair = apb_decode_s1.index[PAIR_IDX_W-1:0];

  // Sort out failed transfers
  assign write_cmd = coef_cmd_e'(pwdata[COEF_CMD_W-1:0]);

  always_comb begin
    case (reg_select)
      SEL_ID, SEL_STATUS, SEL_COEF_RDATA, SEL_MSE, SEL_SIGNAL, SEL_RESIDUAL, SEL_POLARITY,
          SEL_TIMING_PHASE, SEL_TIMING_FREQ, SEL_COLLAPSE_START:
      addr_read_only = 1'b1;
      default: addr_read_only = 1'b0;
    endcase
  end

  assign write_error = pwrite && (addr_read_only || (pstrb != '1) ||
      ((reg_select == SEL_COEF_CMD) && !coef_addr_valid &&
       ((write_cmd == COEF_CMD_READ) || (write_cmd == COEF_CMD_LOAD))));

  assign apb_error = (reg_select == SEL_NONE) || write_error;

  // Hold COEF_RDATA reads and COEF_CMD writes while busy
  assign apb_access = psel && penable;
  assign apb_stall = apb_access && coef_busy &&
      (((reg_select == SEL_COEF_RDATA) && !pwrite) || ((reg_select == SEL_COEF_CMD) && pwrite));

  // Answer nothing while in reset
  assign pready = rst_ready_n && !apb_stall;
  assign pslverr = apb_access && pready && apb_error;
  assign apb_complete = apb_access && pready;
  assign write_ok = apb_complete && pwrite && !apb_error;

  // Configuration registers
  bgt_regs_config u_config (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_cfg_select          (reg_select),
      .apb_cfg_write           (write_ok),
      .apb_cfg_wdata           (pwdata),
      .cfg_apb_rdata           (cfg_apb_rdata),
      .reg_top_port_config     (reg_top_port_config),
      .reg_top_slicer_mode_next(reg_top_slicer_mode_next),
      .reg_pair_config         (reg_pair_config),
      .reg_pair_coef_init      (reg_pair_coef_init),
      .reg_seq_config          (reg_seq_config),
      .reg_tr_config           (reg_tr_config),
      .reg_agc_config          (reg_agc_config),
      .reg_seq_retrain         (reg_seq_retrain),
      .reg_tr_phase_load       (reg_tr_phase_load),
      .reg_agc_gain_load       (reg_agc_gain_load)
  );

  // Schedule table
  bgt_regs_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_sch_decode(apb_decode_s1),
      .apb_sch_write (write_ok),
      .apb_sch_wdata (pwdata),
      .sch_apb_rdata (sch_apb_rdata),
      .reg_seq_sched (reg_seq_sched)
  );

  // Counters and sticky flags
  bgt_regs_counter_bank u_counter_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_cnt_decode (apb_decode_s1),
      .apb_cnt_write  (write_ok),
      .apb_cnt_wdata  (pwdata),
      .phs_reg_illegal(phs_reg_illegal),
      .pair_reg_events(pair_reg_events),
      .top_reg_events (top_reg_events),
      .cnt_apb_rdata  (cnt_apb_rdata)
  );

  // Capture the coefficient address and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_unit   <= '0;
      coef_pair   <= '0;
      coef_filter <= '0;
      coef_tap    <= '0;
    end else if (write_ok && (reg_select == SEL_COEF_ADDR)) begin
      coef_unit   <= pwdata[COEF_UNIT_LSB+:COEF_UNIT_W];
      coef_pair   <= pwdata[COEF_PAIR_LSB+:PAIR_IDX_W];
      coef_filter <= pwdata[COEF_FILTER_LSB+:COEF_FILTER_W];
      coef_tap    <= pwdata[COEF_TAP_LSB+:COEF_TAP_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_wdata <= '0;
    end else if (write_ok && (reg_select == SEL_COEF_WDATA)) begin
      coef_wdata <= pwdata[COEF_DATA_W-1:0];
    end
  end

  // Start a READ or LOAD
  assign coef_issue = write_ok && (reg_select == SEL_COEF_CMD) &&
      ((write_cmd == COEF_CMD_READ) || (write_cmd == COEF_CMD_LOAD));

  bgt_regs_coef_access u_coef_access (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_coef_issue     (coef_issue),
      .regs_coef_cmd       (write_cmd),
      .regs_coef_unit      (coef_unit),
      .regs_coef_pair      (coef_pair),
      .regs_coef_filter    (coef_filter),
      .regs_coef_tap       (coef_tap),
      .regs_coef_wdata     (coef_wdata),
      .pair_coef_rdata     (pair_reg_coef_rdata),
      .coef_regs_addr_valid(coef_addr_valid),
      .coef_regs_busy      (coef_busy),
      .coef_regs_rdata     (coef_rdata),
      .coef_pair_req       (reg_pair_coef_req)
  );

  // Read the identifier, status, averages, timing loop, start bits and coefficient words
  always_comb begin
    local_rdata = '0;
    case (reg_select)
      SEL_ID:           local_rdata = ID_VALUE;
      SEL_STATUS: begin
        local_rdata[STATUS_PHASE_LSB+:$bits(phase_e)] = phs_reg_phase;
        local_rdata[STATUS_ROLE_BIT] = phs_reg_role;
        local_rdata[STATUS_LOC_RCVR_BIT] = seq_reg_loc_rcvr_status;
        local_rdata[STATUS_STEP_LSB+:SCHED_INDEX_W] = seq_reg_status.step;
        local_rdata[STATUS_FAR_END_BIT] = seq_reg_status.far_end;
        local_rdata[STATUS_HOLDOFF_LSB+:NUM_PAIRS] = seq_reg_status.holdoff;
        local_rdata[STATUS_PHASE_CMD_LSB+:AFE_PHASE_W] = tr_reg_phase_cmd;
        local_rdata[STATUS_GAIN_CODE_LSB+:AFE_GAIN_W] = agc_reg_gain;
      end
      SEL_MSE:          local_rdata[AVERAGE_W-1:0] = seq_reg_average[average_pair].mse;
      SEL_SIGNAL:       local_rdata[AVERAGE_W-1:0] = seq_reg_average[average_pair].signal;
      SEL_RESIDUAL:     local_rdata[AVERAGE_W-1:0] = seq_reg_average[average_pair].residual;
      SEL_POLARITY:     local_rdata = APB_DATA_W'(seq_reg_average[average_pair].polarity);
      SEL_TIMING_PHASE: local_rdata[TIMING_PHASE_W-1:0] = tr_reg_phase;
      SEL_TIMING_FREQ:  local_rdata = tr_reg_freq;
      SEL_COLLAPSE_START: local_rdata[NUM_PAIRS-1:0] = seq_reg_status.alt_start;
      SEL_COEF_ADDR: begin
        local_rdata[COEF_TAP_LSB+:COEF_TAP_W]       = coef_tap;
        local_rdata[COEF_FILTER_LSB+:COEF_FILTER_W] = coef_filter;
        local_rdata[COEF_PAIR_LSB+:PAIR_IDX_W]      = coef_pair;
        local_rdata[COEF_UNIT_LSB+:COEF_UNIT_W]     = coef_unit;
      end
      SEL_COEF_WDATA:   local_rdata[COEF_DATA_W-1:0] = coef_wdata;
      SEL_COEF_RDATA:   local_rdata = coef_rdata;
      SEL_COEF_CMD:     local_rdata[0] = coef_busy;
      default:          local_rdata = '0;
    endcase
  end

  // Return zero outside the access phase of a read that does not fail
  // Only an unmapped address fails a read. Testing the select alone keeps
  // pwdata and pstrb off the path to prdata.
  assign read_access = apb_access && !pwrite && (reg_select != SEL_NONE);
  assign prdata = read_access ? (local_rdata | cfg_apb_rdata | sch_apb_rdata | cnt_apb_rdata) : '0;

  // PPROT and the byte offset are ignored. They are folded into one unused
  // net so that lint accepts them.
  assign unused_apb_bits = ^{pprot, paddr[WORD_LSB-1:0]};

endmodule
