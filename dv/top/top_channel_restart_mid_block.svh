// ============================================================================
// top_channel_restart_mid_block.svh : restarts behind a held dump ring
// ============================================================================

localparam int MID_BLOCK_CHANNELS = 32;
localparam int MID_BLOCK_TRIALS = 12;
localparam int MID_BLOCK_OFFSET_STEP = 157;
localparam int MID_BLOCK_HOLD_MIN = 150;
localparam int MID_BLOCK_HOLD_MAX = 700;
localparam int MID_BLOCK_RELEASE_CYCLES = 100;

// The stop record of a TIMEBASE stop names the epoch after the last dumped
// one, and a next sample past the end of that dump, or e0 and n0 or later
// before the first dump.
function automatic void check_mid_block_stop(input int channel, input int trial);
  record_t stop;
  int stops = 0;
  longint unsigned want_epoch = plans[channel].first_epoch;
  longint unsigned first_free = plans[channel].start;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STOP) begin
      stop = r;
      stops++;
    end else if (record_kind(r) == KIND_DUMP && stops == 0) begin
      want_epoch = (record_epoch(r) + 1) & 64'hFFFF_FFFF;
      first_free = dump_last_sample(r) + 1;
    end
  end
  if (stops != 1) begin
    fail($sformatf("trial %0d, channel %0d: %0d stop records", trial, channel, stops));
    return;
  end
  if (record_code(stop) != STOP_TIMEBASE || record_epoch(stop) != want_epoch ||
      stop_next_sample(stop) < first_free) begin
    fail($sformatf(
         "trial %0d, channel %0d: %s, TIMEBASE at epoch %0d and a next sample from %0d expected",
         trial, channel, record_text(stop), want_epoch, first_free));
  end
endfunction

// Every channel runs with epochs that end inside blocks. Each trial waits
// for a block to complete, so that the engines are busy, holds the dump
// ring from a swept offset on, and restarts while it is held.
task automatic test_channel_restart_mid_block();
  int count = (NUM_CHANNELS < MID_BLOCK_CHANNELS) ? NUM_CHANNELS : MID_BLOCK_CHANNELS;
  int channel_list[$];
  channel_words_t words;
  logic [31:0] rate[MID_BLOCK_CHANNELS];
  logic [31:0] block;
  logic [31:0] newest;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < count; channel++) begin
    int length = 600 + $urandom_range(423);

    rate[channel] = fast_code_rate(L5_BAND);

    // A first epoch of 512 to 576 chips gives the first dump soon
    l5_channel_words(length, rate[channel], words);
    words[CH_START_CHIP] = {8'd0, 1'b0, 7'd0, 2'd0, 14'(length - 512 - $urandom_range(64))};
    words[CH_START_FRACTION] = 32'h0;
    fw_configure(channel, words);
    channel_list.push_back(channel);
  end

  for (int trial = 0; trial < MID_BLOCK_TRIALS; trial++) begin
    int offset = trial * MID_BLOCK_OFFSET_STEP;
    int hold = $urandom_range(MID_BLOCK_HOLD_MAX, MID_BLOCK_HOLD_MIN);

    foreach (channel_list[k]) begin
      fw_start(channel_list[k], L5_BAND, future_start(L5_BAND, 1, $urandom_range(7)),
               32'(100 * trial + k), 8'd1, BAND_MIN_CHIPS[L5_BAND], rate[k]);
    end
    foreach (channel_list[k]) begin
      wait_dumps(channel_list[k], 1, band_cycles(L5_BAND, 4 * BLOCK_SAMPLES), ok);
      if (!ok) return;
    end

    // Block completion, offset, hold, restart
    fw_ring_newest(L5_BAND, block);
    newest = block;
    while (newest == block) fw_ring_newest(L5_BAND, newest);
    wait_core(offset);
    u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);
    wait_core(hold);
    u_axil.write(REG_SAMPLE_CTRL, 32'h0);
    u_axil.write(REG_SAMPLE_CTRL, 32'h1);
    wait_core(MID_BLOCK_RELEASE_CYCLES);
    u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);

    // Stops, then the models take the new timebase
    feed_running = 1'b0;
    fw_open_timebase(timebase_count, 1'b0);
    foreach (channel_list[k]) begin
      wait_stop(channel_list[k], 40000, ok);
      if (!ok) return;
    end
    wait_core(2 * DRAIN_INTERVAL_CYCLES);
    foreach (channel_list[k]) check_mid_block_stop(channel_list[k], trial);
    $display("tb_top: trial %0d: restart %0d cycles after block %0d completed, ring held %0d cycles",
             trial, offset + hold, newest, hold);
    foreach (channel_list[k]) begin
      match_channel(channel_list[k]);
      check_dump_sequence(channel_list[k], 1'b1);
    end
    kgm_chan_timebase();
    feed_from(timebase_count);
    while (!feed_have[L5_BAND]) wait_core(16);
  end
  channel_test_end();
endtask
