// ============================================================================
// top_time_resets.svh : each reset alone with TICs, events and PPS running
// ============================================================================

localparam int TIME_RESET_PPS_PERIOD = 1500;
localparam int TIME_EVENT_QUIET_CYCLES = 600;

bit time_event_run = 1'b0;
bit time_event_busy = 1'b0;

task automatic time_event_traffic();
  forever begin
    wait (time_event_run);
    time_event_busy = 1'b1;
    time_event($urandom_range(ADC_PERIOD_PS - 1), 2 + $urandom_range(3), 20 + $urandom_range(60));
    time_event_busy = 1'b0;
  end
endtask

// Stops the events and lets every record of them land
task automatic time_event_pause();
  time_event_run = 1'b0;
  wait (!time_event_busy);
  wait_core(TIME_EVENT_QUIET_CYCLES);
  time_drain_once();
endtask

task automatic time_pps_start(input int unsigned ahead);
  time_pps_write(PPS_REG_PERIOD, TIME_RESET_PPS_PERIOD + $urandom_range(200));
  time_pps_write(PPS_REG_FRACTION, $urandom);
  time_pps_write(PPS_REG_WIDTH, 50);
  time_pps_write(PPS_REG_CTRL, 32'h1);
  time_pps_arm(time_count + ahead);
endtask

task automatic time_channels_running(output int channels[$], output bit ok);
  channels.delete();
  time_start_channels(0, 1, 2, channels);
  time_wait_started(channels, ok);
  if (!ok) return;
  foreach (channels[k]) begin
    wait_dumps(channels[k], 1, band_cycles(plans[channels[k]].band, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
endtask

task automatic test_time_resets();
  int channels[$];
  int outcome;
  int edges;
  int done;
  int unsigned hold;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);
  fork
    time_event_traffic();
  join_none
  time_event_enable(1'b1);
  time_event_run = 1'b1;
  time_pps_start(300);
  time_channels_running(channels, ok);
  if (!ok) return;
  time_tic_now(outcome);
  time_wait_done(1, TIME_DONE_CYCLES, ok);
  if (!ok) return;

  // ==========================================================================
  // Core reset alone, with a TIC pending and a PPS edge inside the reset
  // ==========================================================================

  time_pps_after_edge();
  time_event_pause();
  time_tic_now(outcome);
  if (outcome != KGT_TIC_SET) fail("TIC before the core reset refused");
  drain_paused = 1'b1;
  time_drain_on = 1'b0;
  time_tic_watch = 1'b0;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  @(posedge core_clk);
  dump_ring_watch = 1'b0;
  feed_running = 1'b0;
  core_rst_n <= 1'b0;
  kgt_core_reset();
  kgt_event_core_reset(time_count);
  kgt_pps_core_reset(time_count);

  // Edges in the reset are not tagged, and the PPS runs on
  wait_adc(8);
  time_event_run = 1'b1;
  edges = kgt_pps_edges();
  while (kgt_pps_edges() == edges) wait_adc(1);
  wait_adc(100);
  time_event_run = 1'b0;
  wait (!time_event_busy);
  while (u_memory.writes_outstanding != 0 || u_memory.reads_outstanding != 0) begin
    @(posedge core_clk);
  end

  // First-cycle accesses: TIC state cleared, events enabled again
  u_axil.valid_delay_max = 0;
  @(posedge core_clk);
  core_rst_n <= 1'b1;
  kgt_pps_core_release(time_count);
  fork
    u_axil.read_expect(REG_TIC_STATUS, 32'h0);
    u_axil.write(REG_EVENT_CTRL, 32'h1);
  join
  kgt_event_enable(1, u_monitor.count);
  u_axil.valid_delay_max = 2;
  $display("tb_top: core reset with a TIC pending and PPS edge %0d inside it", kgt_pps_edges());

  // Set up again: the TICs count from 1, the events and PPS edges go on
  scoreboard_reset();
  configure_sample_path();
  fw_ring_setup();
  dump_ring_watch = 1'b1;
  fw_load_random_code(TIME_CODE_WORDS);
  time_ring_setup();
  time_drain_on = 1'b1;
  drain_paused = 1'b0;
  time_timebase_open();
  wait_adc(SETTLE_PERIODS);
  time_dropped_check("after the core reset");
  time_event_run = 1'b1;
  time_pps_start(400);
  time_channels_running(channels, ok);
  if (!ok) return;
  done = kgt_records(KIND_TIC_DONE);
  time_tic_now(outcome);
  time_wait_done(done + 1, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  time_tic_status_check("first TIC after the core reset");
  foreach (channels[k]) begin
    if (kgt_tic_channel(1, channels[k]) != 4'b0101)
      fail($sformatf("channel %0d did not latch the first TIC after the core reset", channels[k]));
  end

  // ==========================================================================
  // ADC reset alone, with a TIC pending and event_in high at the release
  // ==========================================================================

  time_pps_wait_edges(1);
  wait_adc(200);
  time_event_pause();
  time_tic_now(outcome);
  if (outcome != KGT_TIC_SET) fail("TIC before the ADC reset refused");
  time_restart_begin();
  hold = 4 + $urandom_range(20);
  @(posedge adc_clk);
  adc_rst_n <= 1'b0;
  wait_adc(2);
  event_in = 1'b1;
  wait_adc(hold);
  adc_rst_n <= 1'b1;
  u_axil.valid_delay_max = 0;
  fork
    u_axil.read_expect(REG_ID, ID_VALUE);
    u_axil.write(REG_PPS_CTRL, 32'h1);
  join
  kgt_pps_write(PPS_REG_CTRL, 32'h1, time_count);
  u_axil.valid_delay_max = 2;
  wait_adc(3);
  event_in = 1'b0;
  $display("tb_top: ADC reset of %0d periods with a TIC pending", hold);
  time_restart_finish(channels, 1'b0, ok);
  if (!ok) return;

  // Events and PPS edges count from 1 again
  wait_adc(40);
  time_event_run = 1'b1;
  time_pps_arm(time_count + 400);
  time_pps_wait_edges(3);
  time_tic_now(outcome);
  time_wait_done(kgt_records(KIND_TIC_DONE) + 1, TIME_DONE_CYCLES, ok);
  time_tic_status_check("after the ADC reset");

  time_event_pause();
  time_pps_after_edge();
  time_pps_write(PPS_REG_CTRL, 32'h0);
  wait_core(4 * TIME_DRAIN_CYCLES);
  time_drain_once();
  time_dropped_check("at the end");
  channel_test_end();
  time_test_end("top_time_resets");
endtask
