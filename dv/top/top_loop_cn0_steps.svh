// ============================================================================
// top_loop_cn0_steps.svh : bandwidth switching, loss of lock, quiet channel
// ============================================================================

localparam int STEPS_LENGTH = 512;
localparam real STEPS_CHIP_HZ = 15.345e6;
localparam real STEPS_SAMPLES = 512.0 * 40.92 / 15.345;
localparam real STEPS_CN0_DBHZ = 57.0;
localparam real STEPS_JAMMED_DB = 15.0;
localparam real STEPS_BURIED_DB = 30.0;
localparam int STEPS_WINDOW = 32;
localparam int STEPS_WINDOWS = 4;
localparam int STEPS_WIDE = 3;
localparam int STEPS_NARROW = 4;
localparam int STEPS_LOW = 50;
localparam int STEPS_HIGH = 53;
localparam int STEPS_LOCK = 50;
localparam int STEPS_PHASE_LOCK = 64;
localparam int STEPS_LOCKED_MIN = 4;
localparam int STEPS_AGC_WORD = 112;
localparam int STEPS_MARGIN_SAMPLES = 128;
localparam int STEPS_REFERENCE = 2;
localparam int STEPS_QUIET = 3;

// Noise jammer over sub-band samples [first, last), at `db` above the path noise
function automatic void steps_jammer(input longint unsigned first, input longint unsigned last,
                                     input real db);
  longint unsigned on = synthesis_time(first * 2 - longint'(BAND_GROUP_DELAY[LOOP_BAND]));
  longint unsigned off = synthesis_time(last * 2 - longint'(BAND_GROUP_DELAY[LOOP_BAND]));
  real amplitude = 3.0 * $sqrt($pow(10.0, db / 10.0) - 1.0);

  if (kgm_sig_add_jammer(KGM_PATH_L5, KGM_JAM_PULSED_NOISE, 0.0, amplitude, 1 << 30, int'(off - on),
                         int'(on)) < 0) begin
    fail("noise jammer refused by the signal model");
  end
endfunction

task automatic test_loop_cn0_steps();
  int expected_entry[STEPS_WINDOWS - 1] = '{STEPS_WIDE, STEPS_NARROW, STEPS_WIDE};
  real set_cn0[STEPS_WINDOWS];
  channel_words_t words[2];
  loop_gains_t gains;
  int channel_list[$] = '{0, 1};
  longint unsigned start;
  record_t reference;
  longint unsigned reference_start;
  logic [31:0] reference_rate;
  longint unsigned window_start[STEPS_WINDOWS + 1];
  real first_samples;
  int sat;
  int status;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(STEPS_CHIP_HZ, STEPS_LENGTH, 0.0, STEPS_CN0_DBHZ, KGM_MOD_BPSK, 0);
  choose_sample_settings();
  sample_settings.agc_manual_l5 = STEPS_AGC_WORD;
  loop_test_start();

  // A wide entry above 50 dB-Hz and a narrow one below 53 dB-Hz
  gains = loop_plain_design(0.017, 0.0, 0.01);
  gains.cn0_low = STEPS_LOW;
  gains.down = STEPS_NARROW;
  gains.up = STEPS_WIDE;
  gains.cn0_lock = STEPS_LOCK;
  gains.phase_lock = STEPS_PHASE_LOCK;
  fw_bw_entry(STEPS_WIDE, loop_entry(gains, STEPS_SAMPLES));
  gains.pll = 0.008;
  gains.cn0_low = 0;
  gains.cn0_high = STEPS_HIGH;
  fw_bw_entry(STEPS_NARROW, loop_entry(gains, STEPS_SAMPLES));

  // Channel 0 starts narrow, channel 1 wide and is sent narrow by command,
  // both on the carrier phase measured by an open-loop channel
  loop_phase_reference(STEPS_REFERENCE, sat, STEPS_LENGTH, MOD_BPSK, STEPS_CHIP_HZ, reference,
                       reference_start, reference_rate, ok);
  if (!ok) return;
  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  foreach (words[k]) begin
    words[k] = loop_channel_words(sat, start, STEPS_LENGTH, MOD_BPSK, LOOP_TRACKING,
                                  (k == 0) ? STEPS_NARROW : STEPS_WIDE, 1'b1, STEPS_CHIP_HZ);
    words[k][CH_START_CARRIER] = loop_start_phase(reference, reference_start, reference_rate,
                                                  start);
    loop_start(k, words[k], start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
  end

  // A copy of channel 1 with DUMP_ENABLE clear, whose loop runs on dumps
  // that never reach the ring
  words[1][CH_CTRL][9] = 1'b0;
  loop_start(STEPS_QUIET, words[1], start, 0, STEPS_LENGTH);
  words[1][CH_CTRL][9] = 1'b1;
  loop_push(1, OPCODE_BANDWIDTH, 0, 8'd2, 1, 64'(STEPS_NARROW));
  loop_push(1, OPCODE_TAP_OFFSETS, 0, 8'd3, 2, {words[1][CH_TAPS_LATE] + 32'h0001_0000,
                                                words[1][CH_TAPS_EARLY] - 32'h0000_0001});

  // Windows close at every 32nd dump. The first epoch is lengthened unless
  // the start chip is 0.
  first_samples = real'(STEPS_LENGTH - int'(words[0][CH_START_CHIP][13:0])) * STEPS_SAMPLES /
      real'(STEPS_LENGTH);
  if (words[0][CH_START_CHIP][13:0] != 0) first_samples += STEPS_SAMPLES;
  for (int w = 0; w <= STEPS_WINDOWS; w++) begin
    window_start[w] = start + longint'(first_samples) +
        longint'(real'(STEPS_WINDOW * w - 1) * STEPS_SAMPLES);
  end
  window_start[0] = start;
  steps_jammer(window_start[1] + STEPS_MARGIN_SAMPLES, window_start[2] - STEPS_MARGIN_SAMPLES,
               STEPS_JAMMED_DB);
  steps_jammer(window_start[3] + STEPS_MARGIN_SAMPLES, window_start[3] + 64'd50_000_000,
               STEPS_BURIED_DB);
  set_cn0 = '{STEPS_CN0_DBHZ, STEPS_CN0_DBHZ - STEPS_JAMMED_DB, STEPS_CN0_DBHZ,
              STEPS_CN0_DBHZ - STEPS_BURIED_DB};
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end

  // ==========================================================================
  // One window after another
  // ==========================================================================

  for (int w = 0; w < STEPS_WINDOWS; w++) begin
    loop_wait_dumps(channel_list, STEPS_WINDOW * (w + 1) + 1, 2 * STEPS_WINDOW * 1400, ok);
    if (!ok) return;
    foreach (channel_list[k]) begin
      int estimate;
      real estimate_double;
      int unsigned state;
      int unsigned epoch = 32'(STEPS_WINDOW * (w + 1) - 1);

      loop_check_state(k, $sformatf("after window %0d", w));
      if (kgl_state_after(k, epoch, state) == 0) begin
        fail($sformatf("channel %0d: the model has no dump of epoch %0d", k, epoch));
        continue;
      end
      void'(kgl_cn0_figures(k, estimate, estimate_double));
      $display(
          "tb_top: channel %0d window %0d (make test, top_loop_cn0_steps): C/N0 set %.1f dB-Hz, estimate %0d (%.1f dB), double %.2f, entry %0d, phase lock %0d, C/N0 lock %0d",
          k, w, set_cn0[w], state[23:16], real'(state[23:16]) - set_cn0[w], estimate_double,
          state[29:26], state[24], state[25]);

      // With the satellite buried the window holds noise alone, and the
      // estimate lands anywhere below about 55 dB-Hz at these short epochs,
      // so only the phase lock is checked there.
      if (w == STEPS_WINDOWS - 1) begin
        if (state[24]) fail($sformatf("channel %0d: phase lock with the satellite buried", k));
        continue;
      end
      if (int'(state[29:26]) != expected_entry[w]) begin
        fail($sformatf("channel %0d: entry %0d after window %0d at %.0f dB-Hz, %0d expected", k,
                       state[29:26], w, set_cn0[w], expected_entry[w]));
      end
      if (state[25] != (w % 2 == 0)) begin
        fail($sformatf("channel %0d: C/N0 lock %0d after window %0d at %.0f dB-Hz", k, state[25], w,
                       set_cn0[w]));
      end
    end
  end
  stop_channels('{0, 1, STEPS_REFERENCE, STEPS_QUIET}, 8'd4, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // The quiet channel's CH_STATE: the loop state after its last epoch, with
  // the locks cleared by its stop. Had its loop not run, its C/N0 would be
  // zero and its entry the one it started with.
  begin
    logic [31:0] state;
    int unsigned expected;
    longint stop_epoch = -1;

    for (int k = 0; k < received[STEPS_QUIET].size(); k++) begin
      if (record_kind(received[STEPS_QUIET][k]) == KIND_STOP)
        stop_epoch = longint'(record_epoch(received[STEPS_QUIET][k]));
    end
    fw_read_channel_word(STEPS_QUIET, CH_STATE, state);
    if (stop_epoch < 1 || kgl_state_after(STEPS_QUIET, 32'(stop_epoch - 1), expected) == 0) begin
      fail($sformatf("channel %0d: stop at epoch %0d, no model dump before it", STEPS_QUIET,
                     stop_epoch));
    end else begin
      expected = expected & ~32'h0300_0000;
      $display("tb_top: channel %0d without dumps: CH_STATE 0x%08h after its stop at epoch %0d, loop fields 0x%08h expected",
               STEPS_QUIET, state, stop_epoch, expected);
      if ((state & LOOP_STATE_MASK) != expected)
        fail($sformatf("channel %0d without dumps: CH_STATE 0x%08h after its stop", STEPS_QUIET, state));
    end
  end
  foreach (channel_list[k]) begin
    record_t dumps[$];
    int clear = 0;
    int buried = 0;

    loop_check_state(k, "after its stop");
    check_dump_sequence(k, 1'b1);
    loop_dumps(k, dumps);
    loop_trace(k, sat, dumps);
    if (dumps.size() < STEPS_WINDOW * STEPS_WINDOWS) continue;
    for (int d = 0; d < 8; d++) begin
      clear += int'(dump_flags(dumps[STEPS_WINDOW * 3 - 1 - d]).phase_lock);
      buried += int'(dump_flags(dumps[dumps.size() - 1 - d]).phase_lock);
    end
    for (int d = 0; d < 4; d++) clear += int'(dump_flags(dumps[STEPS_WINDOW - 1 - d]).phase_lock);
    $display("tb_top: channel %0d: PHASE_LOCK on %0d of 12 dumps (the last 4 of window 0 and the last 8 of window 2), on %0d of the last 8",
             k, clear, buried);
    if (clear < STEPS_LOCKED_MIN)
      fail($sformatf("channel %0d: phase lock on %0d dumps of the clear signal", k, clear));
    if (dump_flags(dumps[dumps.size() - 1]).phase_lock)
      fail($sformatf("channel %0d: PHASE_LOCK on the last dump with the satellite buried", k));
  end
  channel_test_end();
  loop_report();
endtask
