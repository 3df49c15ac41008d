// ============================================================================
// top_loop_bump.svh : bump-jump off a BOC(1,1) side peak
// ============================================================================

localparam int BUMP_LENGTH = 1023;
localparam real BUMP_CHIP_HZ = 5.115e6;
localparam real BUMP_SAMPLES = 8184.0;
localparam real BUMP_CN0_DBHZ = 57.0;
localparam int BUMP_ENTRY = 5;
localparam int BUMP_LIMIT = 3;
localparam int BUMP_DUMPS = 16;
localparam int BUMP_SLEW_BY = 8;
localparam int BUMP_TAIL = 4;
localparam real BUMP_GAIN_MIN = 1.3;

function automatic real bump_magnitude(input record_t r, input int tap);
  return $sqrt(tap_power(r, tap));
endfunction

task automatic test_loop_bump();
  int side = ($urandom_range(1) == 1) ? 1 : -1;
  channel_words_t words;
  loop_gains_t gains;
  int channel_list[$] = '{0, 1};
  longint unsigned start;
  int sat;
  int status;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(BUMP_CHIP_HZ, BUMP_LENGTH, 0.0, BUMP_CN0_DBHZ, KGM_MOD_BOC11, 0);
  choose_sample_settings();
  loop_test_start();

  gains = loop_plain_design(0.0624, 0.0, 0.03);
  gains.spacing = 0.1;
  fw_bw_entry(BUMP_ENTRY, loop_entry(gains, BUMP_SAMPLES));

  // Both channels half a chip off, on a side peak; only channel 0 bumps
  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  foreach (channel_list[k]) begin
    words = loop_channel_words(sat, start, BUMP_LENGTH, MOD_BOC11, LOOP_TRACKING, BUMP_ENTRY, 1'b1,
                               BUMP_CHIP_HZ);
    loop_offset(words, BUMP_LENGTH, 0.0, 0.5 * real'(side));
    words[CH_TAPS_EARLY] = {16'(-26), 16'(-96)};
    words[CH_TAPS_LATE] = {16'(96), 16'(26)};
    words[LOOP_CH_BUMP] = (k == 0) ? BUMP_LIMIT : 0;
    loop_start(k, words, start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end

  // The outer taps move to half a chip at epoch 1, and the bump must slew
  // by the new offsets
  foreach (channel_list[k]) begin
    loop_push(k, OPCODE_TAP_OFFSETS, 0, 8'd3, 1, {16'(128), 16'(26), 16'(-26), 16'(-128)});
  end
  loop_wait_dumps(channel_list, BUMP_DUMPS, BUMP_DUMPS * 8400 + 8192, ok);
  if (!ok) return;
  foreach (channel_list[k]) loop_check_state(k, "after the bump");
  stop_channels(channel_list, 8'd4, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // One slew on channel 0 onto the main peak, none on channel 1
  // ==========================================================================

  begin
    record_t dumps[2][$];
    int slewed = -1;
    int slews[2] = '{0, 0};
    real first_prompt = 0.0;
    real after[2] = '{0.0, 0.0};
    real outer = 0.0;

    foreach (channel_list[k]) begin
      check_dump_sequence(k, 1'b1);
      loop_dumps(k, dumps[k]);
      loop_trace(k, sat, dumps[k]);
      if (dumps[k].size() < BUMP_DUMPS) begin
        fail($sformatf("channel %0d: %0d dumps", k, dumps[k].size()));
        return;
      end
      for (int d = 0; d < dumps[k].size(); d++) begin
        if (dump_flags(dumps[k][d]).slew) begin
          slews[k]++;
          if (k == 0 && slewed < 0) slewed = d;
        end
      end
      for (int d = BUMP_DUMPS - BUMP_TAIL; d < BUMP_DUMPS; d++) begin
        after[k] += bump_magnitude(dumps[k][d], 2) / real'(BUMP_TAIL);
        if (k == 0) begin
          outer += (bump_magnitude(dumps[k][d], 0) > bump_magnitude(dumps[k][d], 4) ?
                    bump_magnitude(dumps[k][d], 0) : bump_magnitude(dumps[k][d], 4)) /
              real'(BUMP_TAIL);
        end
      end
    end
    for (int d = 0; d < BUMP_LIMIT && slewed > 0; d++)
      first_prompt += bump_magnitude(dumps[0][d], 2) / real'(BUMP_LIMIT);

    $display(
        "tb_top: bump-jump from the %s side peak: slew on dump %0d, prompt %.0f before and %.0f after, largest outer tap %.0f, prompt of the channel without bump-jump %.0f",
        side > 0 ? "late" : "early", slewed, first_prompt, after[0], outer, after[1]);
    if (slews[0] != 1 || slewed < 0 || slewed > BUMP_SLEW_BY)
      fail($sformatf("channel 0: %0d slews, the first on dump %0d", slews[0], slewed));
    if (slews[1] != 0) fail($sformatf("channel 1 without bump-jump slewed %0d times", slews[1]));
    if (after[0] < BUMP_GAIN_MIN * first_prompt || after[0] < BUMP_GAIN_MIN * after[1] ||
        outer >= after[0]) begin
      fail("channel 0 is not on the main peak after the bump");
    end
  end
  channel_test_end();
  loop_report();
endtask
