// Bourget-DSP testbench top

module bgt_tb_top;
  import bgt_pkg::*;
  import bgt_tb_pkg::*;

  localparam realtime CLOCK_HALF_PERIOD = 8ns;

  logic clk = 1'b0;

  always #(CLOCK_HALF_PERIOD) clk = ~clk;

  bgt_tb_if tb_if (.clk(clk));

  bgt_tb_port_record recorder;

  bgt_top u_dut (
      .clk                    (clk),
      .rst_n                  (tb_if.rst_n),
      .adc_dsp_sample         (tb_if.adc_dsp_sample),
      .pcs_dsp_tx_code        (tb_if.pcs_dsp_tx_code),
      .dsp_dac_word           (tb_if.dsp_dac_word),
      .dsp_dec_soft           (tb_if.dsp_dec_soft),
      .dsp_dec_symbol         (tb_if.dsp_dec_symbol),
      .dsp_dec_valid          (tb_if.dsp_dec_valid),
      .dsp_afe_phase          (tb_if.dsp_afe_phase),
      .dsp_afe_gain           (tb_if.dsp_afe_gain),
      .ctl_dsp_role           (tb_if.ctl_dsp_role),
      .ctl_dsp_phase          (tb_if.ctl_dsp_phase),
      .dsp_ctl_loc_rcvr_status(tb_if.dsp_ctl_loc_rcvr_status),
      .psel                   (tb_if.psel),
      .penable                (tb_if.penable),
      .pwrite                 (tb_if.pwrite),
      .paddr                  (tb_if.paddr),
      .pwdata                 (tb_if.pwdata),
      .pstrb                  (tb_if.pstrb),
      .pprot                  (tb_if.pprot),
      .prdata                 (tb_if.prdata),
      .pready                 (tb_if.pready),
      .pslverr                (tb_if.pslverr)
  );

  initial begin
    bgt_tb_env env;
    string test_name;
    string channel_dir;
    longint unsigned seed;
    int verbose;
    longint watchdog;
    real partner_ppm;
    int afe_delay;
    string record_file;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CHANNEL_DIR=%s", channel_dir)) channel_dir = "channels";
    if (!$value$plusargs("VERBOSE=%d", verbose)) verbose = 0;

    env = new(tb_if, test_name, seed);
    env.channel_dir = channel_dir;

    // Record the port traffic for the netlist replay
    if ($value$plusargs("PORT_RECORD=%s", record_file)) begin
      recorder = new(tb_if, record_file, 2 * CLOCK_HALF_PERIOD);
      env.scoreboard = recorder;
    end

    env.long_run = $test$plusargs("LONG");
    if ($value$plusargs("WATCHDOG=%d", watchdog)) env.watchdog_cycles = watchdog;
    if ($value$plusargs("PARTNER_PPM=%f", partner_ppm))
      env.partner.frequency_offset_ppm = partner_ppm;
    if ($value$plusargs("AFE_DELAY=%d", afe_delay)) env.adc.set_command_delay(afe_delay);
    env.scoreboard.set_verbose(verbose);
    $display("bgt_tb: test %s, seed %0d, %s run", test_name, seed, env.long_run ? "long" : "short");

    fork
      env.run();
    join_none
    bgt_tests_pkg::run_test(env, test_name);
    env.finish();
  end

  final if (recorder != null) recorder.close();

endmodule
