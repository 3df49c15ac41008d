// ============================================================================
// top_time_tic_mid_block.svh : TICs while the engines hold the channels
// ============================================================================

localparam int TIME_LOAD_CHANNELS[BANDS] = '{10, 6, 24};
localparam int TIME_LAG_CHANNELS = 2;
localparam int TIME_MID_ROUNDS = 9;
localparam int TIME_LAG_COUNTS = 240;

// Lane steps of a TIC sample: T is a multiple of 8, so an L5/E5a TIC sample
// is on lane 0 or 4 and an L1/E1 one on an even lane.
localparam int TIME_LANE_STEP[BANDS] = '{2, 1, 4};

typedef enum int {
  TIME_WORD_FIRST,
  TIME_WORD_INNER,
  TIME_WORD_LAST
} time_word_e;

task automatic test_time_tic_mid_block();
  channel_words_t words;
  int channels[$];
  int next_channel = 0;
  longint unsigned previous = 0;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);

  // ==========================================================================
  // Load on every sub-band
  // ==========================================================================

  for (int band = 0; band < BANDS; band++) begin
    for (int k = 0; k < TIME_LOAD_CHANNELS[band]; k++) begin
      int length = BAND_MIN_CHIPS[band] + $urandom_range(400);
      logic [31:0] rate = BAND_MAX_CODE_RATE[band] - 32'($urandom_range(BAND_MAX_CODE_RATE[band] / 8));

      random_channel_words(band, length, 1, rate, TIME_CODE_WORDS, words);
      fw_configure(next_channel, words);
      time_start(next_channel, band, future_start(band, 1, $urandom_range(7)),
                 $urandom_range(100_000), 8'd1, BAND_MIN_CHIPS[band], rate);
      channels.push_back(next_channel++);
    end
  end
  time_wait_started(channels, ok);
  if (!ok) return;
  foreach (channels[k]) begin
    wait_dumps(channels[k], 1, band_cycles(plans[channels[k]].band, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Each round: a TIC sample placed in a block of one sub-band, with two
  // channels started in the past just before the TIC is set
  // ==========================================================================

  for (int round = 0; round < TIME_MID_ROUNDS; round++) begin
    int band = round % BANDS;
    time_word_e place = time_word_e'((round / BANDS) % 3);
    int decimation = BAND_DECIMATION[band];
    int lane = TIME_LANE_STEP[band] * $urandom_range(8 / TIME_LANE_STEP[band] - 1);
    int word;
    longint unsigned block;
    longint unsigned sample;
    longint unsigned tic_count;
    int lagging[$];

    case (place)
      TIME_WORD_FIRST: word = 0;
      TIME_WORD_INNER: word = 1 + $urandom_range(125);
      default:         word = 127;
    endcase
    // Clear of the spacing rule, so the TIC lands where it is placed
    block = (latest_high() / decimation) / BLOCK_SAMPLES + 3;
    while (previous != 0 && block * BLOCK_SAMPLES * decimation < previous + 8192 + 64) block++;
    sample = block * BLOCK_SAMPLES + 8 * word + lane;
    tic_count = sample * decimation;
    previous = tic_count;
    time_tic_arm(tic_count);
    $display("tb_top: round %0d: TIC at count %0d, %s sample %0d, word %0d lane %0d of block %0d",
             round, tic_count, BAND_NAME[band], sample, word, lane, block);

    time_wait_count(tic_count - 64 - TIME_LAG_COUNTS);
    for (int k = 0; k < TIME_LAG_CHANNELS; k++) begin
      int length = BAND_MIN_CHIPS[band] + $urandom_range(400);
      logic [31:0] rate = BAND_MAX_CODE_RATE[band] - 32'($urandom_range(BAND_MAX_CODE_RATE[band] / 8));
      longint unsigned start = sample - BLOCK_SAMPLES * (3 + k) - $urandom_range(BLOCK_SAMPLES - 1);

      random_channel_words(band, length, 1, rate, TIME_CODE_WORDS, words);
      fw_configure(next_channel, words);
      time_start(next_channel, band, start, $urandom_range(100_000), 8'd1, BAND_MIN_CHIPS[band],
                 rate);
      lagging.push_back(next_channel);
      channels.push_back(next_channel++);
    end
    if (latest_high() + 80 > tic_count) fail($sformatf("round %0d: starts too near the TIC", round));

    time_wait_done(round + 1, TIME_DONE_CYCLES, ok);
    if (!ok) break;
    foreach (lagging[k]) begin
      int state = kgt_tic_channel(round + 1, lagging[k]);

      if (state != 4'b0101) begin
        fail($sformatf("round %0d: channel %0d started in the past, TIC state 0x%0h", round,
                       lagging[k], state));
      end
    end
  end

  stop_channels(channels, 8'd3, ok);
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channels[k]) check_dump_sequence(channels[k], 1'b1);
  channel_test_end();
  time_test_end("top_time_tic_mid_block");
endtask
