// ============================================================================
// top_occupancy.svh : engine occupancy with every channel on L5/E5a
// ============================================================================

localparam int L5_BAND = 2;
localparam int L5_CODE_CHIPS = 10230;
localparam logic [31:0] L5_CODE_RATE = 32'h4000_0000;
localparam int L5_EPOCH_SAMPLES = 40920;
localparam longint unsigned OCCUPANCY_ADC_SAMPLES = 409_200;
localparam int OCCUPANCY_LIMIT_PERCENT = 80;
localparam int START_LEAD_BLOCKS = 3;
localparam int DUMP_RING_RECORDS = (1 << DUMP_RING_LOG2) / RECORD_BYTES;

// Random LFSR-code L5/E5a channel with 1 ms epochs
function automatic void l5_channel_words(input int length, input logic [31:0] rate,
                                         output channel_words_t words);
  random_channel_words(L5_BAND, length, 1, rate, CODE_WORDS_RANDOM, words);
  words[CH_CTRL][3:2] = 2'b00;
endfunction

task automatic test_occupancy(input longint unsigned adc_samples);
  channel_words_t words;
  longint unsigned latest_start = 0;
  longint unsigned measured_from;
  longint unsigned busy;
  longint unsigned total;
  longint unsigned expected_total;
  logic [31:0] overruns;
  logic [31:0] interrupts;
  logic [31:0] active;
  real occupancy;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  if (acq_feed) $display("tb_top: acquisition jobs run on the L5/E5a ring during the measurement");
  else $display("tb_top: no acquisition job runs during the measurement");

  // ==========================================================================
  // Every channel on L5/E5a
  // ==========================================================================

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    longint unsigned start = future_start(L5_BAND, START_LEAD_BLOCKS, channel % 8);

    l5_channel_words(L5_CODE_CHIPS, L5_CODE_RATE, words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, start, 32'(1000 * channel), 8'd1, BAND_MIN_CHIPS[L5_BAND],
             L5_CODE_RATE);
    if (start > latest_start) latest_start = start;
  end
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    wait_status(channel, 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("START of channel %0d: status %0d", channel, status));
  end
  u_axil.read(REG_ACTIVE_CHANNELS, active);
  if (active[7:0] != 8'(NUM_CHANNELS))
    fail($sformatf("ACTIVE_CHANNELS reads %0d with %0d started", active[7:0], NUM_CHANNELS));

  // ==========================================================================
  // Measurement
  // ==========================================================================

  // Counting starts once the newest start sample is a block behind the ring.
  while (feed_newest[L5_BAND] < latest_start + BLOCK_SAMPLES) wait_core(64);
  u_axil.write(REG_ENG_CLEAR, 32'h1);
  measured_from = u_monitor.count;
  while (u_monitor.count < measured_from + adc_samples) wait_core(64);

  u_axil.read(REG_OVERRUN_COUNT, overruns);
  u_axil.read(REG_INT_STATUS, interrupts);
  expected_total = adc_samples * ADC_PERIOD_PS / CORE_PERIOD_PS;
  $display("tb_top: %0d channels on L5/E5a, %0d ADC samples measured (make test)", NUM_CHANNELS,
           adc_samples);
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    fw_read_engine(engine, busy, total);
    if (total == 0) begin
      fail($sformatf("engine %0d counted no cycles", engine));
      continue;
    end
    occupancy = 100.0 * real'(busy) / real'(total);
    $display("tb_top: engine %0d occupancy %0.1f%% (%0d busy of %0d cycles), make test", engine,
             occupancy, busy, total);
    if (occupancy > real'(OCCUPANCY_LIMIT_PERCENT)) begin
      fail($sformatf(
           "engine %0d occupancy %0.1f%% above %0d%%", engine, occupancy, OCCUPANCY_LIMIT_PERCENT));
    end
    if (total + 100 < expected_total || total > expected_total + expected_total / 20) begin
      fail($sformatf(
           "engine %0d total %0d cycles, %0d ADC samples last %0d",
           engine,
           total,
           adc_samples,
           expected_total
           ));
    end
  end
  $display("tb_top: OVERRUN_COUNT %0d, INT_STATUS.OVERRUN %0b (make test)", overruns,
           interrupts[INT_OVERRUN]);
  if (overruns != 0) fail($sformatf("OVERRUN_COUNT %0d", overruns));

  // A full dump ring would stall the engines and spoil the figure.
  $display("tb_top: at most %0d records waited in the dump ring of %0d", ring_peak_records,
           DUMP_RING_RECORDS - 1);
  if (ring_peak_records >= DUMP_RING_RECORDS - 1) fail("the dump ring filled up");
  if (interrupts[INT_OVERRUN]) fail("INT_STATUS.OVERRUN raised");

  // ==========================================================================
  // Dumps
  // ==========================================================================

  // A channel may lag by the epoch in progress, a lengthened first epoch
  // and the blocks still in the engines.
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    longint allowed = longint'(L5_EPOCH_SAMPLES) * ((dumps_received[channel] == 0) ? 2 : 1) +
        8 * BLOCK_SAMPLES;

    if (stop_reason[channel] != 0) begin
      fail($sformatf("channel %0d stopped with reason %0d", channel, stop_reason[channel]));
    end
    if (channel_lag(channel) > allowed) begin
      fail($sformatf(
           "channel %0d: %0d dumps, %0d samples behind the ring",
           channel,
           dumps_received[channel],
           channel_lag(
               channel
           )
           ));
    end
    check_dump_sequence(channel, 1'b0);
  end
  channel_test_end();
endtask
