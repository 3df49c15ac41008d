// ============================================================================
// top_sample_stats.svh : sample path statistics against the model
// ============================================================================

task automatic test_sample_stats();
  int unsigned windows = 6;

  void'($value$plusargs("windows=%d", windows));
  build_sky();
  choose_sample_settings();
  u_adc.enable = 1'b1;

  // Both domains from reset
  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);

  u_axil.read_expect(REG_ID, ID_VALUE);
  u_axil.read_expect(REG_BUILD, 32'(NUM_CHANNELS % 256), 32'h0000_00FF);
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0, 32'h1);

  configure_sample_path();
  open_timebase();
  compare_windows(windows, 1'b1);
  check_latest_count();

  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_HISTOGRAM, 32'(1) << INT_HISTOGRAM);
  for (int band = 0; band < BANDS; band++) u_axil.read_expect(mit_reg(band, MIT_NOTCH_FREQ), 0);
endtask
