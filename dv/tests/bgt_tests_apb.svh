// APB transfer sequence and reset tests

  typedef enum int {
    SEQUENCE_WRITE_READ_SAME,
    SEQUENCE_WRITE_READ_OTHER,
    SEQUENCE_READ_WRITE,
    SEQUENCE_READ_READ,
    SEQUENCE_GAP_NEXT_ADDRESS,
    SEQUENCE_GAP_OTHER_ADDRESS,
    SEQUENCE_LONG_GAP,
    SEQUENCE_REFUSED,
    SEQUENCE_COEF_HELD,
    SEQUENCE_KINDS
  } apb_sequence_e;

  typedef enum int {
    RESET_SETUP_READ,
    RESET_SETUP_WRITE,
    RESET_HELD_READ,
    RESET_HELD_WRITE,
    RESET_HELD_COEF_READ,
    RESET_KINDS
  } apb_reset_e;

  localparam int APB_SEQUENCE_STEPS = 240;
  localparam int APB_RESET_ROUNDS = 15;
  localparam int APB_HOLES[8] = '{'h01C, 'h0AC, 'h11C, 'h118, 'h154, 'h194, 'h300, 'hFFC};

  // Register groups by offset: configuration and coefficients, counters and adaptation,
  // averages, timing and sequencer, schedule
  function automatic int register_group(int offset);
    if (offset < 'h030) return 0;
    if (offset < 'h0B0) return 1;
    if (offset < 'h100) return 2;
    if (offset < 'h200) return 3;
    return 4;
  endfunction

  function automatic register_entry_t pick_register(bgt_tb_env env, register_list_t list);
    return list[env.rng.range(0, list.size() - 1)];
  endfunction

  // A register of the list outside the group of the one given
  function automatic register_entry_t pick_other(bgt_tb_env env, register_list_t list,
                                                 register_entry_t near);
    register_entry_t entry;
    do entry = pick_register(env, list);
    while (register_group(entry.offset) == register_group(near.offset));
    return entry;
  endfunction

  task automatic sequence_write(bgt_tb_env env, register_entry_t entry, output int unsigned word);
    word = 32'(env.rng.next());
    env.write_reg(entry.offset + env.rng.range(0, 3), word, entry.access == ACCESS_RO);
  endtask

  task automatic sequence_read(bgt_tb_env env, register_entry_t entry);
    int unsigned value;
    env.read_reg(entry.offset + env.rng.range(0, 3), value);
  endtask

  task automatic sequence_read_back(bgt_tb_env env, register_entry_t entry, int unsigned word);
    int unsigned value;
    env.read_reg(entry.offset, value);
    if (entry.access == ACCESS_RW)
      env.check(value == stored_value(entry, word), $sformatf(
                "%s read right after a write of 0x%08h returned 0x%08h, expected 0x%08h",
                register_label(entry),
                word,
                value,
                stored_value(entry, word)
                ));
  endtask

  // Back-to-back transfers across the register groups, short gaps and held coefficient reads
  task automatic test_apb_sequences(bgt_tb_env env);
    register_list_t map;
    register_list_t read_targets;
    register_list_t write_targets;
    register_entry_t first;
    register_entry_t second;
    register_entry_t parked;
    apb_sequence_e kind;
    int counts[SEQUENCE_KINDS];
    int unsigned word;
    int unsigned value;
    int unit;
    int filter;
    int tap;
    int held_reads;

    // Every register but those that turn on a loop or a restart when written
    map = register_map();
    foreach (map[index]) begin
      register_entry_t entry = map[index];
      if (entry.access != ACCESS_WO) read_targets.push_back(entry);
      if (entry.access == ACCESS_WO || entry.access == ACCESS_COMMAND || entry.name == "AFE" ||
          entry.name == "ADAPT_CTRL" || entry.name == "AGC_CTRL")
        continue;
      write_targets.push_back(entry);
    end
    foreach (counts[index]) counts[index] = 0;
    held_reads = 0;

    // Counters busy in IDLE under software control
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 64;
    env.tx_illegal_rate = 0.05;
    env.phase_illegal_rate = 0.02;
    env.ctl_phase = int'(PHASE_IDLE);
    env.reset_dut(6);
    software_control(env);
    env.note($sformatf("%0d registers to read and %0d to write", read_targets.size(),
                       write_targets.size()));

    for (int step = 0; step < APB_SEQUENCE_STEPS; step++) begin
      kind = apb_sequence_e'(env.rng.range(0, int'(SEQUENCE_KINDS) - 1));
      counts[kind]++;
      case (kind)
        SEQUENCE_WRITE_READ_SAME: begin
          first = pick_register(env, write_targets);
          sequence_write(env, first, word);
          sequence_read_back(env, first, word);
        end
        SEQUENCE_WRITE_READ_OTHER: begin
          first  = pick_register(env, write_targets);
          second = pick_other(env, read_targets, first);
          sequence_write(env, first, word);
          sequence_read(env, second);
          sequence_read_back(env, first, word);
        end
        SEQUENCE_READ_WRITE: begin
          first  = pick_register(env, read_targets);
          second = pick_other(env, write_targets, first);
          sequence_read(env, first);
          sequence_write(env, second, word);
        end
        SEQUENCE_READ_READ: begin
          first  = pick_register(env, read_targets);
          second = pick_other(env, read_targets, first);
          sequence_read(env, first);
          sequence_read(env, second);
        end

        // PSEL low for exactly one cycle, the address already on the bus or another one
        SEQUENCE_GAP_NEXT_ADDRESS, SEQUENCE_GAP_OTHER_ADDRESS: begin
          first  = pick_register(env, read_targets);
          second = pick_other(env, read_targets, first);
          parked = second;
          if (kind == SEQUENCE_GAP_OTHER_ADDRESS) parked = pick_other(env, read_targets, second);
          sequence_read(env, first);
          env.apb.park(parked.offset);
          env.cycles(1);
          sequence_read(env, second);
        end

        // Several idle cycles that name other registers, one of them written and read back
        SEQUENCE_LONG_GAP: begin
          first = pick_register(env, write_targets);
          for (int gap = env.rng.range(2, 4); gap > 0; gap--) begin
            parked = pick_register(env, read_targets);
            env.apb.park(parked.offset);
            env.cycles(1);
          end
          sequence_write(env, first, word);
          env.apb.park(pick_register(env, read_targets).offset);
          env.cycles(1);
          sequence_read_back(env, first, word);
        end

        // Read of a hole and write of a read-only register, each between two good reads
        SEQUENCE_REFUSED: begin
          first  = pick_register(env, read_targets);
          second = pick_register(env, read_targets);
          sequence_read(env, first);
          env.read_reg(APB_HOLES[env.rng.range(0, 7)] + env.rng.range(0, 3), value, 1'b1);
          sequence_read(env, second);
          do second = pick_register(env, read_targets); while (second.access != ACCESS_RO);
          env.write_reg(second.offset, 32'(env.rng.next()), 1'b1);
          sequence_read(env, first);
        end

        // LOAD, then READ waiting on BUSY, then COEF_RDATA held with its old value on PRDATA
        default: begin
          unit   = env.rng.range(0, 4);
          filter = (unit == 1) ? env.rng.range(0, 2) : 0;
          tap    = env.rng.range(0, coef_taps(unit, filter) - 1);
          word   = 32'(env.rng.next()) & 32'h00FF_FFFF;
          env.write_reg(REG_COEF_ADDR, coef_address(unit, env.rng.range(0, 3), filter, tap));
          env.write_reg(REG_COEF_WDATA, word);
          env.write_reg(REG_COEF_CMD, 2);
          env.write_reg(REG_COEF_CMD, 1);
          env.read_reg(REG_COEF_RDATA, value);
          if (env.apb.last_waits > 0) held_reads++;
          env.check(value == coef_clamp_word(unit, word), $sformatf(
                    "READ after LOAD of unit %0d tap %0d returned 0x%08h, expected 0x%08h",
                    unit,
                    tap,
                    value,
                    coef_clamp_word(
                        unit, word
                    )
                    ));
          sequence_read(env, pick_register(env, read_targets));
        end
      endcase
    end

    // Report the cases driven
    env.note($sformatf(
             "%0d steps: write and read of one register %0d, of two %0d, read and write %0d, two reads %0d",
             APB_SEQUENCE_STEPS,
             counts[SEQUENCE_WRITE_READ_SAME],
             counts[SEQUENCE_WRITE_READ_OTHER],
             counts[SEQUENCE_READ_WRITE],
             counts[SEQUENCE_READ_READ]
             ));
    env.note($sformatf(
             "one idle cycle naming the next address %0d, another address %0d, longer gaps %0d, refused transfers %0d, held COEF_RDATA reads %0d",
             counts[SEQUENCE_GAP_NEXT_ADDRESS],
             counts[SEQUENCE_GAP_OTHER_ADDRESS],
             counts[SEQUENCE_LONG_GAP],
             counts[SEQUENCE_REFUSED],
             held_reads
             ));
    foreach (counts[index])
      env.check(counts[index] > 0, $sformatf("sequence %0d never ran", index));
    env.check(held_reads == counts[SEQUENCE_COEF_HELD],
              "a COEF_RDATA read after READ did not wait");
    env.tx_illegal_rate = 0.0;
    env.phase_illegal_rate = 0.0;
  endtask

  // Give the registers values other than their reset values
  task automatic reset_preload(bgt_tb_env env);
    int value;
    env.write_reg(REG_CTRL, 32'h0000_0012);
    env.write_reg(REG_DESKEW, 32'(env.rng.range(1, 'h8888)));
    env.read_coef(2, env.rng.range(0, 3), 0, FFE_CURSOR, value);
    env.cycles(env.rng.range(5, 30));
  endtask

  // Assert rst_n inside the current cycle, before the ports are sampled
  task automatic reset_inside(bgt_tb_env env);
    repeat (env.rng.range(0, 4)) #1ns;
    env.vif.rst_n = 1'b0;
  endtask

  // Hold reset, then release it so that the next drive slot is in the last cycle in reset
  task automatic reset_release(bgt_tb_env env, int low_cycles);
    env.cycles(low_cycles);
    repeat (env.rng.range(0, 4)) #1ns;
    env.vif.rst_n = 1'b1;
    env.cycles(1);
  endtask

  // Transfer with its setup phase in the last cycle in reset, complete in cycle 0
  task automatic reset_setup_transfer(bgt_tb_env env, string label, bit write, int address,
                                      int unsigned wdata, output int unsigned rdata);
    bit error;
    env.apb.transfer(write, address, wdata, 4'hF, rdata, error);
    env.note($sformatf(
             "%s of 0x%03h set up in the last cycle in reset completed in cycle %0d after %0d waits",
             label,
             address,
             env.dut_cycle,
             env.apb.last_waits
             ));
    env.check(!error, $sformatf("%s of 0x%03h got PSLVERR", label, address));
    env.check(env.dut_cycle == 0 && env.apb.last_waits == 0, $sformatf(
              "%s of 0x%03h did not complete in cycle 0 without a wait state", label, address));
  endtask

  // Transfer whose access phase meets rst_n, held by the requester through the reset
  task automatic reset_held_transfer(bgt_tb_env env, string label, bit write, int address,
                                     int unsigned wdata, output int unsigned rdata);
    bit error;
    int low_cycles = env.rng.range(1, 5);
    fork
      env.apb.transfer(write, address, wdata, 4'hF, rdata, error);
      begin
        env.cycles(1);
        reset_inside(env);
        reset_release(env, low_cycles);
      end
    join
    env.note($sformatf(
             "%s of 0x%03h held through %0d cycles of reset completed in cycle %0d",
             label,
             address,
             low_cycles,
             env.dut_cycle
             ));
    env.check(!error, $sformatf("%s of 0x%03h held through reset got PSLVERR", label, address));
    env.check(env.dut_cycle >= 0, $sformatf("%s of 0x%03h completed in reset", label, address));
  endtask

  // Transfers set up in the last cycle in reset or kept up through it, each after traffic
  task automatic test_apb_reset(bgt_tb_env env);
    apb_reset_e kind;
    int counts[RESET_KINDS];
    int unsigned value;
    int unsigned word;
    int address;
    int coef;
    foreach (counts[index]) counts[index] = 0;
    env.adc_mode = ADC_RANDOM;
    env.adc_random_span = 64;
    env.tx_illegal_rate = 0.1;
    env.ctl_phase = int'(PHASE_IDLE);

    // First reset, released with a read of ID set up in its last cycle
    reset_release(env, 6);
    reset_setup_transfer(env, "first read", 1'b0, REG_ID, 0, value);
    env.check(value == BLOCK_ID, $sformatf("ID reads 0x%08h in cycle 0", value));

    for (int round = 0; round < APB_RESET_ROUNDS; round++) begin
      kind = apb_reset_e'(round % int'(RESET_KINDS));
      counts[kind]++;
      software_control(env);
      reset_preload(env);
      address = REG_CTRL;
      if ((round / int'(RESET_KINDS)) % 2 == 1)
        address = REG_CNT_ILLEGAL_TX + 4 * env.rng.range(0, 3);
      word = 32'(env.rng.range(1, 3));
      case (kind)
        RESET_SETUP_READ: begin
          reset_inside(env);
          reset_release(env, env.rng.range(1, 5));
          reset_setup_transfer(env, "read", 1'b0, address, 0, value);
          if (address == REG_CTRL)
            env.check(value == 0, $sformatf("CTRL reads 0x%08h in cycle 0", value));
        end
        RESET_SETUP_WRITE: begin
          reset_inside(env);
          reset_release(env, env.rng.range(1, 5));
          reset_setup_transfer(env, "write", 1'b1, REG_CTRL, word, value);
          env.expect_reg(REG_CTRL, word);
        end
        RESET_HELD_READ: begin
          reset_held_transfer(env, "read", 1'b0, address, 0, value);
          if (address == REG_CTRL)
            env.check(value == 0, $sformatf("CTRL read held through reset returned 0x%08h", value));
        end
        RESET_HELD_WRITE: begin
          reset_held_transfer(env, "write", 1'b1, REG_CTRL, word, value);
          env.expect_reg(REG_CTRL, word);
        end

        // COEF_RDATA read held by BUSY when rst_n asserts
        default: begin
          env.write_reg(REG_COEF_ADDR, coef_address(4, env.rng.range(0, 3), 0, 0));
          env.write_reg(REG_COEF_CMD, 1);
          reset_held_transfer(env, "held COEF_RDATA read", 1'b0, REG_COEF_RDATA, 0, value);
          env.check(value == 0, $sformatf("COEF_RDATA reads 0x%08h after reset", value));
        end
      endcase

      // Reset values behind the transfer
      env.expect_reg(REG_DESKEW, 0);
      env.read_coef(4, env.rng.range(0, 3), 0, 0, coef);
      env.check(coef == GAIN_RESET_STORED, $sformatf("gain trim reads %0d after reset", coef));
    end

    env.note($sformatf(
             "%0d resets: setup in the last reset cycle %0d reads and %0d writes, held through reset %0d reads, %0d writes and %0d COEF_RDATA reads",
             APB_RESET_ROUNDS + 1,
             counts[RESET_SETUP_READ] + 1,
             counts[RESET_SETUP_WRITE],
             counts[RESET_HELD_READ],
             counts[RESET_HELD_WRITE],
             counts[RESET_HELD_COEF_READ]
             ));
    env.tx_illegal_rate = 0.0;
  endtask
