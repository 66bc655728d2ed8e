// Netlist reset from unknown state

`timescale 1ns / 1ps

module bgt_gate_reset;

  // Port widths, clock, ports and the netlist
  `include "bgt_gate_dut.vh"

  localparam RESET_CYCLES = 5;
  localparam AFE_PHASE_RESET = 0;
  localparam AFE_GAIN_RESET = 32;
  localparam PHASE_DATA = 3;
  localparam PRINT_LIMIT = 40;

  // Cycles checked after the release, past the rise of the RX valid in cycle 10
  localparam CHECK_CYCLES = 32;

  integer edges;
  integer cycle;
  integer failures;

  task fail;
    input [8*24-1:0] name;
    input [SYMBOLS*SOFT_W-1:0] seen;
    input [8*16-1:0] rule;
    begin
      failures = failures + 1;
      if (failures <= PRINT_LIMIT)
        $display("reset: FAIL %0s cycle %0d: %0s is %h", rule, cycle, name, seen);
    end
  endtask

  // Flag an output with an X or Z bit
  task known;
    input [8*24-1:0] name;
    input [SYMBOLS*SOFT_W-1:0] seen;
    begin
      if (^seen === 1'bx) fail(name, seen, "unknown");
    end
  endtask

  task value;
    input [8*24-1:0] name;
    input [SYMBOLS*SOFT_W-1:0] seen;
    input [SYMBOLS*SOFT_W-1:0] expected;
    begin
      if (seen !== expected) fail(name, seen, "wrong value");
    end
  endtask

  task check_known;
    begin
      known("dsp_afe_phase", dsp_afe_phase);
      known("dsp_afe_gain", dsp_afe_gain);
      known("dsp_ctl_loc_rcvr_status", dsp_ctl_loc_rcvr_status);
      known("prdata", prdata);
      known("pready", pready);
      known("pslverr", pslverr);
      known("dsp_dec_soft", dsp_dec_soft);
      known("dsp_dec_symbol", dsp_dec_symbol);
      known("dsp_dec_valid", dsp_dec_valid);
      known("dsp_dac_word", dsp_dac_word);
    end
  endtask

  // Values held in reset
  task check_in_reset;
    begin
      value("pready", pready, 0);
      value("dsp_dec_valid", dsp_dec_valid, 0);
      value("dsp_dec_soft", dsp_dec_soft, 0);
      value("dsp_dec_symbol", dsp_dec_symbol, 0);
      value("dsp_dac_word", dsp_dac_word, 0);
      value("dsp_ctl_loc_rcvr_status", dsp_ctl_loc_rcvr_status, 0);
      if (edges >= 2) begin
        value("dsp_afe_phase", dsp_afe_phase, AFE_PHASE_RESET);
        value("dsp_afe_gain", dsp_afe_gain, AFE_GAIN_RESET);
      end
    end
  endtask

  always @(posedge clk) edges = edges + 1;

  initial begin
    edges = 0;
    cycle = -RESET_CYCLES;
    failures = 0;

    // Hold inputs idle and assert the reset
    #1;
    rst_n = 1'b0;
    adc_dsp_sample = 0;
    pcs_dsp_tx_code = 0;
    ctl_dsp_phase = PHASE_DATA;
    ctl_dsp_role = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    $display("reset: rst_n low for %0d cycles from unknown state", RESET_CYCLES);

    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_in_reset;
      cycle = cycle + 1;
    end

    // Release and watch every output
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("reset: released, checking every output for X and Z over %0d cycles", CHECK_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known;
      if (cycle % 8 == 7)
        $display("reset: cycle %0d after the release, %0d failures", cycle, failures);
    end

    $display("reset: %0d failures", failures);
    if (failures == 0) $display("reset: PASSED");
    else $display("reset: FAILED");
    $finish;
  end

endmodule
