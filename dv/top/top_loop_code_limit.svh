// ============================================================================
// top_loop_code_limit.svh : DLL pushing up at the largest code rate
// ============================================================================

localparam int LIMIT_LENGTH = 1023;
localparam real LIMIT_CHIP_HZ = 20.46e6;
localparam real LIMIT_SAMPLES = 2046.0;
localparam real LIMIT_CN0_DBHZ = 60.0;
localparam int LIMIT_ENTRY = 6;
localparam int LIMIT_DUMPS = 24;
localparam int LIMIT_SETTLE = 2;
localparam real LIMIT_LAG_CHIPS = -0.3;

// The satellite runs at 0.5 chip a sample and the replica starts 0.3 chip
// behind it at the largest code rate, so the DLL asks for more rate on every
// dump. Channel 0 has a second-order DLL, which drives c to its limit, and
// channel 1 a first-order one, which gives u above the limit from c's
// start value.
task automatic test_loop_code_limit();
  channel_words_t words;
  loop_gains_t gains;
  bw_entry_t entry;
  int channel_list[$] = '{0, 1};
  longint unsigned start;
  int sat;
  int status;
  int saturated_a, saturated_v, saturated_c;
  int clamp_carrier, clamp_high, clamp_low;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(LIMIT_CHIP_HZ, LIMIT_LENGTH, 0.0, LIMIT_CN0_DBHZ, KGM_MOD_BPSK, 0);
  choose_sample_settings();
  loop_test_start();
  gains = loop_plain_design(0.0624, 0.0, 0.1);
  entry = loop_entry(gains, LIMIT_SAMPLES);
  fw_bw_entry(LIMIT_ENTRY + 1, entry);
  entry[6] = loop_word(0.01 * 4294967296.0 / LIMIT_SAMPLES);
  fw_bw_entry(LIMIT_ENTRY, entry);

  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  foreach (channel_list[k]) begin
    words = loop_channel_words(sat, start, LIMIT_LENGTH, MOD_BPSK, LOOP_TRACKING, LIMIT_ENTRY + k,
                               1'b1, LIMIT_CHIP_HZ);
    loop_offset(words, LIMIT_LENGTH, 0.0, LIMIT_LAG_CHIPS);
    words[CH_START_CODE_RATE] = BAND_MAX_CODE_RATE[LOOP_BAND];
    loop_start(k, words, start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end

  loop_wait_dumps(channel_list, LIMIT_DUMPS, LIMIT_DUMPS * 2100 + 8192, ok);
  if (!ok) return;
  foreach (channel_list[k]) loop_check_state(k, "at the code rate limit");
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Checks
  // ==========================================================================

  foreach (channel_list[k]) begin
    record_t dumps[$];
    int pushed = 0;
    int at_limit = 0;

    check_dump_sequence(k, 1'b1);
    loop_dumps(k, dumps);
    loop_trace(k, sat, dumps);
    for (int d = LIMIT_SETTLE; d < dumps.size(); d++) begin
      int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
      longint prompt;
      int unsigned code_rate;

      if (dump_count(dumps[d]) > int'(LIMIT_SAMPLES) + 1) begin
        fail($sformatf(
             "channel %0d: %s, longer than an epoch at the largest code rate",
             k,
             record_text(
                 dumps[d]
             )
             ));
      end
      if (kgl_dump_figures(
              k,
              32'(record_epoch(
                  dumps[d]
              )),
              mode,
              phase,
              dll,
              prompt,
              rates,
              carrier_rate,
              code_rate,
              slew_valid,
              slew
          ) == 0 || rates == 0) begin
        fail($sformatf(
             "channel %0d: no loop update from the dump of epoch %0d", k, record_epoch(dumps[d])));
        continue;
      end
      // Carrier aiding below zero can take u a little under the limit when
      // the DLL error is small, so only a rate far from the limit fails.
      if (dll < 0) pushed++;
      if (code_rate == BAND_MAX_CODE_RATE[LOOP_BAND]) at_limit++;
      if (code_rate < BAND_MAX_CODE_RATE[LOOP_BAND] - (BAND_MAX_CODE_RATE[LOOP_BAND] >> 10)) begin
        fail($sformatf(
             "channel %0d: loop code rate 0x%08h from the dump of epoch %0d",
             k,
             code_rate,
             record_epoch(
                 dumps[d]
             )
             ));
      end
    end
    $display("tb_top: channel %0d: %0d dumps, DLL pushing up on %0d, loop code rate at 2^31 on %0d",
             k, dumps.size(), pushed, at_limit);
    if (2 * pushed < dumps.size() - LIMIT_SETTLE || 2 * at_limit < dumps.size() - LIMIT_SETTLE)
      fail($sformatf("channel %0d: DLL not pushing up at the limit on most dumps", k));
  end
  kgl_saturation_counts(saturated_a, saturated_v, saturated_c);
  kgl_clamp_counts(clamp_carrier, clamp_high, clamp_low);
  $display("tb_top: model: c held at its limit on %0d updates, code rate clamped to 2^31 on %0d",
           saturated_c, clamp_high);
  if (saturated_c == 0) fail("c never reached its limit");
  if (clamp_high == 0) fail("u never passed the largest code rate");
  channel_test_end();
  loop_report();
endtask
