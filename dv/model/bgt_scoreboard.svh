// Port-level scoreboard of bgt_top

class bgt_scoreboard;

  localparam int PRINT_LIMIT = 20;
  localparam int RELEASE_EDGES = 2;

  localparam int AFE_PHASE_RESET = 0;
  localparam int AFE_GAIN_RESET = 32;

  string        instance_name;
  bgt_ref_model reference;
  int           verbose;
  int unsigned  errors;
  int unsigned  checks;

  // Mismatches of each check, with the cycles of the first and the last
  int unsigned  group_errors[string];
  int           group_first[string];
  int           group_last[string];

  // Reset tracking
  bit           reset_seen;
  bit           in_reset;
  int           release_count;
  int           cycle;
  longint       sample_index;

  // AFE flops load the phase command and the gain code on every edge
  bit           afe_known;
  int           phase_previous;
  int           gain_previous;

  // Coefficient read data
  int unsigned  coef_rdata_reg;

  // Access phase that began in reset
  bit           carried;

  // Coefficient command in flight
  bit           command_active;
  int           command_cycle;
  bit           command_read;
  coef_unit_e   command_unit;
  int           command_pair;
  int           command_filter;
  int           command_tap;
  bit           rdata_pending;
  int           rdata_cycle;
  int unsigned  rdata_value;

  function new(string name = "scoreboard");
    instance_name = name;
    reference = new();
    verbose = 0;
    errors = 0;
    checks = 0;
    reset_seen = 0;
    in_reset = 0;
    release_count = 0;
    cycle = 0;
    sample_index = -1;
    afe_known = 0;
    phase_previous = AFE_PHASE_RESET;
    gain_previous = AFE_GAIN_RESET;
    reset_registers();
  endfunction

  function int unsigned error_count();
    return errors;
  endfunction

  function int unsigned check_count();
    return checks;
  endfunction

  function void set_verbose(int level);
    verbose = level;
  endfunction

  function bgt_ref_model model();
    return reference;
  endfunction

  function void report();
    $display("%s: %0d checks, %0d errors", instance_name, checks, errors);
    foreach (group_errors[group]) begin
      $display("%s:   %s: %0d errors, cycles %0d to %0d", instance_name, group,
               group_errors[group], group_first[group], group_last[group]);
    end
  endfunction

  // Check of a message with the lane and symbol left out, so that a port counts once per pair
  function string error_group(string what);
    int colon;
    if (what.len() < 6 || what.substr(0, 4) != "pair ") return what;
    for (colon = 5; colon < what.len(); colon++) if (what[colon] == ":") break;
    if (colon >= what.len()) return what;
    return {what.substr(0, 5), what.substr(colon, what.len() - 1)};
  endfunction

  function void reset_registers();
    coef_rdata_reg = 0;
    command_active = 0;
    command_cycle = 0;
    command_read = 0;
    command_unit = COEF_UNIT_ECHO;
    command_pair = 0;
    command_filter = 0;
    command_tap = 0;
    rdata_pending = 0;
    rdata_cycle = 0;
    rdata_value = 0;
    carried = 0;
  endfunction

  // Reporting
  function string when();
    if (in_reset) return $sformatf("sample %0d (in reset)", sample_index);
    return $sformatf("cycle %0d", cycle);
  endfunction

  function void note(int level, string text);
    if (verbose >= level) $display("%s: %s: %s", instance_name, when(), text);
  endfunction

  function void fail(string what, string text);
    string group = error_group(what);
    if (!group_errors.exists(group)) begin
      group_errors[group] = 0;
      group_first[group]  = in_reset ? -1 : cycle;
    end
    group_errors[group]++;
    group_last[group] = in_reset ? -1 : cycle;
    errors++;
    if (errors <= PRINT_LIMIT) $display("%s: ERROR %s: %s", instance_name, when(), text);
    if (errors == PRINT_LIMIT)
      $display("%s: error limit reached, further errors are only counted", instance_name);
  endfunction

  virtual function void check_bit(string what, bit expected, bit seen);
    checks++;
    if (verbose >= 3) note(3, $sformatf("%s %0d", what, seen));
    if (seen != expected) fail(what, $sformatf("%s expected %0d, seen %0d", what, expected, seen));
  endfunction

  virtual function void check_int(string what, int expected, int seen);
    checks++;
    if (verbose >= 3) note(3, $sformatf("%s %0d", what, seen));
    if (seen != expected) fail(what, $sformatf("%s expected %0d, seen %0d", what, expected, seen));
  endfunction

  virtual function void check_hex(string what, int unsigned expected, int unsigned seen);
    checks++;
    if (verbose >= 3) note(3, $sformatf("%s 0x%08h", what, seen));
    if (seen != expected)
      fail(what, $sformatf("%s expected 0x%08h, seen 0x%08h", what, expected, seen));
  endfunction

  function void check_symbol(string what, int pair, int lane, int symbol, int expected, int seen);
    check_int($sformatf("pair %0d lane %0d symbol %0d: %s", pair, lane, symbol, what), expected,
              seen);
  endfunction

  // One clock cycle of port values
  virtual function void sample (bgt_port_sample_t s);
    sample_index++;

    // Follow the reset and its two-edge release
    if (!s.rst_n) begin
      bit entering = !in_reset || !reset_seen;
      reset_seen = 1;
      in_reset = 1;
      release_count = 0;
      if (entering) enter_reset();
    end else if (in_reset) begin
      release_count++;
      if (release_count > RELEASE_EDGES) begin
        in_reset = 0;
        cycle = 0;
        note(1, "reset released");
      end
    end

    // Nothing is known before the first reset
    if (!reset_seen) return;

    check_afe(s);
    afe_known = 1;

    if (in_reset) begin
      phase_previous = AFE_PHASE_RESET;
      gain_previous  = AFE_GAIN_RESET;
      check_reset_outputs(s);
      carried = s.psel && s.penable;
      return;
    end

    // Complete a coefficient read
    if (rdata_pending && cycle >= rdata_cycle) begin
      coef_rdata_reg = rdata_value;
      rdata_pending  = 0;
    end

    // Registers and coefficients as held in this cycle
    reference.begin_cycle();
    check_outputs(s);
    check_apb(s);

    // Capture the read value as held in C1
    if (command_active && command_read && cycle == command_cycle + 1) begin
      rdata_value =
          unsigned'(reference.coef_value(command_unit, command_pair, command_filter, command_tap));
      rdata_pending = 1;
      rdata_cycle = command_cycle + 3;
    end

    reference.step(s.adc, s.tx, s.phase, s.role);
    phase_previous = reference.afe_phase_port;
    gain_previous  = reference.afe_gain_port;
    if (command_active && cycle >= command_cycle + 2) command_active = 0;
    cycle++;
  endfunction

  function void enter_reset();
    note(1, "reset asserted");
    reference.reset();
    reset_registers();
  endfunction

  function void check_afe(bgt_port_sample_t s);
    if (!afe_known) return;
    check_int("dsp_afe_phase", phase_previous, s.afe_phase);
    check_int("dsp_afe_gain", gain_previous, s.afe_gain);
  endfunction

  function void check_reset_outputs(bgt_port_sample_t s);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        check_int($sformatf("pair %0d lane %0d: dsp_dac_word", pair, lane), 0, s.dac[pair][lane]);
        check_int($sformatf("pair %0d lane %0d: dsp_dec_soft", pair, lane), 0,
                  s.soft_symbol[pair][lane]);
        check_int($sformatf("pair %0d lane %0d: dsp_dec_symbol", pair, lane), 0, s.dec[pair][lane]);
      end
    end
    check_bit("dsp_dec_valid", 0, s.valid);
    check_bit("dsp_ctl_loc_rcvr_status", 0, s.loc_rcvr_status);
    check_bit("pready", 0, s.pready);

    // Leave the read data of an access phase in reset unchecked, because no rule fixes it while the
    // port answers no transfer
    if (!(s.psel && s.penable && !s.pwrite)) check_hex("reset prdata", 0, s.prdata);
  endfunction

  function void check_outputs(bgt_port_sample_t s);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int symbol = reference.symbol_port[pair][lane];
        check_symbol("dsp_dac_word", pair, lane, 2 * (cycle - DAC_LATENCY) + lane,
                     reference.dac_port[pair][lane], s.dac[pair][lane]);
        check_symbol("dsp_dec_soft", pair, lane, symbol, reference.soft_port[pair][lane],
                     s.soft_symbol[pair][lane]);
        check_symbol("dsp_dec_symbol", pair, lane, symbol, reference.dec_port[pair][lane],
                     s.dec[pair][lane]);
      end
    end
    check_bit("dsp_dec_valid", reference.valid_port, s.valid);
    check_bit("dsp_ctl_loc_rcvr_status", reference.loc_rcvr_status(), s.loc_rcvr_status);
  endfunction

  // APB access phase
  function bit busy();
    return command_active && (cycle == command_cycle + 1 || cycle == command_cycle + 2);
  endfunction

  function void check_apb(bgt_port_sample_t s);
    int    offset = s.paddr & 'hFFC;
    string direction = "read";
    bit    held;

    // Idle and setup cycles
    if (!(s.psel && s.penable)) begin
      carried = 0;
      check_bit("pready, outside an access phase", 1, s.pready);
      check_hex("outside an access phase prdata", 0, s.prdata);
      return;
    end

    // Wait states
    if (s.pwrite) direction = "write";
    held = busy() && ((offset == ADDR_COEF_RDATA && !s.pwrite) ||
                      (offset == ADDR_COEF_CMD && s.pwrite));
    if (carried && !s.pready) begin
      note(2, $sformatf("%s of 0x%03h kept up through the reset still waits", direction, offset));
    end else begin
      check_bit($sformatf("pready, %s of 0x%03h", direction, offset), !held, s.pready);
    end

    // Read data of a waiting cycle
    if (!s.pready) begin
      int unsigned expected = s.pwrite ? 0 : read_data(offset);
      check_hex($sformatf("waiting %s 0x%03h prdata", direction, offset), expected, s.prdata);
      return;
    end

    carried = 0;
    if (s.pwrite) write_transfer(s, offset);
    else read_transfer(s, offset);
  endfunction

  function int unsigned register_value(int offset);
    case (offset)
      ADDR_COEF_RDATA: return coef_rdata_reg;
      ADDR_COEF_CMD:   return {31'b0, busy()};
      default:         return reference.read_register(offset, cycle);
    endcase
  endfunction

  function int unsigned read_data(int offset);
    if (!register_in_map(offset)) return 0;
    return register_value(offset);
  endfunction

  function void read_transfer(bgt_port_sample_t s, int offset);
    bgt_count_kind_e kind;
    int              pair;
    string           what = $sformatf("read 0x%03h", offset);
    if (!register_in_map(offset)) begin
      note(2, $sformatf("%s outside the map", what));
      check_bit({what, " pslverr"}, 1, s.pslverr);
      check_hex({what, " prdata"}, 0, s.prdata);
      return;
    end
    check_bit({what, " pslverr"}, 0, s.pslverr);
    if (counter_at(offset, kind, pair)) begin
      int unsigned expected = reference.counter_value(kind, pair, cycle);
      note(2, $sformatf("%s counter %0d", what, s.prdata));
      check_int({what, " counter"}, int'(expected), int'(s.prdata));
      return;
    end
    note(2, $sformatf("%s data 0x%08h", what, s.prdata));
    check_hex({what, " prdata"}, register_value(offset), s.prdata);
  endfunction

  function bit coef_addr_valid();
    int unsigned address = reference.regs.word(ADDR_COEF_ADDR);
    return coef_address_valid((address >> 16) & 7, (address >> 8) & 3, address & 'h7F);
  endfunction

  function void write_transfer(bgt_port_sample_t s, int offset);
    int unsigned data = s.pwdata;
    string       what = $sformatf("write 0x%03h", offset);
    string       outcome = "";
    bit          command;
    bit          refused;

    command = offset == ADDR_COEF_CMD && (data[1:0] == COEF_CMD_READ || data[1:0] == COEF_CMD_LOAD);
    refused = !register_in_map(offset) || register_read_only(offset) || (s.pstrb & 'hF) != 'hF ||
        (command && !coef_addr_valid());
    if (refused) outcome = " refused";
    note(2, $sformatf("%s data 0x%08h strobes 0x%0h%s", what, data, s.pstrb, outcome));
    check_bit({what, " pslverr"}, refused, s.pslverr);
    check_hex({what, " prdata"}, 0, s.prdata);
    if (refused) return;
    if (offset == ADDR_COEF_CMD) begin
      if (command) start_command(data[1:0] == COEF_CMD_READ);
      return;
    end
    reference.write_register(cycle, offset, data);
  endfunction

  function void start_command(bit read);
    int unsigned address = reference.regs.word(ADDR_COEF_ADDR);
    int unsigned wdata = reference.regs.word(ADDR_COEF_WDATA);
    string       kind = "read";
    string       detail = "";
    command_active = 1;
    command_cycle = cycle;
    command_read = read;
    command_unit = coef_unit_e'((address >> 16) & 7);
    command_filter = (address >> 8) & 3;
    command_pair = (address >> 12) & 3;
    command_tap = address & 'h7F;
    if (!read) kind = "load";
    if (!read) detail = $sformatf(" data %0d", coef_word(wdata));
    note(1, $sformatf(
         "coefficient %s unit %0d pair %0d filter %0d tap %0d%s",
         kind,
         command_unit,
         command_pair,
         command_filter,
         command_tap,
         detail
         ));
    if (!read) begin
      reference.load_coef(cycle + 2, command_unit, command_pair, command_filter, command_tap,
                          coef_word(wdata));
    end
  endfunction

endclass
