// ============================================================================
// top_channel_g1_min_epoch.svh : shortest legal epochs and their refusals
// ============================================================================

localparam int MIN_EPOCH_BAND = 1;
localparam int MIN_EPOCH_DUMPS = 12;

typedef struct {
  int          band;
  int          length;
  int          periods;
  logic [31:0] rate;
  bit          refused;
  string       what;
} min_epoch_case_t;

task automatic test_channel_g1_min_epoch();
  min_epoch_case_t cases[$];
  min_epoch_case_t entry;
  channel_words_t words;
  int running[$];
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Cases
  // ==========================================================================

  // 256 chips at 0.25 chip per sample make epochs of exactly 1,024 samples.
  entry = '{MIN_EPOCH_BAND, 256, 1, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND], 1'b0, "G1, 256 chips, largest rate"};
  cases.push_back(entry);
  entry = '{MIN_EPOCH_BAND, 128, 2, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND], 1'b0, "G1, 2 x 128 chips, largest rate"};
  cases.push_back(entry);
  entry = '{MIN_EPOCH_BAND, 64, 4, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND], 1'b0, "G1, 4 x 64 chips, largest rate"};
  cases.push_back(entry);
  entry = '{MIN_EPOCH_BAND, 255, 1, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND], 1'b1, "G1, 255 chips"};
  cases.push_back(entry);
  entry = '{MIN_EPOCH_BAND, 85, 3, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND], 1'b1, "G1, 3 x 85 chips"};
  cases.push_back(entry);
  entry = '{MIN_EPOCH_BAND, 256, 1, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND] + 1, 1'b1, "G1, rate above 0.25"};
  cases.push_back(entry);
  entry = '{0, 256, 1, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND], 1'b1, "L1/E1, 256 chips"};
  cases.push_back(entry);
  entry = '{2, 511, 1, BAND_MAX_CODE_RATE[2], 1'b1, "L5/E5a, 511 chips"};
  cases.push_back(entry);

  // ==========================================================================
  // Starts
  // ==========================================================================

  foreach (cases[k]) begin
    longint unsigned start = future_start(cases[k].band, 3, $urandom_range(7));

    random_channel_words(cases[k].band, cases[k].length, cases[k].periods, cases[k].rate,
                         CODE_WORDS_RANDOM, words);
    fw_configure(k, words);
    fw_start(k, cases[k].band, start, 32'(10 * k), 8'd1, BAND_MIN_CHIPS[cases[k].band],
             cases[k].rate);
    if (!cases[k].refused) running.push_back(k);
  end

  foreach (cases[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
    if (cases[k].refused) begin
      wait_stop(k, 20000, ok);
      if (!ok) return;
      if (status != STATUS_BAD_FIELD || stop_reason[k] != STOP_CONFIG) begin
        fail($sformatf(
             "channel %0d (%s): START status %0d, stop reason %0d, BAD_FIELD and CONFIG expected",
             k,
             cases[k].what,
             status,
             stop_reason[k]
             ));
      end
    end else if (status != STATUS_APPLIED) begin
      fail($sformatf("channel %0d (%s): START status %0d", k, cases[k].what, status));
    end
  end

  // A code rate above the G1 largest is refused at entry, the largest is not
  fw_push_okay(0, OPCODE_CODE_RATE, 8'd2, 32'(epoch_bound(0) + 2), {
               32'd0, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND] + 32'd1});
  fw_push_okay(0, OPCODE_CODE_RATE, 8'd3, 32'(epoch_bound(0) + 2), {
               32'd0, BAND_MAX_CODE_RATE[MIN_EPOCH_BAND]});
  wait_status(0, 2, 20000, status, ok);
  if (!ok) return;
  if (status != STATUS_BAD_FIELD) fail($sformatf("G1 code rate above 2^30: status %0d", status));

  // ==========================================================================
  // Epochs
  // ==========================================================================

  foreach (running[k]) begin
    wait_dumps(running[k], MIN_EPOCH_DUMPS, band_cycles(
               MIN_EPOCH_BAND, (MIN_EPOCH_DUMPS + 2) * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  stop_channels(running, 8'd4, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  foreach (running[k]) begin
    int channel = running[k];
    int unsigned short_dumps = 0;

    check_dump_sequence(channel, 1'b1);
    for (int r = 0; r < received[channel].size(); r++) begin
      record_t dump = received[channel][r];

      if (record_kind(dump) != KIND_DUMP || dump_flags(dump).first || dump_flags(dump).rate) begin
        continue;
      end
      if (dump_count(dump) != BLOCK_SAMPLES) short_dumps++;
    end
    $display("tb_top: channel %0d (%s): %0d dumps", channel, cases[channel].what,
             dumps_received[channel]);
    if (short_dumps != 0) begin
      fail($sformatf(
           "channel %0d: %0d dumps of other than %0d samples", channel, short_dumps, BLOCK_SAMPLES));
    end
  end
  channel_test_end();
endtask
