// Testbench environment

// Delay and phase at which each pair followed the partner when the status went OK
class bgt_tb_follow_record;
  longint cycle;
  longint link_start;
  bit counted[NUM_PAIRS];
  int delay[NUM_PAIRS];
  real phase[NUM_PAIRS];
endclass

class bgt_tb_env;
  virtual bgt_tb_if vif;
  string test_name;
  string channel_dir;
  bit long_run;
  longint unsigned seed;

  bgt_tb_rng rng;
  bgt_scoreboard scoreboard;
  bgt_tb_channel channel;
  bgt_tb_adc adc;
  bgt_tb_dac dac;
  bgt_tb_partner partner;
  bgt_tb_phy_control phy;
  bgt_tb_apb_host apb;
  bgt_tb_coef_file coefs;

  // Stimulus settings
  tx_mode_e tx_mode;
  real tx_illegal_rate;
  adc_mode_e adc_mode;
  int adc_random_span;
  int ctl_phase;
  bit ctl_role;
  real phase_illegal_rate;
  bit sample_on;

  // Loop timing: the DAC runs on the interpolator clock, so the echo and NEXT
  // keep one phase while the far end is sampled at the interpolator position
  bit loop_timed;
  int echo_position;
  real partner_time_history[HISTORY];
  bit last_status;

  // Cycle state
  longint tb_cycle;
  int high_edges;
  longint dut_cycle;
  longint symbol0;
  longint watchdog_cycles;
  int errors;
  int error_prints;
  bit finished;

  // Events driven in DUT cycles
  int illegal_tx_count[NUM_PAIRS];
  int illegal_phase_count;

  // Slicer SNR monitor
  bit snr_on;
  real error_power[NUM_PAIRS];
  real level_power[NUM_PAIRS];
  longint snr_count[NUM_PAIRS];

  // Alignment monitor: decisions against the partner symbols
  bit align_on;
  bit align_timed;
  real align_phase;
  bit align_search;
  int align_matches[NUM_PAIRS][ALIGN_SEARCH_SPAN];
  int align_delay[NUM_PAIRS];
  int align_deskew[NUM_PAIRS];
  longint align_checks;
  int align_errors;
  int align_pair_errors[NUM_PAIRS];
  real align_pair_square[NUM_PAIRS];
  int align_pair_worst[NUM_PAIRS];
  int decision_count[NUM_PAIRS][5];
  int decision_other;

  // Decisions against the partner at every rise of Loc_rcvr_status
  bit follow_on;
  int follow_pairs;
  int follow_decision[NUM_PAIRS][FOLLOW_WINDOW];
  real follow_time[NUM_PAIRS][FOLLOW_WINDOW];
  longint follow_count[NUM_PAIRS];
  bgt_tb_follow_record follow_records[$];

  // Echo and NEXT cancellation monitor
  bit cancel_on;
  int cancel_deskew[NUM_PAIRS];
  real cancel_input[NUM_PAIRS];
  real cancel_residual[NUM_PAIRS];
  real cancel_clean[NUM_PAIRS];
  longint cancel_count[NUM_PAIRS];
  real ffe_used[NUM_PAIRS][FFE_TAPS];
  real gain_used[NUM_PAIRS];
  real gained_history[NUM_PAIRS][HISTORY];
  real quant_history[NUM_PAIRS][HISTORY];

  function new(virtual bgt_tb_if port, string name, longint unsigned start_seed);
    vif = port;
    test_name = name;
    seed = start_seed;
    rng = new(seed);
    scoreboard = new("scoreboard");
    channel = new(rng);
    adc = new();
    dac = new();
    partner = new(rng);
    phy = new();
    apb = new(vif, rng);
    coefs = null;

    tx_mode = TX_PAM5;
    tx_illegal_rate = 0.0;
    adc_mode = ADC_ZERO;
    adc_random_span = 512;
    ctl_phase = int'(PHASE_DATA);
    ctl_role = 1'b0;
    phase_illegal_rate = 0.0;
    sample_on = 1'b1;
    loop_timed = 1'b0;
    echo_position = 0;
    last_status = 1'b0;
    foreach (partner_time_history[index]) partner_time_history[index] = 0.0;

    tb_cycle = 0;
    high_edges = 0;
    dut_cycle = -1;
    symbol0 = 0;
    watchdog_cycles = 400000;
    errors = 0;
    error_prints = 0;
    finished = 1'b0;
    illegal_phase_count = 0;
    foreach (illegal_tx_count[pair]) illegal_tx_count[pair] = 0;
    snr_on = 1'b0;
    align_on = 1'b0;
    align_timed = 1'b0;
    align_phase = 0.0;
    align_search = 1'b0;
    cancel_on = 1'b0;
    follow_on = 1'b0;
    follow_pairs = (1 << NUM_PAIRS) - 1;
    foreach (follow_count[pair]) follow_count[pair] = 0;
    clear_monitors();

    // Reset falls just after time zero, so that the asynchronous reset sees an edge
    vif.rst_n = 1'b1;
    vif.adc_dsp_sample = '0;
    vif.pcs_dsp_tx_code = '0;
    vif.ctl_dsp_phase = 3'(ctl_phase);
    vif.ctl_dsp_role = ctl_role;
    apb.idle();
  endfunction

  function void clear_monitors();
    align_checks   = 0;
    align_errors   = 0;
    decision_other = 0;
    clear_alignment_counts();
    foreach (error_power[pair]) begin
      error_power[pair] = 0.0;
      level_power[pair] = 0.0;
      snr_count[pair] = 0;
      cancel_input[pair] = 0.0;
      cancel_residual[pair] = 0.0;
      cancel_clean[pair] = 0.0;
      cancel_count[pair] = 0;
      foreach (decision_count[pair][level]) decision_count[pair][level] = 0;
    end
  endfunction

  function void clear_alignment_counts();
    foreach (align_pair_errors[pair]) begin
      align_pair_errors[pair] = 0;
      align_pair_square[pair] = 0.0;
      align_pair_worst[pair]  = 0;
    end
  endfunction

  function void fail(string message);
    errors++;
    if (error_prints < 40) $display("bgt_tb: ERROR at cycle %0d: %s", dut_cycle, message);
    error_prints++;
  endfunction

  function void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  function void note(string message);
    $display("bgt_tb: %s", message);
  endfunction

  function int scaled(int short_value, int long_value);
    return long_run ? long_value : short_value;
  endfunction

  function void check_reset_outputs(string when);
    if (vif.pready !== 1'b0 || vif.dsp_dec_valid !== 1'b0 || vif.dsp_dac_word !== '0 || vif.dsp_dec_soft !== '0 ||
        vif.dsp_dec_symbol !== '0 || vif.dsp_ctl_loc_rcvr_status !== 1'b0)
      fail($sformatf(
           "outputs not at their reset values in reset, %s (pready %b valid %b status %b)",
           when,
           vif.pready,
           vif.dsp_dec_valid,
           vif.dsp_ctl_loc_rcvr_status
           ));
  endfunction

  // DUT cycle of the cycle in progress, -1 while in reset or releasing
  function longint current_dut_cycle();
    return (vif.rst_n === 1'b1 && high_edges >= 2) ? 64'(high_edges - 2) : -1;
  endfunction

  task run();
    #1;
    vif.rst_n = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1) high_edges++;
      else high_edges = 0;
      tb_cycle++;
      #1;
      drive();
      @(negedge vif.clk);
      observe();
    end
  endtask

  function int draw_tx_code();
    int code;
    case (tx_mode)
      TX_ZERO: code = 0;
      TX_TRAINING: code = 2 * rng.range(-1, 1);
      TX_ANY_CODE: code = rng.range(-4, 3);
      TX_IDLE_SYMBOLS: begin
        code = rng.range(0, 3);
        code = (code == 0) ? -2 : (code == 3) ? 2 : 0;
      end
      default: code = rng.range(-2, 2);
    endcase
    if (tx_illegal_rate > 0.0 && rng.chance(tx_illegal_rate)) begin
      case (rng.range(
          0, 2
      ))
        0: code = 3;
        1: code = -3;
        default: code = -4;
      endcase
    end
    return code;
  endfunction

  function void drive();
    longint cycle;
    longint index;
    int code;
    int sample;
    int phase_code;
    real line_value;
    real gained;
    real far_time[LANES];
    longint newest;
    int local_position;

    cycle = current_dut_cycle();
    adc.step();

    // PHY control of both ends
    phy.advance(tb_cycle, last_status, partner);
    if (phy.enabled) begin
      ctl_phase = int'(phy.dut_state);
      ctl_role  = phy.dut_leader;
      tx_mode   = phy.dut_tx_mode();
    end

    // Far-end time of both samples, and every partner symbol that they reach
    newest = 2 * tb_cycle + 1 + PARTNER_LOOKAHEAD;
    for (int lane = 0; lane < LANES; lane++) begin
      far_time[lane] = partner.partner_time(
          real'(2 * tb_cycle + 64'(lane)) + real'(adc.position) / real'(PHASES));
      partner_time_history[int'((2*tb_cycle+64'(lane))&HISTORY_MASK)] = far_time[lane];
      if (longint'($floor(far_time[lane])) + 1 > newest)
        newest = longint'($floor(far_time[lane])) + 1 + PARTNER_LOOKAHEAD;
    end
    partner.advance(newest, channel);
    local_position = loop_timed ? echo_position : adc.position;

    for (int lane = 0; lane < LANES; lane++) begin
      index = 2 * tb_cycle + 64'(lane);
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        // TX code from the PCS
        code = draw_tx_code();
        if (cycle >= 0 && (code == 3 || code < -2)) illegal_tx_count[pair]++;
        vif.pcs_dsp_tx_code[pair][lane] = 3'(code);

        // ADC sample
        case (adc_mode)
          ADC_CHANNEL: begin
            line_value = channel.sample(pair, index, local_position, far_time[lane]);
            if (adc.burst_symbols > 0 && ((adc.burst_pairs >> pair) & 1) != 0)
              line_value = (line_value >= 0.0) ? 1.0e6 : -1.0e6;
            sample = adc.convert(line_value, gained, channel.adc_noise());
            gained_history[pair][int'(index&HISTORY_MASK)] = gained;
            quant_history[pair][int'(index&HISTORY_MASK)] = real'(sample) - gained;
          end
          ADC_RANDOM: sample = rng.range(-adc_random_span, adc_random_span - 1);
          default: sample = 0;
        endcase
        vif.adc_dsp_sample[pair][lane] = 10'(sample);
      end
      if (adc.burst_symbols > 0) adc.burst_symbols--;
    end

    // PHY control inputs
    phase_code = ctl_phase;
    if (phase_illegal_rate > 0.0 && rng.chance(phase_illegal_rate)) begin
      phase_code = rng.range(4, 7);
      if (cycle >= 0) illegal_phase_count++;
    end
    vif.ctl_dsp_phase = 3'(phase_code);
    vif.ctl_dsp_role  = ctl_role;
  endfunction

  function void observe();
    bgt_port_sample_t port;
    int word;
    string problem;

    dut_cycle = current_dut_cycle();
    if (dut_cycle == 0) symbol0 = 2 * tb_cycle;

    // Every port value of this cycle to the scoreboard
    port.rst_n = vif.rst_n;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        port.adc[pair][lane] = sign_extend(longint'(vif.adc_dsp_sample[pair][lane]), ADC_W);
        port.tx[pair][lane] = sign_extend(longint'(vif.pcs_dsp_tx_code[pair][lane]), CODE_W);
        port.dac[pair][lane] = sign_extend(longint'(vif.dsp_dac_word[pair][lane]), DAC_W);
        port.soft_symbol[pair][lane] = sign_extend(longint'(vif.dsp_dec_soft[pair][lane]), SOFT_W);
        port.dec[pair][lane] = sign_extend(longint'(vif.dsp_dec_symbol[pair][lane]), CODE_W);
      end
    end
    port.valid = vif.dsp_dec_valid;
    port.afe_phase = int'(vif.dsp_afe_phase);
    port.afe_gain = int'(vif.dsp_afe_gain);
    port.role = vif.ctl_dsp_role;
    port.phase = int'(vif.ctl_dsp_phase);
    port.loc_rcvr_status = vif.dsp_ctl_loc_rcvr_status;
    port.psel = vif.psel;
    port.penable = vif.penable;
    port.pwrite = vif.pwrite;
    port.paddr = int'(vif.paddr);
    port.pwdata = vif.pwdata;
    port.pstrb = int'(vif.pstrb);
    port.prdata = vif.prdata;
    port.pready = vif.pready;
    port.pslverr = vif.pslverr;
    if (sample_on) scoreboard.sample(port);

    // DAC words onto the line
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        word = sign_extend(longint'(vif.dsp_dac_word[pair][lane]), DAC_W);
        channel.push_local(pair, 2 * tb_cycle + 64'(lane), dac.level(word));
      end
    end
    adc.command(int'(vif.dsp_afe_phase), int'(vif.dsp_afe_gain), dut_cycle < 0, problem);
    if (problem != "") fail(problem);
    if (follow_on && vif.dsp_ctl_loc_rcvr_status === 1'b1 && !last_status) check_follow();
    last_status = vif.dsp_ctl_loc_rcvr_status === 1'b1;

    if (dut_cycle >= 64'(RX_LATENCY) && vif.dsp_dec_valid === 1'b1) monitor();

    if (tb_cycle % 100000 == 0) note($sformatf("%s: cycle %0d", test_name, tb_cycle));
    if (tb_cycle >= watchdog_cycles && !finished) begin
      fail($sformatf("watchdog: test still running after %0d cycles", tb_cycle));
      finish();
    end
  endfunction

  function void monitor();
    longint position;
    longint symbol;
    int soft_value;
    int decision;
    int expected;
    int error;
    real filtered;
    real filtered_quant;
    int slot;
    longint partner_index;

    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        position   = 2 * (dut_cycle - 64'(RX_LATENCY)) + 64'(lane);
        soft_value = sign_extend(longint'(vif.dsp_dec_soft[pair][lane]), SOFT_W);
        decision   = sign_extend(longint'(vif.dsp_dec_symbol[pair][lane]), CODE_W);
        if (decision >= -2 && decision <= 2) decision_count[pair][decision+2]++;
        else decision_other++;

        if (snr_on) begin
          error = soft_value - SOFT_LEVEL * decision;
          error_power[pair] += real'(error) * real'(error);
          level_power[pair] += real'(decision * decision);
          snr_count[pair]++;
        end

        // Decision and the partner time of its sample, DESKEW 0 as in every start-up
        if (follow_on) begin
          slot = int'(follow_count[pair] % FOLLOW_WINDOW);
          follow_decision[pair][slot] = decision;
          follow_time[pair][slot] = partner_time_history[int'((symbol0+position)&HISTORY_MASK)];
          follow_count[pair]++;
        end

        // Partner symbol at the sampling instant of this RX position
        symbol = position - 64'(align_deskew[pair]);
        partner_index = symbol0 + symbol;
        if (align_timed)
          partner_index = longint'($floor(
              partner_time_history[int'((symbol0+symbol)&HISTORY_MASK)] - align_phase + 0.5
          ));

        if (align_search && symbol >= 0)
          for (int delay = 0; delay < ALIGN_SEARCH_SPAN; delay++)
          if (decision == partner.symbol(pair, partner_index - 64'(delay)))
            align_matches[pair][delay]++;

        if (align_on) begin
          if (symbol >= 0 && partner_index - 64'(align_delay[pair]) >= 0) begin
            expected = partner.symbol(pair, partner_index - 64'(align_delay[pair]));
            align_checks++;
            error = soft_value - SOFT_LEVEL * expected;
            align_pair_square[pair] += real'(error) * real'(error);
            if (error < 0) error = -error;
            if (error > align_pair_worst[pair]) align_pair_worst[pair] = error;
            if (decision != expected) begin
              align_errors++;
              align_pair_errors[pair]++;
              if (align_errors <= 8)
                $display(
                    "bgt_tb: pair %0d lane %0d DUT cycle %0d: decision %0d, partner sent %0d",
                    pair,
                    lane,
                    dut_cycle,
                    decision,
                    expected
                );
            end
          end
        end

        // Echo at the canceller input, rebuilt from the ADC input with the loaded FFE
        if (cancel_on) begin
          symbol = position - 64'(cancel_deskew[pair]);
          if (symbol >= 64'(FFE_TAPS)) begin
            filtered = 0.0;
            filtered_quant = 0.0;
            for (int tap = 0; tap < FFE_TAPS; tap++) begin
              slot = int'((symbol0 + symbol + 64'(FFE_CURSOR - tap)) & HISTORY_MASK);
              filtered += ffe_used[pair][tap] * gained_history[pair][slot];
              filtered_quant += ffe_used[pair][tap] * quant_history[pair][slot];
            end
            filtered *= gain_used[pair] / 16777216.0;
            filtered_quant *= gain_used[pair] / 16777216.0;
            cancel_input[pair] += filtered * filtered;
            cancel_residual[pair] += real'(soft_value) * real'(soft_value);
            cancel_clean[pair] += (real'(soft_value) - filtered_quant) * (real'(soft_value) - filtered_quant);
            cancel_count[pair]++;
          end
        end
      end
    end
  endfunction

  // Advance to the drive slot of a later cycle
  task cycles(int count);
    repeat (count) @(posedge vif.clk);
    #2;
  endtask

  task reset_dut(int low_cycles);
    vif.rst_n = 1'b0;
    cycles(low_cycles);
    vif.rst_n = 1'b1;
    cycles(2);
  endtask

  // Register access with the expected error response
  task write_reg(int address, int unsigned data, bit expect_error = 1'b0, bit [3:0] strobe = 4'hF);
    bit error;
    int unsigned rdata;
    apb.transfer(1'b1, address, data, strobe, rdata, error);
    if (error != expect_error)
      fail(
          $sformatf(
          "write of 0x%08h to 0x%03h: PSLVERR %0d, expected %0d", data, address, error, expect_error
          ));
    if (rdata != 0) fail($sformatf("write to 0x%03h returned PRDATA 0x%08h", address, rdata));
  endtask

  task read_reg(int address, output int unsigned data, input bit expect_error = 1'b0);
    bit error;
    apb.read(address, data, error);
    if (error != expect_error)
      fail($sformatf("read of 0x%03h: PSLVERR %0d, expected %0d", address, error, expect_error));
    if (error && data != 0)
      fail($sformatf("failed read of 0x%03h returned PRDATA 0x%08h", address, data));
  endtask

  task expect_reg(int address, int unsigned expected, int unsigned mask = 32'hFFFF_FFFF);
    int unsigned data;
    read_reg(address, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf(
           "read of 0x%03h returned 0x%08h, expected 0x%08h", address, data & mask, expected & mask
           ));
  endtask

  task load_coef(int unit, int pair, int filter, int tap, int unsigned word);
    int error_count;
    apb.coef_load(unit, pair, filter, tap, word, error_count);
    if (error_count != 0)
      fail($sformatf(
           "LOAD of unit %0d pair %0d filter %0d tap %0d got PSLVERR", unit, pair, filter, tap));
  endtask

  task read_coef(int unit, int pair, int filter, int tap, output int value);
    int error_count;
    apb.coef_read(unit, pair, filter, tap, value, error_count);
    if (error_count != 0)
      fail($sformatf(
           "READ of unit %0d pair %0d filter %0d tap %0d got PSLVERR", unit, pair, filter, tap));
  endtask

  // Channel and coefficient files made by the scripts
  function void open_channel(string channel_tag, string coef_tag);
    coefs = new();
    if (!channel.load({channel_dir, "/channel_", channel_tag, ".txt"}))
      fail($sformatf("channel %s missing", channel_tag));
    if (!coefs.load({channel_dir, "/coef_", coef_tag, ".txt"}))
      fail($sformatf("coefficients %s missing", coef_tag));
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int tap = 0; tap < FFE_TAPS; tap++) ffe_used[pair][tap] = coefs.ffe_used(pair, tap);
      gain_used[pair] = coefs.gain_used(pair);
      align_delay[pair] = coefs.delay[pair];
      align_deskew[pair] = coefs.deskew[pair];
      cancel_deskew[pair] = coefs.deskew[pair];
    end
    note($sformatf(
         "channel %s (%0.0f m), coefficients %s, AFE phase %0d gain code %0d",
         channel_tag,
         channel.length_m,
         coef_tag,
         coefs.afe_phase,
         coefs.afe_gain
         ));
  endfunction

  // Program the AFE, the pair settings and every coefficient of a set
  task program_design(bgt_tb_coef_file set);
    int unsigned deskew_word;
    write_reg(REG_AFE, (set.afe_gain << 8) | set.afe_phase);
    deskew_word = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) deskew_word |= set.deskew[pair] << (4 * pair);
    write_reg(REG_DESKEW, deskew_word);
    write_reg(REG_CANCEL_SHIFT, set.cancel_shift_word());
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int tap = 0; tap < FFE_TAPS; tap++) load_coef(2, pair, 0, tap, set.ffe[pair][tap]);
      load_coef(4, pair, 0, 0, set.gain[pair]);
      for (int tap = 0; tap < DFE_TAPS; tap++) load_coef(3, pair, 0, tap, set.dfe[pair][tap]);
      for (int tap = 0; tap < EC_TAPS; tap++) load_coef(0, pair, 0, tap, set.echo[pair][tap]);
      for (int filter = 0; filter < NEXT_FILTERS; filter++) begin
        for (int tap = 0; tap < NEXT_TAPS; tap++)
        load_coef(1, pair, filter, tap, set.next[pair][filter][tap]);
      end
    end
    note($sformatf(
         "loaded %0d coefficients per pair",
         FFE_TAPS + 1 + DFE_TAPS + EC_TAPS + NEXT_FILTERS * NEXT_TAPS
         ));
  endtask

  // Look for the partner delay of every pair over the next decisions
  function void align_start_search();
    align_timed = 1'b1;
    align_phase = partner_time_history[int'((2*tb_cycle)&HISTORY_MASK)];
    align_phase = align_phase - $floor(align_phase);
    foreach (align_matches[pair, delay]) align_matches[pair][delay] = 0;
    foreach (align_deskew[pair]) align_deskew[pair] = 0;
    align_search = 1'b1;
  endfunction

  // Take the delay with the most matches on every pair
  function void align_lock(string label);
    int best;
    align_search = 1'b0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      best = 0;
      for (int delay = 0; delay < ALIGN_SEARCH_SPAN; delay++) begin
        if (align_matches[pair][delay] > align_matches[pair][best]) best = delay;
      end
      align_delay[pair] = best;
      note($sformatf(
           "%s: pair %0d decisions follow the partner by %0d symbols (%0d matches at that delay)",
           label,
           pair,
           best,
           align_matches[pair][best]
           ));
    end
    if (follow_on) compare_follow(label);
  endfunction

  // Match the last FOLLOW_WINDOW decisions of a pair with the partner's
  // symbols and with their negation at every delay. The symbol of a decision
  // is the partner symbol nearest to its sample less the delay, with the
  // nearest symbol taken against the phase of the newest sample, as
  // align_lock takes it against the phase of its search.
  function void match_follow(int pair, output int best, output int matched, output int best_negated,
                             output int negated, output real phase_reference);
    int right[ALIGN_SEARCH_SPAN];
    int inverse[ALIGN_SEARCH_SPAN];
    int newest;
    int slot;
    int sent;
    longint index;
    newest = int'((follow_count[pair] - 1) % FOLLOW_WINDOW);
    phase_reference = follow_time[pair][newest] - $floor(follow_time[pair][newest]);
    foreach (right[delay]) begin
      right[delay] = 0;
      inverse[delay] = 0;
    end
    for (int age = 0; age < FOLLOW_WINDOW; age++) begin
      slot = (newest - age + FOLLOW_WINDOW) % FOLLOW_WINDOW;
      index = longint'($floor(follow_time[pair][slot] - phase_reference + 0.5));
      for (int delay = 0; delay < ALIGN_SEARCH_SPAN; delay++) begin
        sent = partner.symbol(pair, index - 64'(delay), SYMBOL_HISTORY);
        if (sent == -99) continue;
        if (follow_decision[pair][slot] == sent) right[delay]++;
        if (follow_decision[pair][slot] == -sent) inverse[delay]++;
      end
    end

    // Best delay, and the delay where the negation beats the symbols most
    best = 0;
    best_negated = 0;
    for (int delay = 1; delay < ALIGN_SEARCH_SPAN; delay++) begin
      if (right[delay] > right[best]) best = delay;
      if (inverse[delay] - right[delay] > inverse[best_negated] - right[best_negated]) best_negated = delay;
    end
    matched = right[best];
    negated = inverse[best_negated];
  endfunction

  // Verdict on one pair's last decisions, and whether it follows the partner
  function bit follow_verdict(int pair, string label, output int delay, output real phase_reference);
    int matched;
    int best_negated;
    int negated;
    string verdict;
    match_follow(pair, delay, matched, best_negated, negated, phase_reference);
    if (FOLLOW_WINDOW - matched <= FOLLOW_ERRORS) verdict = "follows the partner";
    else if (negated >= FOLLOW_WINDOW - FOLLOW_ERRORS) verdict = "decides the negated partner symbols";
    else verdict = "does not follow the partner";
    note($sformatf(
         "%s: pair %0d %s: %0d of its last %0d decisions match the partner at delay %0d, %0d match the negation at delay %0d",
         label, pair, verdict, matched, FOLLOW_WINDOW, delay, negated, best_negated));
    return FOLLOW_WINDOW - matched <= FOLLOW_ERRORS;
  endfunction

  // Check every counted pair in a cycle in which the status goes OK
  function void check_follow();
    bgt_tb_follow_record record;
    string label;
    record = new();
    record.cycle = dut_cycle;
    record.link_start = phy.link_start;
    label = $sformatf("status OK in cycle %0d", dut_cycle);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      record.counted[pair] = ((follow_pairs >> pair) & 1) != 0;
      record.delay[pair] = -1;
      record.phase[pair] = 0.0;
      if (!record.counted[pair]) continue;
      if (follow_count[pair] < FOLLOW_WINDOW) begin
        fail($sformatf("%s with only %0d decisions of pair %0d to check", label, follow_count[pair], pair));
        continue;
      end
      if (!follow_verdict(pair, label, record.delay[pair], record.phase[pair]))
        fail($sformatf("%s while pair %0d does not follow the partner (more than %0d of its last %0d decisions wrong at every delay)",
                       label, pair, FOLLOW_ERRORS, FOLLOW_WINDOW));
    end
    follow_records.push_back(record);
  endfunction

  // Compare the delays that align_lock found with those at every OK of this
  // start, taking both to the phase of the OK. A phase that moved by half a
  // UI or more since the OK is reported, because the delay is then ambiguous.
  function void compare_follow(string label);
    int expected;
    real moved;
    foreach (follow_records[index]) begin
      if (follow_records[index].link_start != phy.link_start || phy.link_start < 0) continue;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if (!follow_records[index].counted[pair] || follow_records[index].delay[pair] < 0) continue;
        moved = align_phase - follow_records[index].phase[pair];
        expected = follow_records[index].delay[pair] - int'($floor(moved + 0.5));
        if (moved - $floor(moved + 0.5) > 0.4 || moved - $floor(moved + 0.5) < -0.4)
          note($sformatf("%s: pair %0d sampled %0.2f UI away from its phase at the OK in cycle %0d",
                         label, pair, moved - $floor(moved + 0.5), follow_records[index].cycle));
        if (align_delay[pair] != expected)
          fail($sformatf(
               "%s: pair %0d decides at delay %0d, but it followed the partner at delay %0d when the status went OK in cycle %0d",
               label, pair, align_delay[pair], expected, follow_records[index].cycle));
      end
    end
  endfunction

  // Slicer SNR per pair in dB
  function real snr_db(int pair);
    if (snr_count[pair] == 0 || error_power[pair] <= 0.0) return 99.0;
    return decibel(level_power[pair] * real'(SOFT_LEVEL * SOFT_LEVEL) / error_power[pair]);
  endfunction

  function void finish();
    int unsigned board_errors;
    int unsigned board_checks;
    if (finished) return;
    finished = 1'b1;
    scoreboard.report();
    board_errors = scoreboard.error_count();
    board_checks = scoreboard.check_count();
    if (apb.timeouts != 0) fail($sformatf("%0d APB transfers timed out", apb.timeouts));
    if (board_checks == 0) fail("the scoreboard made no checks");
    $display(
        "bgt_tb: %s: %0d cycles, %0d APB transfers, %0d scoreboard checks, %0d scoreboard errors, %0d testbench errors",
        test_name, tb_cycle, apb.transfers, board_checks, board_errors, errors);
    if (board_errors == 0 && errors == 0) begin
      $display("bgt_tb: TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("bgt_tb: TEST %s FAILED", test_name);
      $fatal(1, "test failed");
    end
  endfunction

endclass
