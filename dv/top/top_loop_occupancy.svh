// ============================================================================
// top_loop_occupancy.svh : occupancy with every channel tracking
// ============================================================================

localparam int BUSY_ENTRY = 9;
localparam real BUSY_SAMPLES = 40920.0;
localparam int BUSY_DELAY_BLOCKS = 3;

// The 128 channels of top_occupancy, in tracking mode. The specification
// bounds the loop engine by its rate of one record every 32 cycles and
// gives no bound on how long a dispatch waits for a loop update, so the
// test checks what such a wait would show at the ports: overruns, channels
// falling behind the ring, and dumps written late. A dump can wait for its
// last block to complete, for one round of every channel's block and for
// 128 records in the loop (4,096 cycles, under a third of a block of
// L5/E5a samples), so three blocks is the limit on its delay.
task automatic test_loop_occupancy();
  channel_words_t words;
  loop_gains_t gains;
  longint unsigned latest_start = 0;
  longint unsigned measured_from;
  longint unsigned busy;
  longint unsigned total;
  longint unsigned expected_total;
  logic [31:0] overruns;
  logic [31:0] interrupts;
  real occupancy;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  loop_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  gains = loop_plain_design(0.05, 0.0, 0.02);
  fw_bw_entry(BUSY_ENTRY, loop_entry(gains, BUSY_SAMPLES));

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    longint unsigned start = future_start(L5_BAND, START_LEAD_BLOCKS, channel % 8);

    l5_channel_words(L5_CODE_CHIPS, L5_CODE_RATE, words);
    words[CH_CTRL][8:7] = 2'(LOOP_TRACKING);
    words[CH_CTRL][23:16] = 8'(BUSY_ENTRY);
    loop_start(channel, words, start, 32'(1000 * channel), BAND_MIN_CHIPS[L5_BAND]);
    if (start > latest_start) latest_start = start;
  end
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    wait_status(channel, 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) fail($sformatf("START of channel %0d: status %0d", channel, status));
  end

  // ==========================================================================
  // Measurement, counted from a block after the newest start
  // ==========================================================================

  while (feed_newest[L5_BAND] < latest_start + BLOCK_SAMPLES) wait_core(64);
  u_axil.write(REG_ENG_CLEAR, 32'h1);
  loop_delay_worst = 0;
  loop_delay_dumps = 0;
  measured_from = u_monitor.count;
  while (u_monitor.count < measured_from + OCCUPANCY_ADC_SAMPLES) wait_core(64);

  u_axil.read(REG_OVERRUN_COUNT, overruns);
  u_axil.read(REG_INT_STATUS, interrupts);
  expected_total = OCCUPANCY_ADC_SAMPLES * ADC_PERIOD_PS / CORE_PERIOD_PS;
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    fw_read_engine(engine, busy, total);
    if (total == 0) begin
      fail($sformatf("engine %0d counted no cycles", engine));
      continue;
    end
    occupancy = 100.0 * real'(busy) / real'(total);
    $display("tb_top: %0d channels tracking on L5/E5a, engine %0d occupancy %0.1f%% (%0d busy of %0d cycles), make test, top_loop_occupancy",
             NUM_CHANNELS, engine, occupancy, busy, total);
    if (occupancy > real'(OCCUPANCY_LIMIT_PERCENT)) begin
      fail($sformatf("engine %0d occupancy %0.1f%% above %0d%%", engine, occupancy,
                     OCCUPANCY_LIMIT_PERCENT));
    end
    if (total + 100 < expected_total || total > expected_total + expected_total / 20)
      fail($sformatf("engine %0d total %0d cycles, %0d expected", engine, total, expected_total));
  end
  $display("tb_top: OVERRUN_COUNT %0d, INT_STATUS.OVERRUN %0b, worst dump delay %0d samples over %0d dumps (limit %0d), make test, top_loop_occupancy",
           overruns, interrupts[INT_OVERRUN], loop_delay_worst, loop_delay_dumps,
           BUSY_DELAY_BLOCKS * BLOCK_SAMPLES);
  if (overruns != 0 || interrupts[INT_OVERRUN]) fail($sformatf("OVERRUN_COUNT %0d", overruns));
  if (ring_peak_records >= DUMP_RING_RECORDS - 1) fail("the dump ring filled up");
  if (loop_delay_dumps < NUM_CHANNELS) fail($sformatf("only %0d dumps timed", loop_delay_dumps));
  if (loop_delay_worst > BUSY_DELAY_BLOCKS * BLOCK_SAMPLES)
    fail($sformatf("a dump was written %0d samples after its epoch ended", loop_delay_worst));

  // ==========================================================================
  // Every channel kept up, with loop rates on every dump after its second
  // ==========================================================================

  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    longint allowed = longint'(L5_EPOCH_SAMPLES) * ((dumps_received[channel] == 0) ? 2 : 1) +
        8 * BLOCK_SAMPLES;
    record_t dumps[$];

    if (stop_reason[channel] != 0)
      fail($sformatf("channel %0d stopped with reason %0d", channel, stop_reason[channel]));
    if (channel_lag(channel) > allowed) begin
      fail($sformatf("channel %0d: %0d dumps, %0d samples behind the ring", channel,
                     dumps_received[channel], channel_lag(channel)));
    end
    check_dump_sequence(channel, 1'b0);
    loop_dumps(channel, dumps);
    for (int d = 2; d < dumps.size(); d++) begin
      if (!dump_flags(dumps[d]).loop)
        fail($sformatf("channel %0d: %s without loop rates", channel, record_text(dumps[d])));
    end
  end
  channel_test_end();
  loop_report();
endtask
