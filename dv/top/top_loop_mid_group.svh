// ============================================================================
// top_loop_mid_group.svh : loop rates at epochs that begin mid-word
// ============================================================================

localparam int GROUP_CHANNELS = 5;
localparam int GROUP_DUMPS = 25;
localparam int GROUP_ENTRY = 8;
localparam int GROUP_LANES = 8;
localparam int GROUP_G1_BAND = 1;
localparam int GROUP_G1_LENGTH = 256;
localparam int GROUP_G1_DUMPS = 8;

// Random codes on L5/E5a with short epochs and random rates. The loops run
// on noise, so their rates wander and the epoch ends fall on every lane.
task automatic test_loop_mid_group();
  channel_words_t words;
  loop_gains_t gains;
  bw_entry_t entry;
  int channel_list[$];
  int lanes[GROUP_LANES];
  int loop_epochs = 0;
  bit ok;

  build_sky();
  choose_sample_settings();
  loop_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  // Every coefficient in use, FLL and second-order DLL included
  gains = loop_plain_design(0.01, 0.005, 0.005);
  entry = loop_entry(gains, 1300.0);
  entry[4] = loop_word(0.0005 * 4294967296.0 / 1300.0);
  entry[6] = loop_word(0.0002 * 4294967296.0 / 1300.0);
  fw_bw_entry(GROUP_ENTRY, entry);

  for (int channel = 0; channel < GROUP_CHANNELS; channel++) begin
    int length = BAND_MIN_CHIPS[LOOP_BAND] + $urandom_range(200);
    logic [31:0] rate = 32'h4CCC_CCCC + 32'($urandom_range(32'h2E00_0000));

    random_channel_words(LOOP_BAND, length, 1, rate, CODE_WORDS_RANDOM, words);
    words[CH_CTRL][8:7] = 2'(LOOP_TRACKING);
    words[CH_CTRL][23:16] = 8'(GROUP_ENTRY);
    words[LOOP_CH_AIDING] = $urandom_range(32'h0100_0000);

    // The last channel runs near the largest carrier rate, where the 48-bit
    // carrier accumulators saturate
    if (channel == GROUP_CHANNELS - 1) begin
      words[CH_START_CODE_RATE] = 32'h7F00_0000;
      words[CH_START_CARRIER_RATE] = 32'h7FFF_F000;
      words[LOOP_CH_AIDING] = 32'h0;
    end
    loop_start(channel, words, future_start(LOOP_BAND, 3, $urandom_range(7)), 0,
               BAND_MIN_CHIPS[LOOP_BAND]);
    channel_list.push_back(channel);
  end

  // A G1 channel at its largest code rate, 0.25 chip per sample, where the
  // loop clamps the code rate
  random_channel_words(GROUP_G1_BAND, GROUP_G1_LENGTH, 1, BAND_MAX_CODE_RATE[GROUP_G1_BAND],
                       CODE_WORDS_RANDOM, words);
  words[CH_CTRL][8:7] = 2'(LOOP_TRACKING);
  words[CH_CTRL][23:16] = 8'(GROUP_ENTRY);
  words[LOOP_CH_AIDING] = 32'h0;
  foreach (words[word]) kgl_stream_config(GROUP_CHANNELS, word, words[word]);
  loop_watch[GROUP_CHANNELS] = 1'b1;
  fw_configure(GROUP_CHANNELS, words);
  fw_start(GROUP_CHANNELS, GROUP_G1_BAND, future_start(GROUP_G1_BAND, 2, $urandom_range(7)), 0,
           8'd1, BAND_MIN_CHIPS[GROUP_G1_BAND], BAND_MAX_CODE_RATE[GROUP_G1_BAND]);

  loop_wait_dumps(channel_list, GROUP_DUMPS, GROUP_DUMPS * 2400 + 8192, ok);
  if (!ok) return;
  wait_dumps(GROUP_CHANNELS, GROUP_G1_DUMPS,
             band_cycles(GROUP_G1_BAND, (GROUP_G1_DUMPS + 2) * 1100 + 4096), ok);
  if (!ok) return;
  channel_list.push_back(GROUP_CHANNELS);
  foreach (channel_list[k]) loop_check_state(channel_list[k], "while tracking noise");
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Lane of the first sample of each epoch whose rates came from the loop
  // ==========================================================================

  foreach (lanes[l]) lanes[l] = 0;
  foreach (channel_list[k]) begin
    record_t dumps[$];

    check_dump_sequence(channel_list[k], 1'b1);
    loop_dumps(channel_list[k], dumps);
    for (int d = 1; d < dumps.size(); d++) begin
      if (!dump_flags(dumps[d]).loop) continue;
      lanes[(dump_last_sample(dumps[d-1]) + 1) % GROUP_LANES]++;
      loop_epochs++;
    end
  end
  $display("tb_top: %0d epochs began with loop rates, by lane of their first sample (0 to 7): %0d %0d %0d %0d %0d %0d %0d %0d (make test, top_loop_mid_group)",
           loop_epochs, lanes[0], lanes[1], lanes[2], lanes[3], lanes[4], lanes[5], lanes[6],
           lanes[7]);
  for (int l = 1; l < GROUP_LANES; l++) begin
    if (lanes[l] == 0) fail($sformatf("no loop rate applied at an epoch beginning on lane %0d", l));
  end
  begin
    int clamp_carrier;
    int clamp_high;
    int clamp_low;

    kgl_clamp_counts(clamp_carrier, clamp_high, clamp_low);
    if (clamp_high == 0) fail("no code rate clamped at the largest rate of the sub-band");
  end
  channel_test_end();
  loop_report();
endtask
