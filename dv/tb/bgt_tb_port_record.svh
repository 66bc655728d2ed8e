// Port traffic recorder

class bgt_tb_port_record extends bgt_scoreboard;
  virtual bgt_tb_if vif;
  string file_name;
  int file;
  longint cycles;
  realtime clock_period;
  realtime last_time;

  // Expected outputs and their checked bits
  logic [NUM_PAIRS-1:0][LANES-1:0][DAC_W-1:0] dac_expected, dac_care;
  logic [NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] soft_expected, soft_care;
  logic [NUM_PAIRS-1:0][LANES-1:0][CODE_W-1:0] symbol_expected, symbol_care;
  logic valid_expected, valid_care;
  logic [AFE_PHASE_W-1:0] phase_expected, phase_care;
  logic [AFE_GAIN_W-1:0] gain_expected, gain_care;
  logic status_expected, status_care;
  logic [31:0] prdata_expected, prdata_care;
  logic pready_expected, pready_care;
  logic pslverr_expected, pslverr_care;

  function new(virtual bgt_tb_if port, string name, realtime period);
    super.new("scoreboard");
    vif = port;
    file_name = name;
    clock_period = period;
    cycles = 0;
    last_time = 0;
    file = $fopen(file_name, "w");
    if (file == 0) $fatal(1, "bgt_tb_port_record: cannot open %s", file_name);
    $fdisplay(file, "bgt_port_record %0d %0d %0d %0d %0d %0d %0d %0d", NUM_PAIRS, LANES, ADC_W,
              CODE_W, DAC_W, SOFT_W, AFE_PHASE_W, AFE_GAIN_W);
    $display("bgt_tb: recording the port traffic into %s", file_name);
  endfunction

  function void clear_expected();
    dac_expected = '0;
    dac_care = '0;
    soft_expected = '0;
    soft_care = '0;
    symbol_expected = '0;
    symbol_care = '0;
    valid_expected = 1'b0;
    valid_care = 1'b0;
    phase_expected = '0;
    phase_care = '0;
    gain_expected = '0;
    gain_care = '0;
    status_expected = 1'b0;
    status_care = 1'b0;
    prdata_expected = '0;
    prdata_care = '0;
    pready_expected = 1'b0;
    pready_care = 1'b0;
    pslverr_expected = 1'b0;
    pslverr_care = 1'b0;
  endfunction

  function bit ends_with(string text, string tail);
    if (text.len() < tail.len()) return 1'b0;
    return text.substr(text.len() - tail.len(), text.len() - 1) == tail;
  endfunction

  // Route one scoreboard check to the port it names
  function void expect_port(string what, int expected);
    int pair;
    int lane;

    if ($sscanf(what, "pair %d lane %d", pair, lane) == 2) begin
      if (ends_with(what, "dsp_dac_word")) begin
        dac_expected[pair][lane] = DAC_W'(expected);
        dac_care[pair][lane] = '1;
      end else if (ends_with(what, "dsp_dec_soft")) begin
        soft_expected[pair][lane] = SOFT_W'(expected);
        soft_care[pair][lane] = '1;
      end else if (ends_with(what, "dsp_dec_symbol")) begin
        symbol_expected[pair][lane] = CODE_W'(expected);
        symbol_care[pair][lane] = '1;
      end else begin
        $fatal(1, "bgt_tb_port_record: no port for the check '%s'", what);
      end
    end else if (what == "dsp_afe_phase") begin
      phase_expected = AFE_PHASE_W'(expected);
      phase_care = '1;
    end else if (what == "dsp_afe_gain") begin
      gain_expected = AFE_GAIN_W'(expected);
      gain_care = '1;
    end else if (what == "dsp_dec_valid") begin
      valid_expected = expected[0];
      valid_care = 1'b1;
    end else if (what == "dsp_ctl_loc_rcvr_status") begin
      status_expected = expected[0];
      status_care = 1'b1;
    end else if (what == "pready" || what.substr(0, 6) == "pready,") begin
      pready_expected = expected[0];
      pready_care = 1'b1;
    end else if (ends_with(what, " pslverr")) begin
      pslverr_expected = expected[0];
      pslverr_care = 1'b1;
    end else if (ends_with(what, " prdata") || ends_with(what, " counter")) begin
      prdata_expected = 32'(expected);
      prdata_care = '1;
    end else begin
      $fatal(1, "bgt_tb_port_record: no port for the check '%s'", what);
    end
  endfunction

  virtual function void check_bit(string what, bit expected, bit seen);
    super.check_bit(what, expected, seen);
    expect_port(what, int'(expected));
  endfunction

  virtual function void check_int(string what, int expected, int seen);
    super.check_int(what, expected, seen);
    expect_port(what, expected);
  endfunction

  virtual function void check_hex(string what, int unsigned expected, int unsigned seen);
    super.check_hex(what, expected, seen);
    expect_port(what, int'(expected));
  endfunction

  // Write the inputs of the cycle and what the model expects of the outputs
  virtual function void sample (bgt_port_sample_t s);
    realtime now = $realtime;

    if (cycles > 0 && (now - last_time > 1.001 * clock_period || now - last_time < 0.999 * clock_period))
      $fatal(
          1,
          "bgt_tb_port_record: no sample between %0t and %0t, the record would skip a cycle",
          last_time,
          now
      );
    last_time = now;

    clear_expected();
    super.sample(s);

    $fdisplay(
        file,
        "cycle %h %h %h %h %h %h %h %h %h %h %h %h  %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        vif.rst_n, vif.adc_dsp_sample, vif.pcs_dsp_tx_code, vif.ctl_dsp_phase, vif.ctl_dsp_role,
        vif.psel, vif.penable, vif.pwrite, vif.paddr, vif.pwdata, vif.pstrb, vif.pprot,
        dac_expected, dac_care, soft_expected, soft_care, symbol_expected, symbol_care,
        valid_expected, valid_care, phase_expected, phase_care, gain_expected, gain_care,
        status_expected, status_care, prdata_expected, prdata_care, pready_expected, pready_care,
        pslverr_expected, pslverr_care);
    cycles++;
  endfunction

  function void close();
    if (file == 0) return;
    $fdisplay(file, "end %0d", cycles);
    $fclose(file);
    file = 0;
    $display("bgt_tb: %0d cycles recorded into %s", cycles, file_name);
  endfunction

endclass
