// Register block checker

module bgt_regs_checker
  import bgt_pkg::*;
  import bgt_regs_pkg::reg_decode_t;
(
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic                                                              psel,
    input logic                                                              penable,
    input logic                                                              pwrite,
    input logic           [ APB_ADDR_W-1:0]                                  paddr,
    input logic           [ APB_DATA_W-1:0]                                  pwdata,
    input logic           [ APB_STRB_W-1:0]                                  pstrb,
    input logic           [ APB_DATA_W-1:0]                                  prdata,
    input logic                                                              pready,
    input logic                                                              pslverr,
    input reg_decode_t                                                       apb_decode,
    input reg_decode_t                                                       apb_decode_s1,
    input logic                                                              phs_reg_illegal,
    input port_events_t                                                      top_reg_events,
    input pair_events_t   [  NUM_PAIRS-1:0]                                  pair_reg_events,
    input logic           [  NUM_PAIRS-1:0][COEF_SLOTS-1:0][COEF_DATA_W-1:0] pair_reg_coef_rdata,
    input logic           [ APB_DATA_W-1:0]                                  coef_rdata,
    input coef_req_t                                                         reg_pair_coef_req,
    input pair_config_t   [  NUM_PAIRS-1:0]                                  reg_pair_config,
    input port_config_t                                                      reg_top_port_config,
    input coef_init_t                                                        reg_pair_coef_init,
    input seq_config_t                                                       reg_seq_config,
    input sched_step_t    [SCHED_STEPS-1:0]                                  reg_seq_sched,
    input timing_config_t                                                    reg_tr_config,
    input agc_config_t                                                       reg_agc_config,
    input logic                                                              reg_seq_retrain,
    input logic                                                              reg_tr_phase_load,
    input logic                                                              reg_agc_gain_load
);

  localparam int WORD_LSB = 2;
  localparam int PAIR_STRIDE = 4;
  localparam int COUNT_MAX = (1 << COUNTER_W) - 1;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = APB_ADDR_W'('h000);
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = APB_ADDR_W'('h004);
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = APB_ADDR_W'('h008);
  localparam logic [APB_ADDR_W-1:0] ADDR_AFE = APB_ADDR_W'('h00C);
  localparam logic [APB_ADDR_W-1:0] ADDR_SHAPER = APB_ADDR_W'('h010);
  localparam logic [APB_ADDR_W-1:0] ADDR_DESKEW = APB_ADDR_W'('h014);
  localparam logic [APB_ADDR_W-1:0] ADDR_CANCEL_SHIFT = APB_ADDR_W'('h018);
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_ADDR = APB_ADDR_W'('h020);
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_WDATA = APB_ADDR_W'('h024);
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_RDATA = APB_ADDR_W'('h028);
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_CMD = APB_ADDR_W'('h02C);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ILLEGAL_PHASE = APB_ADDR_W'('h030);
  localparam logic [APB_ADDR_W-1:0] ADDR_FFE_MAIN_INIT = APB_ADDR_W'('h034);
  localparam logic [APB_ADDR_W-1:0] ADDR_GAIN_INIT = APB_ADDR_W'('h038);
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRAIN = APB_ADDR_W'('h03C);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ILLEGAL_TX = APB_ADDR_W'('h040);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FFE_SAT = APB_ADDR_W'('h050);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SUM_SAT = APB_ADDR_W'('h060);
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_CTRL = APB_ADDR_W'('h070);
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_STEP = APB_ADDR_W'('h074);
  localparam logic [APB_ADDR_W-1:0] ADDR_FREEZE = APB_ADDR_W'('h078);
  localparam logic [APB_ADDR_W-1:0] ADDR_STICKY = APB_ADDR_W'('h07C);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLAMP = APB_ADDR_W'('h080);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SLIP_FWD = APB_ADDR_W'('h090);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SLIP_BACK = APB_ADDR_W'('h094);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_TIMING_LIMIT = APB_ADDR_W'('h098);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FREQ_CLAMP = APB_ADDR_W'('h09C);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_RAIL_STEP = APB_ADDR_W'('h0A0);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_MAXWAIT = APB_ADDR_W'('h0A4);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_RETRAIN = APB_ADDR_W'('h0A8);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_OVERLOAD = APB_ADDR_W'('h0B0);
  localparam logic [APB_ADDR_W-1:0] ADDR_MSE = APB_ADDR_W'('h0C0);
  localparam logic [APB_ADDR_W-1:0] ADDR_RESIDUAL = APB_ADDR_W'('h0E0);
  localparam logic [APB_ADDR_W-1:0] ADDR_POLARITY = APB_ADDR_W'('h0F0);
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_GAIN = APB_ADDR_W'('h100);
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_TARGET = APB_ADDR_W'('h104);
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_SCALE = APB_ADDR_W'('h108);
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_PHASE = APB_ADDR_W'('h10C);
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_FREQ = APB_ADDR_W'('h110);
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_LIMIT = APB_ADDR_W'('h114);
  localparam logic [APB_ADDR_W-1:0] ADDR_AGC_CTRL = APB_ADDR_W'('h120);
  localparam logic [APB_ADDR_W-1:0] ADDR_AGC_BAND = APB_ADDR_W'('h124);
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED_START = APB_ADDR_W'('h140);
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMERS = APB_ADDR_W'('h144);
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS_HOLD = APB_ADDR_W'('h148);
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD_TIMES = APB_ADDR_W'('h14C);
  localparam logic [APB_ADDR_W-1:0] ADDR_AVERAGE = APB_ADDR_W'('h150);
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESHOLD_FIRST = APB_ADDR_W'('h160);
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESHOLD_LAST = APB_ADDR_W'('h17C);
  localparam logic [APB_ADDR_W-1:0] ADDR_COLLAPSE_FIRST = APB_ADDR_W'('h180);
  localparam logic [APB_ADDR_W-1:0] ADDR_COLLAPSE_LAST = APB_ADDR_W'('h190);
  localparam logic [APB_ADDR_W-1:0] ADDR_COLLAPSE_START = APB_ADDR_W'('h190);
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED_FIRST = APB_ADDR_W'('h200);
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED_LAST = APB_ADDR_W'('h27C);

  // Port-level counters and the events they count
  localparam int PORT_COUNTERS = 8;
  localparam logic [APB_ADDR_W-1:0] PORT_COUNTER_ADDR[PORT_COUNTERS] = '{
      ADDR_CNT_ILLEGAL_PHASE,
      ADDR_CNT_SLIP_FWD,
      ADDR_CNT_SLIP_BACK,
      ADDR_CNT_TIMING_LIMIT,
      ADDR_CNT_FREQ_CLAMP,
      ADDR_CNT_RAIL_STEP,
      ADDR_CNT_MAXWAIT,
      ADDR_CNT_RETRAIN
  };

  // COEF_ADDR fields
  localparam int COEF_TAP_LSB = 0;
  localparam int COEF_FILTER_LSB = 8;
  localparam int COEF_PAIR_LSB = 12;
  localparam int COEF_UNIT_LSB = 16;
  localparam int COEF_UNIT_W = $bits(coef_unit_e);

  typedef logic [COEF_UNIT_W-1:0] unit_field_t;

  // Tell whether COEF_ADDR names a coefficient
  function automatic logic names_coefficient(unit_field_t unit, int filter, int tap);
    case (unit)
      COEF_UNIT_ECHO: return (filter == 0) && (tap < EC_TAPS);
      COEF_UNIT_NEXT: return (filter < NEXT_FILTERS) && (tap < NEXT_TAPS);
      COEF_UNIT_FFE: return (filter == 0) && (tap < FFE_TAPS);
      COEF_UNIT_DFE: return (filter == 0) && (tap < DFE_TAPS);
      COEF_UNIT_GAIN: return (filter == 0) && (tap == 0);
      default: return 1'b0;
    endcase
  endfunction

  // Find the read value of a unit and widen it
  function automatic logic [APB_DATA_W-1:0] read_value(
      logic [COEF_SLOTS-1:0][COEF_DATA_W-1:0] slots, unit_field_t unit);
    case (unit)
      COEF_UNIT_ECHO: return APB_DATA_W'($signed(slots[COEF_SLOT_ECHO]));
      COEF_UNIT_NEXT: return APB_DATA_W'($signed(slots[COEF_SLOT_NEXT]));
      COEF_UNIT_FFE: return APB_DATA_W'($signed(slots[COEF_SLOT_FFE]));
      COEF_UNIT_DFE: return APB_DATA_W'($signed(slots[COEF_SLOT_DFE]));
      default: return APB_DATA_W'(slots[COEF_SLOT_FFE]);
    endcase
  endfunction

  // Add the events of a cycle to a counter
  function automatic int counted(int count, logic [LANES-1:0] flags, logic clear);
    int events = $countones(flags);
    if (clear) return events;
    return (count + events > COUNT_MAX) ? COUNT_MAX : count + events;
  endfunction

  logic                                             edge_seen;
  logic        [                               1:0] wait_cycles;
  logic                                             apb_setup;
  logic                                             apb_access;
  logic                                             apb_wait;
  logic                                             apb_complete;
  logic        [APB_ADDR_W+APB_DATA_W+APB_STRB_W:0] apb_request;
  logic        [                    APB_ADDR_W-1:0] word_addr;
  logic        [                    PAIR_IDX_W-1:0] word_pair;
  coef_cmd_e                                        command;
  logic                                             command_starts;
  logic                                             in_illegal_tx;
  logic                                             in_ffe_sat;
  logic                                             in_sum_sat;
  logic                                             in_clamp;
  logic                                             addr_mapped;
  logic                                             counter_addressed;
  logic                                             addr_read_only;
  logic                                             addr_names_coefficient;
  logic                                             error_expected;
  logic                                             wait_allowed;
  logic                                             write_done;
  logic                                             read_done;

  unit_field_t                                      unit_held;
  logic        [                    PAIR_IDX_W-1:0] pair_held;
  logic        [                 COEF_FILTER_W-1:0] filter_held;
  logic        [                    COEF_TAP_W-1:0] tap_held;
  logic        [                   COEF_DATA_W-1:0] wdata_held;
  logic                                             command_issued;
  logic                                             in_c1;
  logic                                             in_c2;
  logic                                             read_c1;
  logic                                             read_c2;
  unit_field_t                                      unit_c1;
  logic        [                    PAIR_IDX_W-1:0] pair_c1;
  logic        [                 COEF_FILTER_W-1:0] filter_c1;
  logic        [                    COEF_TAP_W-1:0] tap_c1;
  logic        [                   COEF_DATA_W-1:0] data_c1;
  unit_field_t                                      unit_c2;
  logic        [                    PAIR_IDX_W-1:0] pair_c2;
  logic                                             busy_expected;
  logic        [                    APB_DATA_W-1:0] rdata_held;

  int                                               count_port             [PORT_COUNTERS];
  int                                               count_overload         [    NUM_PAIRS];
  logic        [                 PORT_COUNTERS-1:0] port_events;
  logic        [                 PORT_COUNTERS-1:0] clear_port;
  logic        [                     NUM_PAIRS-1:0] clear_overload;
  logic                                             in_overload;
  logic                                             in_averages;
  logic                                             port_counter_addressed;
  int                                               count_illegal_tx       [    NUM_PAIRS];
  int                                               count_ffe_sat          [    NUM_PAIRS];
  int                                               count_sum_sat          [    NUM_PAIRS];
  int                                               count_clamp            [    NUM_PAIRS];
  int                                               count_expected;
  logic        [                     NUM_PAIRS-1:0] clear_illegal_tx;
  logic        [                     NUM_PAIRS-1:0] clear_ffe_sat;
  logic        [                     NUM_PAIRS-1:0] clear_sum_sat;
  logic        [                     NUM_PAIRS-1:0] clear_clamp;

  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Classify the transfer
  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign apb_wait = apb_access && !pready;
  assign apb_complete = apb_access && pready;
  assign apb_request = {paddr, pwrite, pwdata, pstrb};

  assign word_addr = {paddr[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign word_pair = paddr[WORD_LSB+:PAIR_IDX_W];
  assign command = coef_cmd_e'(pwdata[$bits(coef_cmd_e)-1:0]);
  assign command_starts = (command == COEF_CMD_READ) || (command == COEF_CMD_LOAD);

  assign in_illegal_tx = (word_addr >= ADDR_CNT_ILLEGAL_TX) &&
      (word_addr < ADDR_CNT_ILLEGAL_TX + APB_ADDR_W'(PAIR_STRIDE * NUM_PAIRS));
  assign in_ffe_sat = (word_addr >= ADDR_CNT_FFE_SAT) &&
      (word_addr < ADDR_CNT_FFE_SAT + APB_ADDR_W'(PAIR_STRIDE * NUM_PAIRS));
  assign in_sum_sat = (word_addr >= ADDR_CNT_SUM_SAT) &&
      (word_addr < ADDR_CNT_SUM_SAT + APB_ADDR_W'(PAIR_STRIDE * NUM_PAIRS));
  assign in_clamp = (word_addr >= ADDR_CNT_CLAMP) &&
      (word_addr < ADDR_CNT_CLAMP + APB_ADDR_W'(PAIR_STRIDE * NUM_PAIRS));
  assign in_overload = (word_addr >= ADDR_CNT_OVERLOAD) &&
      (word_addr < ADDR_CNT_OVERLOAD + APB_ADDR_W'(PAIR_STRIDE * NUM_PAIRS));
  assign in_averages = (word_addr >= ADDR_MSE) &&
      (word_addr < ADDR_POLARITY + APB_ADDR_W'(PAIR_STRIDE * NUM_PAIRS));

  always_comb begin
    case (word_addr)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_AFE, ADDR_SHAPER, ADDR_DESKEW, ADDR_CANCEL_SHIFT,
          ADDR_COEF_ADDR, ADDR_COEF_WDATA, ADDR_COEF_RDATA, ADDR_COEF_CMD,
          ADDR_CNT_ILLEGAL_PHASE, ADDR_FFE_MAIN_INIT, ADDR_GAIN_INIT, ADDR_RETRAIN,
          ADDR_ADAPT_CTRL, ADDR_ADAPT_STEP, ADDR_FREEZE, ADDR_STICKY, ADDR_CNT_SLIP_FWD,
          ADDR_CNT_SLIP_BACK, ADDR_CNT_TIMING_LIMIT, ADDR_CNT_FREQ_CLAMP, ADDR_CNT_RAIL_STEP,
          ADDR_CNT_MAXWAIT, ADDR_CNT_RETRAIN, ADDR_TIMING_GAIN, ADDR_TIMING_TARGET,
          ADDR_TIMING_SCALE, ADDR_TIMING_PHASE, ADDR_TIMING_FREQ, ADDR_TIMING_LIMIT,
          ADDR_AGC_CTRL, ADDR_AGC_BAND,
          ADDR_SCHED_START, ADDR_TIMERS, ADDR_STATUS_HOLD, ADDR_HOLD_TIMES, ADDR_AVERAGE:
      addr_mapped = 1'b1;
      default:
      addr_mapped = in_illegal_tx || in_ffe_sat || in_sum_sat || in_clamp || in_overload ||
          in_averages || ((word_addr >= ADDR_THRESHOLD_FIRST) && (word_addr <= ADDR_THRESHOLD_LAST)) ||
          ((word_addr >= ADDR_COLLAPSE_FIRST) && (word_addr <= ADDR_COLLAPSE_LAST)) ||
          ((word_addr >= ADDR_SCHED_FIRST) && (word_addr <= ADDR_SCHED_LAST));
    endcase
  end

  assign addr_read_only = (word_addr == ADDR_ID) || (word_addr == ADDR_STATUS) ||
      (word_addr == ADDR_COEF_RDATA) || in_averages || (word_addr == ADDR_TIMING_PHASE) ||
      (word_addr == ADDR_TIMING_FREQ) || (word_addr == ADDR_COLLAPSE_START);

  // Apply the transfer rules
  assign addr_names_coefficient = names_coefficient(unit_held, int'(filter_held), int'(tap_held));

  assign error_expected = !addr_mapped ||
      (pwrite && (addr_read_only || (pstrb != '1) ||
                  ((word_addr == ADDR_COEF_CMD) && command_starts && !addr_names_coefficient)));

  assign wait_allowed = ((word_addr == ADDR_COEF_RDATA) && !pwrite) ||
      ((word_addr == ADDR_COEF_CMD) && pwrite);

  assign write_done = apb_complete && pwrite && !error_expected;
  assign read_done = apb_complete && !pwrite && !error_expected;
  assign command_issued = write_done && (word_addr == ADDR_COEF_CMD) && command_starts;

  // Count the wait states of a transfer
  always @(posedge clk) begin
    if (!rst_n || !apb_wait) begin
      wait_cycles <= '0;
    end else if (wait_cycles != '1) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // Record COEF_ADDR, COEF_WDATA and the command cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_held   <= '0;
      pair_held   <= '0;
      filter_held <= '0;
      tap_held    <= '0;
      wdata_held  <= '0;
      in_c1       <= 1'b0;
      in_c2       <= 1'b0;
      read_c1     <= 1'b0;
      read_c2     <= 1'b0;
      rdata_held  <= '0;
    end else begin
      if (write_done && (word_addr == ADDR_COEF_ADDR)) begin
        unit_held   <= pwdata[COEF_UNIT_LSB+:COEF_UNIT_W];
        pair_held   <= pwdata[COEF_PAIR_LSB+:PAIR_IDX_W];
        filter_held <= pwdata[COEF_FILTER_LSB+:COEF_FILTER_W];
        tap_held    <= pwdata[COEF_TAP_LSB+:COEF_TAP_W];
      end
      if (write_done && (word_addr == ADDR_COEF_WDATA)) begin
        wdata_held <= pwdata[COEF_DATA_W-1:0];
      end
      in_c1   <= command_issued;
      in_c2   <= in_c1;
      read_c1 <= command_issued && (command == COEF_CMD_READ);
      read_c2 <= read_c1;
      if (command_issued) begin
        unit_c1   <= unit_held;
        pair_c1   <= pair_held;
        filter_c1 <= filter_held;
        tap_c1    <= tap_held;
        data_c1   <= wdata_held;
      end
      unit_c2 <= unit_c1;
      pair_c2 <= pair_c1;
      if (read_c2) begin
        rdata_held <= read_value(pair_reg_coef_rdata[pair_c2], unit_c2);
      end
    end
  end

  assign busy_expected = in_c1 || in_c2;

  // Count the events of every counter
  assign port_events = {
    top_reg_events.retrain,
    top_reg_events.maxwait,
    top_reg_events.rail_step,
    top_reg_events.freq_clamp,
    top_reg_events.timing_limit,
    top_reg_events.slip_backward,
    top_reg_events.slip_forward,
    phs_reg_illegal
  };

  always_comb begin
    for (int counter = 0; counter < PORT_COUNTERS; counter++) begin
      clear_port[counter] = write_done && (word_addr == PORT_COUNTER_ADDR[counter]);
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      clear_illegal_tx[pair] = write_done && in_illegal_tx && (int'(word_pair) == pair);
      clear_ffe_sat[pair]    = write_done && in_ffe_sat && (int'(word_pair) == pair);
      clear_sum_sat[pair]    = write_done && in_sum_sat && (int'(word_pair) == pair);
      clear_clamp[pair]      = write_done && in_clamp && (int'(word_pair) == pair);
      clear_overload[pair]   = write_done && in_overload && (int'(word_pair) == pair);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int counter = 0; counter < PORT_COUNTERS; counter++) count_port[counter] <= 0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        count_illegal_tx[pair] <= 0;
        count_ffe_sat[pair]    <= 0;
        count_sum_sat[pair]    <= 0;
        count_clamp[pair]      <= 0;
        count_overload[pair]   <= 0;
      end
    end else begin
      for (int counter = 0; counter < PORT_COUNTERS; counter++) begin
        count_port[counter] <=
            counted(count_port[counter], LANES'(port_events[counter]), clear_port[counter]);
      end
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        count_overload[pair] <= counted(
            count_overload[pair], LANES'(top_reg_events.overload[pair]), clear_overload[pair]
        );
        count_illegal_tx[pair] <= counted(
            count_illegal_tx[pair], pair_reg_events[pair].illegal_tx, clear_illegal_tx[pair]
        );
        count_ffe_sat[pair] <= counted(
            count_ffe_sat[pair], pair_reg_events[pair].ffe_sat, clear_ffe_sat[pair]
        );
        count_sum_sat[pair] <= counted(
            count_sum_sat[pair], pair_reg_events[pair].sum_sat, clear_sum_sat[pair]
        );
        count_clamp[pair] <= counted(
            count_clamp[pair], pair_reg_events[pair].clamp, clear_clamp[pair]
        );
      end
    end
  end

  // Look up the counter addressed
  always_comb begin
    port_counter_addressed = 1'b0;
    count_expected = 0;
    for (int counter = 0; counter < PORT_COUNTERS; counter++) begin
      if (word_addr == PORT_COUNTER_ADDR[counter]) begin
        port_counter_addressed = 1'b1;
        count_expected = count_port[counter];
      end
    end
    if (in_overload) count_expected = count_overload[word_pair];
    if (in_illegal_tx) count_expected = count_illegal_tx[word_pair];
    if (in_ffe_sat) count_expected = count_ffe_sat[word_pair];
    if (in_sum_sat) count_expected = count_sum_sat[word_pair];
    if (in_clamp) count_expected = count_clamp[word_pair];
  end

  assign counter_addressed = port_counter_addressed || in_illegal_tx || in_ffe_sat || in_sum_sat ||
      in_clamp || in_overload;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Constrain the APB master
  m_setup_then_access :
  assume property (apb_setup |=> apb_access);

  m_access_after_setup :
  assume property (edge_seen && apb_access |-> $past(apb_setup) || $past(apb_wait));

  m_wait_holds :
  assume property (apb_wait |=> apb_access);

  m_stable_after_setup :
  assume property ((apb_setup || apb_wait) |=> $stable(apb_request));

  // Wait only on COEF_RDATA reads and COEF_CMD writes while BUSY
  a_wait_allowed :
  assert property (edge_seen && apb_wait |-> wait_allowed && busy_expected);

  a_wait_while_busy :
  assert property (edge_seen && apb_access && wait_allowed && busy_expected |-> !pready);

  // Complete every transfer after two wait states at most
  a_wait_bound :
  assert property (edge_seen |-> wait_cycles <= 2'd2);

  // Answer nothing in reset
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) edge_seen && !rst_n |-> !pready);

  // Fail exactly the transfers the rules name
  a_error_rule :
  assert property (edge_seen && apb_complete |-> pslverr == error_expected);

  a_error_on_completion :
  assert property (pslverr |-> apb_complete);

  a_prdata_zero :
  assert property (apb_complete && (pwrite || pslverr) |-> prdata == '0);

  // Drive prdata and hold off pready only in the access phase
  a_prdata_idle :
  assert property (disable iff (1'b0) edge_seen && !(apb_access && !pwrite) |-> prdata == '0);

  a_ready_idle :
  assert property (edge_seen && !apb_access |-> pready);

  // Find the current decode in the held copy
  a_decode_held :
  assert property (disable iff (1'b0) edge_seen && apb_access |-> apb_decode_s1 == apb_decode);

  // Pulse the request in C1 with the values captured in C0
  a_request_read :
  assert property (edge_seen |-> reg_pair_coef_req.read == read_c1);

  a_request_load :
  assert property (edge_seen |-> reg_pair_coef_req.load == (in_c1 && !read_c1));

  a_request_fields :
  assert property (edge_seen && in_c1 |->
                   (reg_pair_coef_req.unit == coef_unit_e'(unit_c1)) &&
                   (reg_pair_coef_req.pair == pair_c1) && (reg_pair_coef_req.filter == filter_c1) &&
                   (reg_pair_coef_req.tap == tap_c1) && (reg_pair_coef_req.data == data_c1));

  // Show BUSY in C1 and C2
  a_busy_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_COEF_CMD) |->
                   prdata == APB_DATA_W'(busy_expected));

  // Change COEF_RDATA only at the end of C2 of a READ
  a_rdata_stable :
  assert property (edge_seen && !read_c2 |=> $stable(coef_rdata));

  a_rdata_read :
  assert property (edge_seen && read_done && (word_addr == ADDR_COEF_RDATA) |->
                   prdata == rdata_held);

  // Read every counter as counted
  a_counter_read :
  assert property (edge_seen && read_done && counter_addressed |-> int'(prdata) == count_expected);

  // Change no register after a cycle without a successful write
  a_config_stable :
  assert property (edge_seen && !write_done |=> $stable(
      reg_top_port_config
  ) && $stable(
      reg_pair_config
  ) && $stable(
      reg_pair_coef_init
  ) && $stable(
      reg_seq_config
  ) && $stable(
      reg_seq_sched
  ) && $stable(
      reg_tr_config
  ) && $stable(
      reg_agc_config
  ));

  a_no_pulse :
  assert property (edge_seen && !write_done |=>
                   !reg_seq_retrain && !reg_tr_phase_load && !reg_agc_gain_load);

  // Keep stored delays in range
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    a_deskew_max :
    assert property (reg_pair_config[pair].deskew <= deskew_t'(DESKEW_MAX));
  end

endmodule

bind bgt_apb_regs bgt_regs_checker u_regs_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .apb_decode         (apb_decode),
    .apb_decode_s1      (apb_decode_s1),
    .phs_reg_illegal    (phs_reg_illegal),
    .top_reg_events     (top_reg_events),
    .pair_reg_events    (pair_reg_events),
    .pair_reg_coef_rdata(pair_reg_coef_rdata),
    .coef_rdata         (coef_rdata),
    .reg_pair_coef_req  (reg_pair_coef_req),
    .reg_pair_config    (reg_pair_config),
    .reg_top_port_config(reg_top_port_config),
    .reg_pair_coef_init (reg_pair_coef_init),
    .reg_seq_config     (reg_seq_config),
    .reg_seq_sched      (reg_seq_sched),
    .reg_tr_config      (reg_tr_config),
    .reg_agc_config     (reg_agc_config),
    .reg_seq_retrain    (reg_seq_retrain),
    .reg_tr_phase_load  (reg_tr_phase_load),
    .reg_agc_gain_load  (reg_agc_gain_load)
);
