// APB4 register block

module bgt_apb_regs
  import bgt_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           rst_ready_n,
    input  logic                                                           psel,
    input  logic                                                           penable,
    input  logic                                                           pwrite,
    input  logic         [APB_ADDR_W-1:0]                                  paddr,
    input  logic         [APB_DATA_W-1:0]                                  pwdata,
    input  logic         [APB_STRB_W-1:0]                                  pstrb,
    input  logic         [APB_PROT_W-1:0]                                  pprot,
    output logic         [APB_DATA_W-1:0]                                  prdata,
    output logic                                                           pready,
    output logic                                                           pslverr,
    input  phase_e                                                         seq_reg_phase,
    input  role_e                                                          seq_reg_role,
    input  logic                                                           seq_reg_loc_rcvr_status,
    input  logic                                                           seq_reg_illegal,
    input  pair_events_t [ NUM_PAIRS-1:0]                                  pair_reg_events,
    input  logic         [ NUM_PAIRS-1:0][COEF_SLOTS-1:0][COEF_DATA_W-1:0] pair_reg_coef_rdata,
    output port_config_t                                                   reg_top_port_config,
    output pair_config_t [ NUM_PAIRS-1:0]                                  reg_pair_config,
    output coef_req_t                                                      reg_pair_coef_req,
    output adapt_ctrl_t                                                    reg_pair_adapt_ctrl
);

  localparam int WORD_LSB = 2;
  localparam int GROUP_LSB = WORD_LSB + PAIR_IDX_W;
  localparam int PAIR_FIELD_W = 4;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_AFE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHAPER = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_DESKEW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CANCEL_SHIFT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_ADDR = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_WDATA = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_RDATA = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_CMD = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ILLEGAL_PHASE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ILLEGAL_TX = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FFE_SAT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SUM_SAT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_CTRL = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_STEP = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_FREEZE = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLAMP = 12'h080;

  // Constant and reset words
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4247_5401;
  localparam logic [APB_DATA_W-1:0] AFE_RESET = 32'h0000_2000;
  localparam logic [APB_DATA_W-1:0] SHAPER_RESET = 32'h0000_2060;

  // Field positions
  localparam int CTRL_MODE_LSB = 0;
  localparam int STATUS_PHASE_LSB = 0;
  localparam int STATUS_ROLE_BIT = 2;
  localparam int STATUS_LOC_RCVR_BIT = 3;
  localparam int AFE_PHASE_LSB = 0;
  localparam int AFE_GAIN_LSB = 8;
  localparam int SHAPER_MAIN_LSB = 0;
  localparam int SHAPER_POST_LSB = 8;
  localparam int SHIFT_ECHO_LSB = 0;
  localparam int SHIFT_NEXT_LSB = 2;
  localparam int COEF_TAP_LSB = 0;
  localparam int COEF_FILTER_LSB = 8;
  localparam int COEF_PAIR_LSB = 12;
  localparam int COEF_UNIT_LSB = 16;
  localparam int COEF_UNIT_W = $bits(coef_unit_e);
  localparam int COEF_CMD_W = $bits(coef_cmd_e);
  localparam int ADAPT_MASK_LSB = 0;
  localparam int ADAPT_RESIDUAL_BIT = 8;
  localparam int ADAPT_STEP_LSB = 0;
  localparam int FREEZE_UNIT_LSB = 0;
  localparam int FREEZE_GLOBAL_BIT = 31;

  localparam port_config_t PORT_CONFIG_RESET = '{
      shaper_main: SHAPER_RESET[SHAPER_MAIN_LSB+:SHAPER_MAIN_W],
      shaper_post: SHAPER_RESET[SHAPER_POST_LSB+:SHAPER_POST_W],
      slicer_mode: SLICER_BY_PHASE,
      afe_phase: AFE_RESET[AFE_PHASE_LSB+:AFE_PHASE_W],
      afe_gain: AFE_RESET[AFE_GAIN_LSB+:AFE_GAIN_W]
  };

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_AFE,
    SEL_SHAPER,
    SEL_DESKEW,
    SEL_CANCEL_SHIFT,
    SEL_COEF_ADDR,
    SEL_COEF_WDATA,
    SEL_COEF_RDATA,
    SEL_COEF_CMD,
    SEL_CNT_ILLEGAL_PHASE,
    SEL_CNT_ILLEGAL_TX,
    SEL_CNT_FFE_SAT,
    SEL_CNT_SUM_SAT,
    SEL_ADAPT_CTRL,
    SEL_ADAPT_STEP,
    SEL_FREEZE,
    SEL_CNT_CLAMP
  } reg_select_e;

  logic        [        APB_ADDR_W-1:0] word_addr;
  logic        [APB_ADDR_W-1:GROUP_LSB] word_group;
  logic        [        PAIR_IDX_W-1:0] counter_pair;
  reg_select_e                          reg_select;
  coef_cmd_e                            write_cmd;
  logic                                 apb_access;
  logic                                 addr_read_only;
  logic                                 write_error;
  logic                                 apb_error;
  logic                                 apb_stall;
  logic                                 apb_complete;
  logic                                 write_ok;
  logic        [        APB_DATA_W-1:0] read_word;

  logic        [       COEF_UNIT_W-1:0] coef_unit;
  logic        [        PAIR_IDX_W-1:0] coef_pair;
  logic        [     COEF_FILTER_W-1:0] coef_filter;
  logic        [        COEF_TAP_W-1:0] coef_tap;
  logic        [       COEF_DATA_W-1:0] coef_wdata;
  logic                                 coef_issue;
  logic                                 coef_addr_valid;
  logic                                 coef_busy;
  logic        [        APB_DATA_W-1:0] coef_rdata;

  counter_t                             cnt_illegal_phase;
  counter_t    [         NUM_PAIRS-1:0] cnt_illegal_tx;
  counter_t    [         NUM_PAIRS-1:0] cnt_ffe_sat;
  counter_t    [         NUM_PAIRS-1:0] cnt_sum_sat;
  counter_t    [         NUM_PAIRS-1:0] cnt_clamp;

  logic        [       ADAPT_UNITS-1:0] adapt_mask;
  logic                                 adapt_residual;
  step_t       [       ADAPT_UNITS-1:0] adapt_step;
  logic        [       ADAPT_UNITS-1:0] freeze_unit;
  logic                                 freeze_global;

  logic                                 unused_apb_bits;

  // Decode the word address
  assign word_addr    = {paddr[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign word_group   = word_addr[APB_ADDR_W-1:GROUP_LSB];
  assign counter_pair = paddr[GROUP_LSB-1:WORD_LSB];

  always_comb begin
    case (word_addr)
      ADDR_ID: reg_select = SEL_ID;
      ADDR_CTRL: reg_select = SEL_CTRL;
      ADDR_STATUS: reg_select = SEL_STATUS;
      ADDR_AFE: reg_select = SEL_AFE;
      ADDR_SHAPER: reg_select = SEL_SHAPER;
      ADDR_DESKEW: reg_select = SEL_DESKEW;
      ADDR_CANCEL_SHIFT: reg_select = SEL_CANCEL_SHIFT;
      ADDR_COEF_ADDR: reg_select = SEL_COEF_ADDR;
      ADDR_COEF_WDATA: reg_select = SEL_COEF_WDATA;
      ADDR_COEF_RDATA: reg_select = SEL_COEF_RDATA;
      ADDR_COEF_CMD: reg_select = SEL_COEF_CMD;
      ADDR_CNT_ILLEGAL_PHASE: reg_select = SEL_CNT_ILLEGAL_PHASE;
      ADDR_ADAPT_CTRL: reg_select = SEL_ADAPT_CTRL;
      ADDR_ADAPT_STEP: reg_select = SEL_ADAPT_STEP;
      ADDR_FREEZE: reg_select = SEL_FREEZE;
      default: begin
        if (word_group == ADDR_CNT_ILLEGAL_TX[APB_ADDR_W-1:GROUP_LSB]) begin
          reg_select = SEL_CNT_ILLEGAL_TX;
        end else if (word_group == ADDR_CNT_FFE_SAT[APB_ADDR_W-1:GROUP_LSB]) begin
          reg_select = SEL_CNT_FFE_SAT;
        end else if (word_group == ADDR_CNT_SUM_SAT[APB_ADDR_W-1:GROUP_LSB]) begin
          reg_select = SEL_CNT_SUM_SAT;
        end else if (word_group == ADDR_CNT_CLAMP[APB_ADDR_W-1:GROUP_LSB]) begin
          reg_select = SEL_CNT_CLAMP;
        end else begin
          reg_select = SEL_NONE;
        end
      end
    endcase
  end

  // Sort out failed transfers
  assign write_cmd = coef_cmd_e'(pwdata[COEF_CMD_W-1:0]);

  assign addr_read_only = (reg_select == SEL_ID) || (reg_select == SEL_STATUS) ||
      (reg_select == SEL_COEF_RDATA);

  assign write_error = pwrite && (addr_read_only || (pstrb != '1) ||
      ((reg_select == SEL_COEF_CMD) && !coef_addr_valid &&
       ((write_cmd == COEF_CMD_READ) || (write_cmd == COEF_CMD_LOAD))));

  assign apb_error = (reg_select == SEL_NONE) || write_error;

  // Hold COEF_RDATA reads and COEF_CMD writes while busy
  assign apb_stall = coef_busy && (((reg_select == SEL_COEF_RDATA) && !pwrite) ||
                                   ((reg_select == SEL_COEF_CMD) && pwrite));

  // Answer nothing while in reset
  assign apb_access = psel && penable;
  assign pready = rst_ready_n && !apb_stall;
  assign pslverr = apb_access && pready && apb_error;
  assign apb_complete = apb_access && pready;
  assign write_ok = apb_complete && pwrite && !apb_error;

  // Store the port configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_top_port_config <= PORT_CONFIG_RESET;
    end else begin
      if (write_ok && (reg_select == SEL_CTRL)) begin
        reg_top_port_config.slicer_mode <=
            slicer_mode_e'(pwdata[CTRL_MODE_LSB+:$bits(slicer_mode_e)]);
      end
      if (write_ok && (reg_select == SEL_AFE)) begin
        reg_top_port_config.afe_phase <= pwdata[AFE_PHASE_LSB+:AFE_PHASE_W];
        reg_top_port_config.afe_gain  <= pwdata[AFE_GAIN_LSB+:AFE_GAIN_W];
      end
      if (write_ok && (reg_select == SEL_SHAPER)) begin
        reg_top_port_config.shaper_main <= pwdata[SHAPER_MAIN_LSB+:SHAPER_MAIN_W];
        reg_top_port_config.shaper_post <= pwdata[SHAPER_POST_LSB+:SHAPER_POST_W];
      end
    end
  end

  // Store the per-pair configuration
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair_config
    deskew_t deskew_written;

    // Store a delay above the maximum as the maximum
    assign deskew_written = pwdata[pair*PAIR_FIELD_W+:DESKEW_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_pair_config[pair].deskew <= '0;
      end else if (write_ok && (reg_select == SEL_DESKEW)) begin
        if (deskew_written > deskew_t'(DESKEW_MAX)) begin
          reg_pair_config[pair].deskew <= deskew_t'(DESKEW_MAX);
        end else begin
          reg_pair_config[pair].deskew <= deskew_written;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_pair_config[pair].echo_shift <= '0;
        reg_pair_config[pair].next_shift <= '0;
      end else if (write_ok && (reg_select == SEL_CANCEL_SHIFT)) begin
        reg_pair_config[pair].echo_shift <=
            pwdata[pair*PAIR_FIELD_W+SHIFT_ECHO_LSB+:CANCEL_SHIFT_W];
        reg_pair_config[pair].next_shift <=
            pwdata[pair*PAIR_FIELD_W+SHIFT_NEXT_LSB+:CANCEL_SHIFT_W];
      end
    end
  end

  // Store the adaptation controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_mask     <= '0;
      adapt_residual <= 1'b0;
    end else if (write_ok && (reg_select == SEL_ADAPT_CTRL)) begin
      adapt_mask     <= pwdata[ADAPT_MASK_LSB+:ADAPT_UNITS];
      adapt_residual <= pwdata[ADAPT_RESIDUAL_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_step <= '0;
    end else if (write_ok && (reg_select == SEL_ADAPT_STEP)) begin
      adapt_step <= pwdata[ADAPT_STEP_LSB+:ADAPT_UNITS*STEP_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_unit   <= '0;
      freeze_global <= 1'b0;
    end else if (write_ok && (reg_select == SEL_FREEZE)) begin
      freeze_unit   <= pwdata[FREEZE_UNIT_LSB+:ADAPT_UNITS];
      freeze_global <= pwdata[FREEZE_GLOBAL_BIT];
    end
  end

  // Combine mask and freeze without a flop
  // The units read these controls in the update cycle itself. A write that
  // completes in cycle C0 therefore governs the updates made from cycle C1 on.
  assign reg_pair_adapt_ctrl.enable = adapt_mask & ~freeze_unit & ~{ADAPT_UNITS{freeze_global}};
  assign reg_pair_adapt_ctrl.residual = adapt_residual;
  assign reg_pair_adapt_ctrl.step = adapt_step;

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

  // Count the events
  bgt_regs_counter #(
      .EVENTS(1)
  ) u_cnt_illegal_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_cnt_events(seq_reg_illegal),
      .regs_cnt_clear (write_ok && (reg_select == SEL_CNT_ILLEGAL_PHASE)),
      .cnt_regs_count (cnt_illegal_phase)
  );

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair_counters
    logic counter_pair_match;

    assign counter_pair_match = write_ok && (counter_pair == PAIR_IDX_W'(pair));

    bgt_regs_counter #(
        .EVENTS(LANES)
    ) u_cnt_illegal_tx (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_cnt_events(pair_reg_events[pair].illegal_tx),
        .regs_cnt_clear (counter_pair_match && (reg_select == SEL_CNT_ILLEGAL_TX)),
        .cnt_regs_count (cnt_illegal_tx[pair])
    );

    bgt_regs_counter #(
        .EVENTS(LANES)
    ) u_cnt_ffe_sat (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_cnt_events(pair_reg_events[pair].ffe_sat),
        .regs_cnt_clear (counter_pair_match && (reg_select == SEL_CNT_FFE_SAT)),
        .cnt_regs_count (cnt_ffe_sat[pair])
    );

    bgt_regs_counter #(
        .EVENTS(LANES)
    ) u_cnt_sum_sat (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_cnt_events(pair_reg_events[pair].sum_sat),
        .regs_cnt_clear (counter_pair_match && (reg_select == SEL_CNT_SUM_SAT)),
        .cnt_regs_count (cnt_sum_sat[pair])
    );

    bgt_regs_counter #(
        .EVENTS(LANES)
    ) u_cnt_clamp (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_cnt_events(pair_reg_events[pair].clamp),
        .regs_cnt_clear (counter_pair_match && (reg_select == SEL_CNT_CLAMP)),
        .cnt_regs_count (cnt_clamp[pair])
    );
  end

  // Select the read word
  always_comb begin
    read_word = '0;
    case (reg_select)
      SEL_ID: read_word = ID_VALUE;
      SEL_CTRL: read_word[CTRL_MODE_LSB+:$bits(slicer_mode_e)] = reg_top_port_config.slicer_mode;
      SEL_STATUS: begin
        read_word[STATUS_PHASE_LSB+:$bits(phase_e)] = seq_reg_phase;
        read_word[STATUS_ROLE_BIT] = seq_reg_role;
        read_word[STATUS_LOC_RCVR_BIT] = seq_reg_loc_rcvr_status;
      end
      SEL_AFE: begin
        read_word[AFE_PHASE_LSB+:AFE_PHASE_W] = reg_top_port_config.afe_phase;
        read_word[AFE_GAIN_LSB+:AFE_GAIN_W]   = reg_top_port_config.afe_gain;
      end
      SEL_SHAPER: begin
        read_word[SHAPER_MAIN_LSB+:SHAPER_MAIN_W] = reg_top_port_config.shaper_main;
        read_word[SHAPER_POST_LSB+:SHAPER_POST_W] = reg_top_port_config.shaper_post;
      end
      SEL_DESKEW: begin
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          read_word[pair*PAIR_FIELD_W+:DESKEW_W] = reg_pair_config[pair].deskew;
        end
      end
      SEL_CANCEL_SHIFT: begin
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          read_word[pair*PAIR_FIELD_W+SHIFT_ECHO_LSB+:CANCEL_SHIFT_W] =
              reg_pair_config[pair].echo_shift;
          read_word[pair*PAIR_FIELD_W+SHIFT_NEXT_LSB+:CANCEL_SHIFT_W] =
              reg_pair_config[pair].next_shift;
        end
      end
      SEL_COEF_ADDR: begin
        read_word[COEF_TAP_LSB+:COEF_TAP_W]       = coef_tap;
        read_word[COEF_FILTER_LSB+:COEF_FILTER_W] = coef_filter;
        read_word[COEF_PAIR_LSB+:PAIR_IDX_W]      = coef_pair;
        read_word[COEF_UNIT_LSB+:COEF_UNIT_W]     = coef_unit;
      end
      SEL_COEF_WDATA: read_word[COEF_DATA_W-1:0] = coef_wdata;
      SEL_COEF_RDATA: read_word = coef_rdata;
      SEL_COEF_CMD: read_word[0] = coef_busy;
      SEL_CNT_ILLEGAL_PHASE: read_word[COUNTER_W-1:0] = cnt_illegal_phase;
      SEL_CNT_ILLEGAL_TX: read_word[COUNTER_W-1:0] = cnt_illegal_tx[counter_pair];
      SEL_CNT_FFE_SAT: read_word[COUNTER_W-1:0] = cnt_ffe_sat[counter_pair];
      SEL_CNT_SUM_SAT: read_word[COUNTER_W-1:0] = cnt_sum_sat[counter_pair];
      SEL_ADAPT_CTRL: begin
        read_word[ADAPT_MASK_LSB+:ADAPT_UNITS] = adapt_mask;
        read_word[ADAPT_RESIDUAL_BIT] = adapt_residual;
      end
      SEL_ADAPT_STEP: read_word[ADAPT_STEP_LSB+:ADAPT_UNITS*STEP_W] = adapt_step;
      SEL_FREEZE: begin
        read_word[FREEZE_UNIT_LSB+:ADAPT_UNITS] = freeze_unit;
        read_word[FREEZE_GLOBAL_BIT] = freeze_global;
      end
      SEL_CNT_CLAMP: read_word[COUNTER_W-1:0] = cnt_clamp[counter_pair];
      default: read_word = '0;
    endcase
  end

  // Return zero on writes and failed transfers
  assign prdata = (psel && !pwrite && !apb_error) ? read_word : '0;

  // PPROT, the byte offset and the upper write data are ignored. They are
  // folded into one unused net so that lint accepts them.
  assign unused_apb_bits = ^{pprot, paddr[WORD_LSB-1:0], pwdata[APB_DATA_W-1:COEF_DATA_W]};

endmodule
