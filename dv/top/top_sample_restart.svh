// ============================================================================
// top_sample_restart.svh : each reset alone under sample and bus traffic
// ============================================================================

task automatic test_sample_restart();
  int unsigned windows = 2;
  int unsigned hold;
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] old_c0;
  logic [31:0] pattern;
  longint unsigned c0;
  int unsigned aborted_before;
  bit traffic_stop;

  void'($value$plusargs("windows=%d", windows));
  build_sky();
  choose_sample_settings();
  u_adc.enable = 1'b1;

  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);

  // Undisturbed start
  configure_sample_path();
  open_timebase();
  compare_windows(windows, 1'b1);

  // ==========================================================================
  // ADC reset alone
  // ==========================================================================

  // Held long enough for the samples in flight to drain before the bases
  // are read, because a window may still close from them.
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  u_axil.read(REG_SAMPLE_STATUS, status);
  u_axil.read(REG_RESTART_COUNT_LO, old_c0);
  hold = 40 + $urandom_range(40);
  $display("tb_top: ADC reset for %0d periods at count %0d", hold, u_monitor.count);
  @(posedge adc_clk);
  adc_rst_n <= 1'b0;
  wait_adc(25);
  read_sequence_bases(1'b0, 1'b1);
  wait_adc(hold - 25);
  adc_rst_n <= 1'b1;

  // The new restart count is near zero, so it differs from the old one.
  for (int attempt = 0; attempt < 200; attempt++) begin
    u_axil.read(REG_SAMPLE_STATUS, data);
    u_axil.read(REG_RESTART_COUNT_LO, pattern);
    if (data[0] && pattern != old_c0) break;
    wait_core(16);
  end
  if (!data[0] || pattern == old_c0) fail("no restart after the ADC reset");
  if (data[31:16] != status[31:16] + 16'd1) begin
    fail($sformatf("restarts went from %0d to %0d over one ADC reset", status[31:16], data[31:16]));
  end
  read_restart_count(0, u_monitor.count, c0);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_TIMEBASE, 32'(1) << INT_TIMEBASE);

  // The first reported histogram window starts at count 2^HIST_LOG2.
  if (u_monitor.count + 64 >= (2 << sample_settings.hist_log2)) begin
    fail($sformatf("histogram base read too late, at count %0d", u_monitor.count));
  end
  read_sequence_bases(1'b1, 1'b0);
  sync_agc_gain();
  u_monitor.start(c0, sample_settings.nco[0], sample_settings.nco[1], sample_settings.nco[2]);
  compare_windows(windows, 1'b1);

  // ==========================================================================
  // Core reset alone
  // ==========================================================================

  // The ADC side keeps its histogram window while the core settings return
  // to reset, and which window sees the rewritten settings is not specified,
  // so histograms and AGC words are not compared after this reset.
  u_monitor.check_agc = 1'b0;
  u_monitor.stop();
  hold = 1 + $urandom_range(4);
  pattern = $urandom;
  aborted_before = u_axil.aborted;
  traffic_stop = 1'b0;
  fork
    begin
      while (!traffic_stop) u_axil.read(REG_SCRATCH, data);
    end
    begin
      wait_core(20 + $urandom_range(60));
      @(posedge core_clk);
      core_rst_n <= 1'b0;
      repeat (hold) @(posedge core_clk);

      // Held until a transfer has been cut, and released with the read
      // channel free for the first-cycle access
      while (u_axil.aborted == aborted_before) @(posedge core_clk);
      traffic_stop = 1'b1;
      while (u_axil.read_busy) @(posedge core_clk);
      core_rst_n <= 1'b1;

      // A read and a write in the first cycle after release
      u_axil.valid_delay_max = 0;
      fork
        u_axil.read_expect(REG_ID, ID_VALUE);
        u_axil.write(REG_SCRATCH, pattern);
      join
      u_axil.valid_delay_max = 2;
    end
  join
  $display("tb_top: core reset of at least %0d cycles, %0d transfers abandoned", hold,
           u_axil.aborted - aborted_before);
  u_axil.read_expect(REG_SCRATCH, pattern);

  // Reset values
  u_axil.read_expect(REG_SAMPLE_CTRL, 32'h0);
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0, 32'h1);
  u_axil.read_expect(REG_SAMPLE_TIMEOUT, 32'd1000);
  u_axil.read_expect(REG_HIST_CTRL, 32'd16);
  u_axil.read_expect(REG_AGC_CTRL, 32'h8080_0100);
  u_axil.read_expect(REG_AGC_THRESHOLD, 32'h4000_2000);
  u_axil.read_expect(REG_FE_NCO_L1, 32'h0);
  u_axil.read_expect(REG_FE_NCO_G1, 32'h0);
  u_axil.read_expect(REG_FE_NCO_L5, 32'h0);
  u_axil.read_expect(REG_INT_MASK, 32'h0);
  for (int band = 0; band < BANDS; band++) begin
    u_axil.read_expect(mit_reg(band, MIT_BLANK), 32'h0010_7FFF);
    u_axil.read_expect(mit_reg(band, MIT_SCALE), 32'h0000_0200);
    u_axil.read_expect(mit_reg(band, MIT_SCALE_LIMITS), 32'h0100_0040);
    u_axil.read_expect(mit_reg(band, MIT_SEQUENCE), 32'h0);
  end

  // Reopened with the same settings
  configure_sample_path();
  open_timebase();
  compare_windows(windows, 1'b0);
  check_latest_count();
endtask
