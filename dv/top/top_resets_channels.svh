// ============================================================================
// top_resets_channels.svh : each reset alone with channels running
// ============================================================================

localparam int RESET_CHANNELS = 4;
localparam int RESET_RUN_DUMPS = 3;
localparam int RESET_BANDS[RESET_CHANNELS] = '{2, 2, 0, 1};
localparam int RESET_LENGTHS[RESET_CHANNELS] = '{600, 1023, 600, 300};

// Starts the channels at epoch `first_epoch` and waits for a few dumps
task automatic reset_channels_run(input int first_epoch, output bit ok);
  int channel_list[$];
  channel_words_t words;

  for (int channel = 0; channel < RESET_CHANNELS; channel++) begin
    int band = RESET_BANDS[channel];
    logic [31:0] rate = fast_code_rate(band);

    random_channel_words(band, RESET_LENGTHS[channel], 1, rate, CODE_WORDS_RANDOM, words);
    fw_configure(channel, words);
    fw_start(channel, band, future_start(band, 3, $urandom_range(7)), 32'(first_epoch), 8'd1,
             BAND_MIN_CHIPS[band], rate);
  end
  ok = 1'b1;
  for (int channel = 0; channel < RESET_CHANNELS && ok; channel++) begin
    int band = RESET_BANDS[channel];

    wait_dumps(channel, RESET_RUN_DUMPS, band_cycles(
               band, (RESET_RUN_DUMPS + 6) * epoch_samples(RESET_LENGTHS[channel],
                                                           plans[channel].max_rate)), ok);
  end
endtask

// Accesses issued in the first core cycle after a release
task automatic first_cycle_access(input string what);
  logic [31:0] pattern = $urandom;

  u_axil.valid_delay_max = 0;
  fork
    u_axil.write(REG_SCRATCH, pattern);
    u_axil.read_expect(REG_ID, ID_VALUE);
  join
  u_axil.valid_delay_max = 2;
  u_axil.read_expect(REG_SCRATCH, pattern);
  $display("tb_top: %s: first-cycle write and read completed", what);
endtask

task automatic test_resets_channels();
  int channel_list[$];
  longint unsigned c0;
  int unsigned hold;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  for (int channel = 0; channel < RESET_CHANNELS; channel++) channel_list.push_back(channel);
  reset_channels_run(0, ok);
  if (!ok) return;

  // ==========================================================================
  // ADC reset alone
  // ==========================================================================

  // The feed stops by itself, because the receiver count starts again at 0.
  hold = 2 + $urandom_range(20);
  @(posedge adc_clk);
  adc_rst_n <= 1'b0;
  repeat (hold) @(posedge adc_clk);
  feed_running = 1'b0;
  @(posedge adc_clk);
  adc_rst_n <= 1'b1;
  first_cycle_access("ADC reset");

  // Every channel stops with TIMEBASE at the restart
  foreach (channel_list[k]) begin
    wait_stop(channel_list[k], 40000, ok);
    if (!ok) return;
    if (stop_reason[channel_list[k]] != STOP_TIMEBASE) begin
      fail($sformatf("channel %0d: stop reason %0d after an ADC reset", channel_list[k],
                     stop_reason[channel_list[k]]));
    end
  end
  wait_adc(OPEN_BOUND_PERIODS);
  fw_open_timebase(c0, 1'b0);
  if (c0 > 2 * OPEN_BOUND_PERIODS) fail($sformatf("restart count %0d after an ADC reset", c0));
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) check_dump_sequence(channel_list[k], 1'b1);
  kgm_chan_timebase();
  timebase_count = c0;
  feed_from(c0);
  $display("tb_top: ADC reset of %0d periods with %0d channels running", hold, RESET_CHANNELS);

  // The channels start again in the new timebase
  reset_channels_run(5, ok);
  if (!ok) return;

  // ==========================================================================
  // Core reset alone
  // ==========================================================================

  // Firmware stops reading the ring first. The reset comes while a dump-ring
  // burst is under way, and is held until the memory has returned every
  // response it owes.
  drain_paused = 1'b1;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  wait (m_axi_awvalid && m_axi_awready);
  @(posedge core_clk);
  dump_ring_watch = 1'b0;
  feed_running = 1'b0;
  core_rst_n <= 1'b0;
  hold = 2 + $urandom_range(20);
  repeat (hold) @(posedge core_clk);
  while (u_memory.writes_outstanding != 0 || u_memory.reads_outstanding != 0) begin
    @(posedge core_clk);
  end
  $display("tb_top: core reset of at least %0d cycles with %0d channels running, %0d bursts abandoned",
           hold, RESET_CHANNELS, u_memory.abandoned_bursts);
  core_rst_n <= 1'b1;
  first_cycle_access("core reset");

  // Nothing survives: no channel, command, pointer or setting
  u_axil.read_expect(REG_ACTIVE_CHANNELS, 32'h0, 32'hFF);
  u_axil.read_expect(REG_CMD_LEVEL, 32'h0);
  u_axil.read_expect(REG_SAMPLE_CTRL, 32'h0);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_CTRL), 32'h0, 32'h1);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), 32'h0);
  wait_core(2000);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), 32'h0);

  // Firmware sets the block up again, and the channels start afresh
  scoreboard_reset();
  configure_sample_path();
  fw_ring_setup();
  dump_ring_watch = 1'b1;
  fw_load_random_code(CODE_WORDS_RANDOM);
  channel_open_timebase();
  drain_paused = 1'b0;
  reset_channels_run(0, ok);
  if (!ok) return;
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) check_dump_sequence(channel_list[k], 1'b1);
  channel_test_end();
endtask
