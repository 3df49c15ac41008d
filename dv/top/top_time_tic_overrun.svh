// ============================================================================
// top_time_tic_overrun.svh : channels overrun in the block of their TIC sample
// ============================================================================

localparam int OVERRUN_TIC_BLOCKS = 12;
localparam int OVERRUN_TIC_CHANNELS = 56;
localparam int OVERRUN_TIC_BAND = 2;
localparam int OVERRUN_TIC_AFTER = 64;
localparam int OVERRUN_TIC_RING_LOG2 = 8;

// The dump ring is held as the engines reach the block of the TIC sample,
// so the channels stall around that sample and overrun there. A channel
// that overruns in that block writes a latch record or a 'not latched' one,
// either being allowed, and the TIC still completes. Many L5/E5a channels
// run, so that their stalls spread over the block.
task automatic test_time_tic_overrun();
  int channels[$];
  int number;
  int done;
  int latched = 0;
  int not_latched = 0;
  int in_block = 0;
  longint unsigned tic_count;
  longint unsigned sample;
  logic [31:0] overruns;
  bit ok;

  build_sky();
  choose_sample_settings();
  dump_ring_log2 = OVERRUN_TIC_RING_LOG2;
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);
  for (int channel = 0; channel < OVERRUN_TIC_CHANNELS; channel++) begin
    channel_words_t words;
    int length = BAND_MIN_CHIPS[OVERRUN_TIC_BAND] + $urandom_range(300);
    logic [31:0] rate = BAND_MAX_CODE_RATE[OVERRUN_TIC_BAND] - 32'($urandom_range(
        BAND_MAX_CODE_RATE[OVERRUN_TIC_BAND] / 8
    ));

    random_channel_words(OVERRUN_TIC_BAND, length, 1, rate, TIME_CODE_WORDS, words);
    fw_configure(channel, words);
    time_start(channel, OVERRUN_TIC_BAND, future_start(OVERRUN_TIC_BAND, 2, $urandom_range(7)),
               $urandom_range(1_000_000), 8'd1, BAND_MIN_CHIPS[OVERRUN_TIC_BAND], rate);
    channels.push_back(channel);
  end
  time_wait_started(channels, ok);
  if (!ok) return;
  foreach (channels[k]) begin
    wait_dumps(channels[k], 1, band_cycles(plans[channels[k]].band, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // TIC, then the dump ring held
  // ==========================================================================

  // The TIC is armed well ahead, so it is set exactly at its count.
  done = kgt_records(KIND_TIC_DONE);
  number = kgt_tic_number();
  tic_count = (latest_high() + 6000) & ~longint'(7);
  time_tic_arm(tic_count);
  time_wait_number((number + 1) & 255, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  number = kgt_tic_number();

  // The engines take a block once it is complete, so they are in the block
  // of the TIC sample from its last sample on.
  sample = tic_count / BAND_DECIMATION[OVERRUN_TIC_BAND];
  while (feed_newest[OVERRUN_TIC_BAND] < (sample | (BLOCK_SAMPLES - 1)) + OVERRUN_TIC_AFTER)
    wait_core(4);
  // The latch records wait in the measurement ring until every stop has
  // reached the channel model, which must know where a channel stopped
  // before it is asked for the channel's latch.
  time_drain_hold = 1'b1;
  drain_paused = 1'b1;
  wait_core(band_cycles(OVERRUN_TIC_BAND, OVERRUN_TIC_BLOCKS * BLOCK_SAMPLES));
  drain_paused = 1'b0;
  foreach (channels[k]) begin
    wait_stop(channels[k], band_cycles(OVERRUN_TIC_BAND, 2 * BLOCK_SAMPLES), ok);
    if (!ok) return;
    if (stop_reason[channels[k]] != STOP_OVERRUN) begin
      fail($sformatf(
           "channel %0d: stop reason %0d with the dump ring held",
           channels[k],
           stop_reason[channels[k]]
           ));
    end
  end
  u_axil.read(REG_OVERRUN_COUNT, overruns);
  if (overruns != channels.size()) fail($sformatf("OVERRUN_COUNT %0d", overruns));
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  time_drain_hold = 1'b0;
  time_wait_done(done + 1, TIME_DONE_CYCLES, ok);
  if (!ok) return;

  // ==========================================================================
  // One latch record each, and the stop in the block of the TIC sample
  // ==========================================================================

  foreach (channels[k]) begin
    int channel = channels[k];
    int band = plans[channel].band;
    int state = kgt_tic_channel(number, channel);
    longint unsigned next = 0;

    for (int r = 0; r < received[channel].size(); r++) begin
      if (record_kind(received[channel][r]) == KIND_STOP)
        next = stop_next_sample(received[channel][r]);
    end
    if (state < 0 || !state[2]) begin
      fail($sformatf("channel %0d: no latch record for the TIC (state %0d)", channel, state));
      continue;
    end
    if (state[3]) not_latched++;
    else latched++;

    if (next / BLOCK_SAMPLES == sample / BLOCK_SAMPLES) in_block++;
    $display("tb_top: channel %0d (%s): TIC sample %0d, stopped with next sample %0d, %s record",
             channel, BAND_NAME[band], sample, next, state[3] ? "'not latched'" : "latch");
  end
  $display("tb_top: %0d channels overran in the block of their TIC sample, %0d latched, %0d not",
           in_block, latched, not_latched);
  if (in_block == 0) fail("no channel overran in the block of its TIC sample");
  channel_test_end();
  time_test_end("top_time_tic_overrun");
endtask
