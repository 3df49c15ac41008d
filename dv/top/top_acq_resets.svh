// ============================================================================
// top_acq_resets.svh : restarts and resets in mid-job, first access after
// ============================================================================

localparam int ACQ_RESET_HOLD_MAX = 6;

// Sample path, models and acquisition rings without the dump-ring drain,
// whose pointer a core reset would strand
task automatic acq_open_all();
  feed_running = 1'b0;
  configure_sample_path();
  kgm_chan_reset();
  kgm_chan_channels(NUM_CHANNELS);
  channel_open_timebase();
  acq_rings_setup();
  acq_drain_hold = 1'b0;
endtask

task automatic acq_hold_drain();
  acq_drain_hold = 1'b1;
  while (acq_drain_busy) @(posedge core_clk);
endtask

// Restarts counted in SAMPLE_STATUS, read before a reset
task automatic acq_restarts(output int unsigned restarts);
  logic [31:0] data;

  u_axil.read(REG_SAMPLE_STATUS, data);
  restarts = data[31:16];
endtask

// The models follow the new timebase once the restart after `restarts`
// has opened it. SAMPLE_CTRL is left alone, so no further restart happens.
task automatic acq_reopen_timebase(input int unsigned restarts, input string label);
  logic [31:0] data;
  logic [31:0] count_low;
  logic [31:0] count_high;
  longint unsigned limit = u_watchdog.cycles + 20000;

  feed_running = 1'b0;
  do begin
    wait_core(16);
    u_axil.read(REG_SAMPLE_STATUS, data);
  end while ((data[31:16] == 16'(restarts) || !data[SAMPLE_STATUS_OPEN]) &&
             u_watchdog.cycles < limit);
  if (data[31:16] == 16'(restarts) || !data[SAMPLE_STATUS_OPEN]) begin
    fail($sformatf("%s: no new timebase, SAMPLE_STATUS 0x%08h", label, data));
    return;
  end
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_TIMEBASE, 32'(1) << INT_TIMEBASE);
  u_axil.read(REG_RESTART_COUNT_LO, count_low);
  u_axil.read(REG_RESTART_COUNT_HI, count_high);
  timebase_count = {count_high, count_low};
  if (timebase_count > u_monitor.count) begin
    fail($sformatf(
         "%s: restart count %0d beyond ADC count %0d", label, timebase_count, u_monitor.count));
  end
  kgm_fe_restart(timebase_count, sample_settings.nco[0], sample_settings.nco[1],
                 sample_settings.nco[2]);
  kgm_mit_restart();
  kgm_chan_reset();
  for (int band = 0; band < BANDS; band++) feed_have[band] = 1'b0;
  feed_count   = timebase_count;
  feed_running = 1'b1;
  @(negedge adc_clk);
  sig_offset = longint'(kgm_sig_time()) - 1 - longint'(u_monitor.count);
  $display("tb_top: %s: timebase open again at restart count %0d", label, timebase_count);
endtask

task automatic test_acq_resets();
  acq_sat_t sat;
  acq_outcome_t outcome;
  record_t records[$];
  logic [31:0] data;
  logic [31:0] words[$];
  int max_log2 = $clog2(FFT_MAX_POINTS);
  int unsigned hold;
  int unsigned restarts;

  kgm_sig_init(random_bits());
  acq_add_sat(L1_IF_HZ, -700.0, 0.0, GPS_L1_HZ, 1.023e6, acq_ca_code(), 46.0, 0, sat);
  choose_sample_settings();
  u_adc.enable = 1'b1;
  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);
  kgm_acq_reset(FFT_MAX_POINTS);
  acq_feed = 1'b1;
  acq_open_all();

  acq_load_random_snapshot(4 * FFT_MAX_POINTS, "random snapshot");
  acq_build(sat.code, max_log2, 0, "spectrum build");
  for (int d = 0; d < 16; d++) words.push_back($urandom);
  acq_doppler_list(words);

  // ==========================================================================
  // Timebase restart in a capture and in a search
  // ==========================================================================

  acq_settings(max_log2, 4, 16, 32'h0, 32'h0001_0000, 16384, 0, 8);
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  acq_restarts(restarts);
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_CAPTURE, 2, 1'b0, 1'b0) | 32'h1);
  wait_core(40000 + $urandom_range(20000));
  reset_adc(2 + $urandom_range(20));
  acq_wait_final(kgm_acq_job_number(), 100000, records, outcome.ok);
  if (outcome.ok) begin
    acq_settle("capture cut by an ADC reset", records, 1'b0, outcome);
    $display("tb_top: capture cut by an ADC reset: %s", acq_record_text(outcome.final_record));
    if (outcome.status != KGA_STATUS_TIMEBASE) fail("the capture did not end with TIMEBASE");
  end
  acq_reopen_timebase(restarts, "ADC reset in a capture");
  acq_snapshot_out(16384, "snapshot after the cut capture");

  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  acq_restarts(restarts);
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | 32'h1);
  wait_core(3 * FFT_MAX_POINTS + $urandom_range(FFT_MAX_POINTS));
  reset_adc(1);
  acq_wait_final(kgm_acq_job_number(), 200000, records, outcome.ok);
  if (outcome.ok) begin
    acq_settle("search cut by an ADC reset", records, 1'b0, outcome);
    $display("tb_top: search cut by an ADC reset after %0d bin records: %s", outcome.bin_count,
             acq_record_text(outcome.final_record));
    if (outcome.status != KGA_STATUS_TIMEBASE) fail("the search did not end with TIMEBASE");
  end
  acq_reopen_timebase(restarts, "ADC reset in a search");

  // A capture started in the first core cycle after an ADC reset ends. It
  // waits for the new timebase, and whether the restart ends it is taken
  // from its record.
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  acq_write(REG_ACQ_LENGTH, 4096);
  acq_restarts(restarts);
  @(posedge adc_clk);
  adc_rst_n <= 1'b0;
  repeat (3) @(posedge adc_clk);
  adc_rst_n <= 1'b1;
  u_axil.valid_delay_max = 0;
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_CAPTURE, 2, 1'b0, 1'b0) | 32'h1);
  u_axil.valid_delay_max = 2;
  acq_reopen_timebase(restarts, "ADC reset before a capture");
  acq_wait_final(kgm_acq_job_number(), 400000, records, outcome.ok);
  if (outcome.ok) begin
    acq_settle("capture started as an ADC reset ended", records, 1'b0, outcome);
    $display("tb_top: capture started as an ADC reset ended: %s", acq_record_text(
             outcome.final_record));
    if (!(outcome.status inside {KGA_STATUS_DONE, KGA_STATUS_TIMEBASE}))
      fail("the capture after the ADC reset ended neither DONE nor TIMEBASE");
  end

  // ==========================================================================
  // Core reset in a capture and in a search
  // ==========================================================================

  for (int round = 0; round < 2; round++) begin
    string what = (round == 0) ? "capture" : "search";

    if (round == 0) begin
      acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_CAPTURE, 0, 1'b0, 1'b0) | 32'h1);
      wait_core(30000 + $urandom_range(30000));
    end else begin
      acq_load_random_snapshot(4 * FFT_MAX_POINTS, "random snapshot");
      acq_build(sat.code, max_log2, 1, "spectrum build");
      acq_settings(max_log2, 2, 16, 32'h0, 32'h0001_0000, 16384, 1, 8);
      acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | 32'h1);
      wait_core(2 * FFT_MAX_POINTS + $urandom_range(FFT_MAX_POINTS));
    end
    acq_hold_drain();
    hold = 1 + $urandom_range(ACQ_RESET_HOLD_MAX);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (hold) @(posedge core_clk);
    u_axil.valid_delay_max = 0;
    core_rst_n <= 1'b1;
    kgm_acq_reset(FFT_MAX_POINTS);
    if (round == 0) begin
      // First access: the status of an engine that dropped its job
      u_axil.read_expect(REG_ACQ_STATUS, 32'h0);
    end else begin
      // First access: a search, which ACQ_SIZE at its reset value refuses
      acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | 32'h1);
    end
    u_axil.valid_delay_max = 2;
    $display("tb_top: core reset of %0d cycles in a %s", hold, what);

    u_axil.read_expect(REG_ACQ_FIRST_LO, 32'h0);
    u_axil.read_expect(REG_ACQ_FIRST_HI, 32'h0);
    u_axil.read_expect(REG_ACQ_SIZE, 32'h0);
    u_axil.read_expect(REG_ACQ_LENGTH, 32'h0);
    acq_open_all();
    if (round == 1) begin
      acq_wait_final(1, 100000, records, outcome.ok);
      if (outcome.ok) begin
        acq_settle("search started in the first cycle after a core reset", records, 1'b0, outcome);
        if (outcome.status != KGA_STATUS_BAD_SETTING)
          fail("the first search after a core reset, with ACQ_SIZE at 0, was not refused");
      end
    end
  end

  // Every slot is empty after the core reset, and the engine runs on.
  acq_load_random_snapshot(4096, "random snapshot after the core resets");
  acq_settings(11, 2, 2, 32'h0, 32'h0, 4096, 0, 4);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_SLOT_REFUSED,
             "search of slot 0 after the core resets");
  acq_build(sat.code, 11, 0, "spectrum build after the core resets");
  acq_write(REG_ACQ_SIZE, {10'd0, 6'd2, 4'd0, 4'd2, 4'd0, 4'd11});
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_DONE,
             "search after the core resets");
  acq_test_end();
endtask
