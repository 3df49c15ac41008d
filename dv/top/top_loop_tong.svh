// ============================================================================
// top_loop_tong.svh : Tong search one cell off, on to tracking
// ============================================================================

localparam int TONG_LENGTH = 1023;
localparam real TONG_SAMPLES = 4092.0;
localparam real TONG_CN0_DBHZ = 57.0;
localparam int TONG_ENTRY = 6;
localparam int TONG_INITIAL = 2;
localparam int TONG_DETECTION = 5;
localparam int TONG_STEP = 256;
localparam int TONG_CALIBRATION_DUMPS = 4;
localparam int TONG_DUMPS = 28;
localparam int TONG_TAIL = 10;
localparam real TONG_THRESHOLD = 0.7;
localparam int TONG_DISMISSED_BY = 4;
localparam real TONG_PHASE_LIMIT = 0.05;

task automatic test_loop_tong();
  channel_words_t words;
  loop_gains_t gains;
  int channel_list[$] = '{1};
  int calibration[$] = '{0};
  longint unsigned start;
  record_t reference;
  longint unsigned reference_start;
  logic [31:0] reference_rate;
  logic [31:0] threshold;
  int sat;
  int status;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(LOOP_CHIP_HZ, TONG_LENGTH, 0.0, TONG_CN0_DBHZ, KGM_MOD_BPSK, 0);
  choose_sample_settings();
  loop_test_start();
  gains = loop_plain_design(0.0624, 0.0, 0.05);
  fw_bw_entry(TONG_ENTRY, loop_entry(gains, TONG_SAMPLES));

  // ==========================================================================
  // Threshold at 0.7 of the prompt on the signal, from an open-loop channel.
  // The cell one chip off still holds about a third of the peak after the
  // band filters, and a lengthened first epoch up to twice that.
  // ==========================================================================

  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  words = loop_channel_words(sat, start, TONG_LENGTH, MOD_BPSK, LOOP_OPEN, TONG_ENTRY, 1'b1,
                             LOOP_CHIP_HZ);
  reference_start = start;
  reference_rate = words[CH_START_CARRIER_RATE];
  loop_start(0, words, start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
  loop_wait_dumps(calibration, TONG_CALIBRATION_DUMPS, TONG_CALIBRATION_DUMPS * 4200 + 8192, ok);
  if (!ok) return;
  begin
    record_t dumps[$];
    real signal = 0.0;

    loop_dumps(0, dumps);
    reference = dumps[1];
    for (int d = 1; d < dumps.size(); d++) signal += $sqrt(tap_power(dumps[d], 2));
    signal = signal / real'(dumps.size() - 1);
    threshold = 32'(longint'(CORDIC_GAIN * TONG_THRESHOLD * signal));
    $display("tb_top: Tong threshold %0d from a prompt of %.0f", threshold, signal);
  end

  // ==========================================================================
  // Tong channel one step early
  // ==========================================================================

  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  words = loop_channel_words(sat, start, TONG_LENGTH, MOD_BPSK, LOOP_TONG, TONG_ENTRY, 1'b1,
                             LOOP_CHIP_HZ);
  words[CH_START_CARRIER] = loop_start_phase(reference, reference_start, reference_rate, start);
  loop_offset(words, TONG_LENGTH, 0.0, -real'(TONG_STEP) / 256.0);
  words[LOOP_CH_TONG] = {16'(TONG_STEP), 8'(TONG_DETECTION), 8'(TONG_INITIAL)};
  words[LOOP_CH_THRESHOLD] = threshold;
  loop_start(1, words, start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
  wait_status(1, 1, 20000, status, ok);
  if (!ok) return;
  loop_wait_dumps(channel_list, TONG_DUMPS, TONG_DUMPS * 4200 + 8192, ok);
  if (!ok) return;
  loop_check_state(1, "while tracking");
  channel_list.push_back(0);
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // One dismissal, then detection and tracking
  // ==========================================================================

  begin
    record_t dumps[$];
    int dismissed = -1;
    int slews = 0;
    int tracking = -1;
    int locked = 0;
    int loop_rates = 0;
    real phase_mean = 0.0;

    check_dump_sequence(1, 1'b1);
    loop_dumps(1, dumps);
    loop_trace(1, sat, dumps);
    foreach (dumps[d]) begin
      int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
      longint prompt;
      int unsigned code_rate;

      if (kgl_dump_figures(1, 32'(record_epoch(dumps[d])), mode, phase, dll, prompt, rates,
                           carrier_rate, code_rate, slew_valid, slew) == 0) begin
        fail($sformatf("the model has no dump of epoch %0d", record_epoch(dumps[d])));
        continue;
      end
      if (slew_valid && dismissed < 0) dismissed = d;
      if (dump_flags(dumps[d]).slew) slews++;
      if (mode == LOOP_TRACKING && tracking < 0) tracking = d;
      if (dump_flags(dumps[d]).loop) loop_rates++;
      if (d >= dumps.size() - TONG_TAIL) begin
        locked += int'(dump_flags(dumps[d]).phase_lock);
        phase_mean += ((loop_prompt_phase(dumps[d]) < 0.0) ? -loop_prompt_phase(dumps[d]) :
                       loop_prompt_phase(dumps[d])) / real'(TONG_TAIL);
      end
    end
    $display(
        "tb_top: Tong search: dismissed on dump %0d, %0d slew, tracking from dump %0d, %0d dumps with loop rates, last %0d dumps: mean |phase| %.3f cycle, PHASE_LOCK on %0d",
        dismissed, slews, tracking, loop_rates, TONG_TAIL, phase_mean, locked);

    // Two misses dismiss the first cell. The dump after the slew's epoch
    // begins is not counted, and three hits detect the second cell.
    if (dismissed < 0 || dismissed > TONG_DISMISSED_BY || slews != 1)
      fail($sformatf("dismissal on dump %0d with %0d slews", dismissed, slews));
    if (tracking != dismissed + 2 + (TONG_DETECTION - TONG_INITIAL) + 1)
      fail($sformatf("tracking from dump %0d", tracking));
    if (loop_rates < dumps.size() - tracking - 2)
      fail($sformatf("%0d dumps with loop rates after tracking began on dump %0d", loop_rates, tracking));
    if (phase_mean > TONG_PHASE_LIMIT)
      fail($sformatf("mean |phase| %.3f cycle after detection", phase_mean));
  end
  channel_test_end();
  loop_report();
endtask
