// ============================================================================
// top_time_tic_start_stop.svh : starts and stops around one TIC sample
// ============================================================================

localparam int TIME_G1 = 1;
localparam int TIME_GRID_CHIPS = 256;
localparam logic [31:0] TIME_GRID_RATE = 32'h4000_0000;
localparam int TIME_GRID_EPOCH = 1024;
localparam int TIME_TIC_LANE = 5;
localparam longint unsigned TIME_TIC_LEAD = 30000;

typedef enum int {
  TIME_ROLE_LATE,
  TIME_ROLE_LATER_LANE,
  TIME_ROLE_EARLIER_LANE,
  TIME_ROLE_AT_SAMPLE,
  TIME_ROLE_STOP_BEFORE,
  TIME_ROLE_STOP_AT,
  TIME_ROLE_UPDATES,
  TIME_ROLE_L1_ODD,
  TIME_ROLE_L5,
  TIME_ROLE_AFTER_SET,
  TIME_ROLES
} time_role_e;

// G1 channel whose epochs start every 1,024 samples from its start sample
function automatic channel_words_t time_grid_words();
  channel_words_t words;

  random_channel_words(TIME_G1, TIME_GRID_CHIPS, 1, TIME_GRID_RATE, TIME_CODE_WORDS, words);
  words[CH_START_CHIP] = 32'h0;
  words[CH_START_FRACTION] = 32'h0;
  return words;
endfunction

// With `stops` set, two channels stop while pending: one 3 samples before
// the TIC sample and one at it.
task automatic test_time_tic_start_stop(input bit stops);
  channel_words_t words;
  longint unsigned tic_count;
  longint unsigned sample;
  longint unsigned start[TIME_ROLES];
  int band[TIME_ROLES];
  int channels[$];
  int running[$];
  int outcome;
  int state;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);

  // ==========================================================================
  // TIC on lane 5 of a G1 word, armed well ahead
  // ==========================================================================

  sample = (latest_high() + TIME_TIC_LEAD) / 8;
  sample = (sample & ~longint'(7)) + TIME_TIC_LANE;
  tic_count = 8 * sample;
  time_tic_arm(tic_count);
  $display("tb_top: TIC armed at count %0d, G1 sample %0d", tic_count, sample);

  foreach (band[role]) band[role] = TIME_G1;
  band[TIME_ROLE_L1_ODD] = 0;
  band[TIME_ROLE_L5] = 2;
  band[TIME_ROLE_AFTER_SET] = 2;
  start[TIME_ROLE_LATE] = sample + 900;
  start[TIME_ROLE_LATER_LANE] = sample + 1;
  start[TIME_ROLE_EARLIER_LANE] = sample - 3;
  start[TIME_ROLE_AT_SAMPLE] = sample;
  start[TIME_ROLE_STOP_BEFORE] = sample - 3 - 2 * TIME_GRID_EPOCH;
  start[TIME_ROLE_STOP_AT] = sample - 2 * TIME_GRID_EPOCH;
  start[TIME_ROLE_UPDATES] = sample - 2 * TIME_GRID_EPOCH;
  start[TIME_ROLE_L1_ODD] = tic_count / 4 - 1;
  start[TIME_ROLE_L5] = tic_count / 2 - 4096;
  start[TIME_ROLE_AFTER_SET] = tic_count / 2 - 2000;

  // ==========================================================================
  // Every channel but the last starts before the TIC is set
  // ==========================================================================

  for (int role = 0; role < TIME_ROLE_AFTER_SET; role++) begin
    if (!stops && role inside {TIME_ROLE_STOP_BEFORE, TIME_ROLE_STOP_AT}) continue;
    begin
    int length = BAND_MIN_CHIPS[band[role]] + $urandom_range(200);
    logic [31:0] rate = BAND_MAX_CODE_RATE[band[role]] - 32'($urandom_range(1 << 24));

    if (role inside {TIME_ROLE_STOP_BEFORE, TIME_ROLE_STOP_AT, TIME_ROLE_UPDATES}) begin
      words = time_grid_words();
      length = TIME_GRID_CHIPS;
      rate = TIME_GRID_RATE;
    end else begin
      random_channel_words(band[role], length, 1, rate, TIME_CODE_WORDS, words);
    end
    fw_configure(role, words);
    time_start(role, band[role], start[role], 100 + role, 8'd1, BAND_MIN_CHIPS[band[role]], rate);
    channels.push_back(role);
    end
  end

  // Stops at the epoch ending 3 samples before the TIC sample and at the
  // epoch beginning at it
  if (stops) begin
    fw_push_okay(TIME_ROLE_STOP_BEFORE, OPCODE_STOP, 8'd2, 100 + TIME_ROLE_STOP_BEFORE + 2, 64'd0);
    fw_push_okay(TIME_ROLE_STOP_AT, OPCODE_STOP, 8'd2, 100 + TIME_ROLE_STOP_AT + 2, 64'd0);
  end

  // Rates and a slew applied at the TIC sample itself
  fw_push_okay(TIME_ROLE_UPDATES, OPCODE_CODE_RATE, 8'd2, 100 + TIME_ROLE_UPDATES + 2,
               64'(TIME_GRID_RATE - 32'h0001_2345));
  fw_push_okay(TIME_ROLE_UPDATES, OPCODE_CARRIER_RATE, 8'd3, 100 + TIME_ROLE_UPDATES + 2, 64'(32'($urandom)));
  fw_push_okay(TIME_ROLE_UPDATES, OPCODE_SLEW, 8'd4, 100 + TIME_ROLE_UPDATES + 2, 64'd300);
  time_wait_started(channels, ok);
  if (!ok) return;
  if (latest_high() + 2000 > tic_count) begin
    fail($sformatf("set-up took until count %0d, too near the TIC", latest_high()));
    return;
  end

  // A channel started after the TIC is set, with its start sample before
  // the TIC sample, is not pending on it
  time_wait_count(tic_count - 64 + 40);
  random_channel_words(2, 700, 1, 32'h7F00_0000, TIME_CODE_WORDS, words);
  fw_configure(TIME_ROLE_AFTER_SET, words);
  time_start(TIME_ROLE_AFTER_SET, 2, start[TIME_ROLE_AFTER_SET], 100 + TIME_ROLE_AFTER_SET, 8'd1,
             BAND_MIN_CHIPS[2], 32'h7F00_0000);
  channels.push_back(TIME_ROLE_AFTER_SET);

  time_wait_done(1, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  wait_core(2 * TIME_DRAIN_CYCLES);

  // ==========================================================================
  // Who wrote what for the TIC
  // ==========================================================================

  for (int role = 0; role < TIME_ROLES; role++) begin
    int want = (role inside {TIME_ROLE_LATE, TIME_ROLE_LATER_LANE, TIME_ROLE_AFTER_SET} ||
                (!stops && role inside {TIME_ROLE_STOP_BEFORE, TIME_ROLE_STOP_AT})) ? 0 :
        (role inside {TIME_ROLE_STOP_BEFORE, TIME_ROLE_STOP_AT}) ? 4'b1101 : 4'b0101;

    state = kgt_tic_channel(1, role);
    $display("tb_top: channel %0d (start %0d on band %0d): TIC state 0x%0h", role, start[role],
             band[role], state);
    if (state != want) begin
      fail($sformatf("channel %0d: TIC state 0x%0h, wanted 0x%0h", role, state, want));
    end
  end

  // ==========================================================================
  // A second TIC with the channels as they run now
  // ==========================================================================

  foreach (channels[k]) begin
    if (!(channels[k] inside {TIME_ROLE_STOP_BEFORE, TIME_ROLE_STOP_AT})) running.push_back(channels[k]);
  end
  foreach (running[k]) begin
    wait_dumps(running[k], 1, band_cycles(band[running[k]], 8 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  time_tic_now(outcome);
  if (outcome != KGT_TIC_SET) fail("second TIC refused");
  time_wait_done(2, TIME_DONE_CYCLES, ok);
  wait_core(2 * TIME_DRAIN_CYCLES);
  foreach (running[k]) begin
    state = kgt_tic_channel(2, running[k]);
    if (state != 4'b0101) fail($sformatf("channel %0d: state 0x%0h for TIC 2", running[k], state));
  end
  foreach (channels[k]) begin
    if (channels[k] inside {TIME_ROLE_STOP_BEFORE, TIME_ROLE_STOP_AT}) begin
      state = kgt_tic_channel(2, channels[k]);
      if (state != 0) fail($sformatf("stopped channel %0d: state 0x%0h for TIC 2", channels[k], state));
    end
  end

  stop_channels(running, 8'd9, ok);
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channels[k]) check_dump_sequence(channels[k], 1'b1);
  channel_test_end();
  time_test_end(stops ? "top_time_tic_stop_pending" : "top_time_tic_late_start");
endtask
