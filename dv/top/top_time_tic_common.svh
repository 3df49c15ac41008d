// ============================================================================
// top_time_tic_common.svh : TICs at one common sample of all sub-bands
// ============================================================================

localparam int TIME_CODE_WORDS = 256;
localparam int TIME_TIC_ROUNDS = 6;
localparam longint unsigned TIME_DONE_CYCLES = 200_000;

// Channels with short random epochs on every sub-band, started on random
// lanes a few blocks ahead
task automatic time_start_channels(input int first, input int per_band, input int blocks,
                                   inout int channels[$]);
  channel_words_t words;

  for (int band = 0; band < BANDS; band++) begin
    for (int k = 0; k < per_band; k++) begin
      int channel = first + band * per_band + k;
      int length = BAND_MIN_CHIPS[band] + $urandom_range(300);
      int periods = 1 + $urandom_range(1);
      logic [31:0] rate = BAND_MAX_CODE_RATE[band] -
          32'($urandom_range(BAND_MAX_CODE_RATE[band] / 8));
      longint unsigned start = future_start(band, blocks, $urandom_range(7));

      random_channel_words(band, length, periods, rate, TIME_CODE_WORDS, words);
      fw_configure(channel, words);
      time_start(channel, band, start, $urandom_range(1_000_000), 8'd1, BAND_MIN_CHIPS[band],
                 rate);
      plans[channel].longest_epoch_samples = epoch_samples(longint'(length * periods), rate);
      channels.push_back(channel);
    end
  end
endtask

task automatic time_wait_started(input int channels[$], output bit ok);
  int status;

  ok = 1'b1;
  foreach (channels[k]) begin
    wait_status(channels[k], 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) begin
      fail($sformatf("START of channel %0d: status %0d", channels[k], status));
      ok = 1'b0;
    end
  end
endtask

task automatic test_time_tic_common();
  int channels[$];
  int outcome;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);

  time_start_channels(0, 3, 2, channels);
  time_wait_started(channels, ok);
  if (!ok) return;
  foreach (channels[k]) begin
    wait_dumps(channels[k], 1, band_cycles(plans[channels[k]].band, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // TIC_NOW and armed TICs in turn, each completed before the next
  // ==========================================================================

  for (int round = 0; round < TIME_TIC_ROUNDS; round++) begin
    if (round % 2 == 0) begin
      time_tic_now(outcome);
      if (outcome != KGT_TIC_SET) fail($sformatf("round %0d: TIC_NOW refused", round));
    end else begin
      longint unsigned next = latest_high() + 200 + $urandom_range(3000);

      time_tic_arm(next);
      time_wait_count(next);
    end
    time_wait_done(round + 1, TIME_DONE_CYCLES, ok);
    if (!ok) break;
    time_tic_status_check($sformatf("after TIC %0d", round + 1));
  end

  stop_channels(channels, 8'd3, ok);
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channels[k]) check_dump_sequence(channels[k], 1'b1);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_TIC_DONE, 32'(1) << INT_TIC_DONE);
  channel_test_end();
  time_test_end("top_time_tic_common");
  if (kgt_records(KIND_TIC_LATCH) < TIME_TIC_ROUNDS * channels.size()) begin
    fail($sformatf("%0d latch records for %0d TICs on %0d channels",
                   kgt_records(KIND_TIC_LATCH), TIME_TIC_ROUNDS, channels.size()));
  end
endtask
