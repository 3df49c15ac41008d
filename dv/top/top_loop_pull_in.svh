// ============================================================================
// top_loop_pull_in.svh : PLL, FLL and DLL pull-in and C/N0
// ============================================================================

localparam int PULL_LENGTH = 1023;
localparam real PULL_SAMPLES = 4092.0;
localparam real PULL_CN0_DBHZ = 60.0;
localparam real PULL_RATE_HZ_S = 2000.0;
localparam int PULL_DUMPS = 50;
localparam int PULL_TAIL = 15;
localparam int PULL_ENTRY_PLL = 1;
localparam int PULL_ENTRY_FLL = 2;
localparam int PULL_REFERENCE = 3;

// Test limits on the loops as programmed here, not figures of the
// specification
localparam int PULL_LOCKED_MIN = 12;
localparam real PULL_HZ_LIMIT = 30.0;
localparam real PULL_FLL_HZ_LIMIT = 40.0;
localparam real PULL_EARLY_LATE_LIMIT = 0.25;

// Mean frequency error of the loop rates over dumps [first, last) against
// the satellite, in Hz
function automatic real pull_frequency_error(input int channel, input int sat,
                                             input record_t dumps[$], input int first,
                                             input int last);
  real sum = 0.0;
  int count = 0;

  for (int k = first; k < last && k < dumps.size(); k++) begin
    int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
    longint prompt;
    int unsigned code_rate;

    if (kgl_dump_figures(channel, 32'(record_epoch(dumps[k])), mode, phase, dll, prompt, rates,
                         carrier_rate, code_rate, slew_valid, slew) == 0 || rates == 0)
      continue;
    sum += loop_rate_hz(carrier_rate) - loop_true_hz(sat, dump_last_sample(dumps[k]));
    count++;
  end
  return (count == 0) ? 1.0e9 : sum / real'(count);
endfunction

task automatic test_loop_pull_in();
  string names[3] = '{"PLL", "FLL", "DLL"};
  real hz[3] = '{20.0, 300.0, -5.0};
  real chips[3] = '{0.1, -0.1, 0.4};
  int entries[3] = '{PULL_ENTRY_PLL, PULL_ENTRY_FLL, PULL_ENTRY_PLL};
  channel_words_t words[3];
  int channel_list[$];
  loop_gains_t gains;
  longint unsigned start;
  record_t reference;
  longint unsigned reference_start;
  logic [31:0] reference_rate;
  logic [31:0] cn0_read;
  int sat;
  int status;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(LOOP_CHIP_HZ, PULL_LENGTH, PULL_RATE_HZ_S, PULL_CN0_DBHZ, KGM_MOD_BPSK, 0);
  choose_sample_settings();
  loop_test_start();

  // Third-order PLL with a DLL, and a pure FLL
  gains = loop_plain_design(0.0624, 0.0, 0.1);
  fw_bw_entry(PULL_ENTRY_PLL, loop_entry(gains, PULL_SAMPLES));
  gains = loop_plain_design(0.0, 0.0624, 0.1);
  fw_bw_entry(PULL_ENTRY_FLL, loop_entry(gains, PULL_SAMPLES));

  // The loop channels start on the carrier phase that an open-loop channel
  // measures, so that they pull in from the errors set here alone
  loop_phase_reference(PULL_REFERENCE, sat, PULL_LENGTH, MOD_BPSK, LOOP_CHIP_HZ, reference,
                       reference_start, reference_rate, ok);
  if (!ok) return;
  for (int channel = 0; channel < 3; channel++) begin
    start = future_start(LOOP_BAND, 3, $urandom_range(7));
    words[channel] = loop_channel_words(sat, start, PULL_LENGTH, MOD_BPSK, LOOP_TRACKING,
                                        entries[channel], 1'b1, LOOP_CHIP_HZ);
    words[channel][CH_START_CARRIER] = loop_start_phase(reference, reference_start,
                                                        reference_rate, start);
    loop_offset(words[channel], PULL_LENGTH, hz[channel], chips[channel]);
    loop_start(channel, words[channel], start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Pull-in
  // ==========================================================================

  loop_wait_dumps(channel_list, PULL_DUMPS / 2, PULL_DUMPS / 2 * 4200 + 8192, ok);
  if (!ok) return;
  foreach (channel_list[k]) loop_check_state(k, "during pull-in");
  loop_wait_dumps(channel_list, PULL_DUMPS, PULL_DUMPS / 2 * 4200 + 8192, ok);
  if (!ok) return;
  foreach (channel_list[k]) begin
    loop_check_state(k, "while tracking");
    loop_check_rates(k, words[k][CH_START_CODE_RATE], words[k][CH_START_CARRIER_RATE]);
  end
  cn0_read = loop_state_read[0];
  channel_list.push_back(PULL_REFERENCE);
  stop_channels(channel_list, 8'd3, ok);
  if (!ok) return;
  void'(channel_list.pop_back());
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) loop_check_state(k, "after its stop");

  // ==========================================================================
  // Figures
  // ==========================================================================

  foreach (channel_list[k]) begin
    record_t dumps[$];
    int locked = 0;
    int lock_from = -1;
    real phase = 0.0;
    real early_late = 0.0;
    real error;
    int first;

    check_dump_sequence(k, 1'b1);
    loop_dumps(k, dumps);
    loop_trace(k, sat, dumps);
    if (dumps.size() < PULL_DUMPS) begin
      fail($sformatf("channel %0d: %0d dumps", k, dumps.size()));
      continue;
    end
    first = dumps.size() - PULL_TAIL;
    for (int d = 0; d < dumps.size(); d++) begin
      if (!dump_flags(dumps[d]).phase_lock) lock_from = -1;
      else if (lock_from < 0) lock_from = d;
      if (d < first) continue;
      if (dump_flags(dumps[d]).phase_lock) locked++;
      phase += (loop_prompt_phase(dumps[d]) < 0.0) ? -loop_prompt_phase(dumps[d]) :
          loop_prompt_phase(dumps[d]);
      early_late += loop_early_late(dumps[d]);
    end
    phase = phase / real'(PULL_TAIL);
    early_late = early_late / real'(PULL_TAIL);
    error = pull_frequency_error(k, sat, dumps, first, dumps.size());
    $display(
        "tb_top: %s channel %0d from %.0f Hz and %.2f chip: locked from dump %0d, last %0d dumps: PHASE_LOCK %0d, mean |phase| %.4f cycle, frequency error %.2f Hz, early-late %.3f",
        names[k], k, hz[k], chips[k], lock_from, PULL_TAIL, locked, phase, error, early_late);
    if (early_late > PULL_EARLY_LATE_LIMIT || early_late < -PULL_EARLY_LATE_LIMIT)
      fail($sformatf("%s channel: early-late balance %.3f", names[k], early_late));

    // The FLL holds frequency and not phase
    if (entries[k] == PULL_ENTRY_FLL) begin
      if (error > PULL_FLL_HZ_LIMIT || error < -PULL_FLL_HZ_LIMIT)
        fail($sformatf("%s channel: frequency error %.2f Hz", names[k], error));
      continue;
    end
    if (locked < PULL_LOCKED_MIN) begin
      fail($sformatf("%s channel: PHASE_LOCK on %0d of the last %0d dumps", names[k], locked,
                     PULL_TAIL));
    end
    if (error > PULL_HZ_LIMIT || error < -PULL_HZ_LIMIT)
      fail($sformatf("%s channel: frequency error %.2f Hz", names[k], error));
  end

  // C/N0 of the PLL channel against the satellite, from CH_STATE read while
  // it tracked
  begin
    int estimate;
    real estimate_double;

    if (kgl_cn0_figures(0, estimate, estimate_double) == 0) begin
      fail("no C/N0 window closed");
    end else begin
      estimate = int'(cn0_read[23:16]);
      $display(
          "tb_top: C/N0 (make test, top_loop_pull_in): CH_STATE %0d dB-Hz, same moments in double precision %.2f dB-Hz, signal set to %.1f dB-Hz, error %.1f dB",
          estimate, estimate_double, PULL_CN0_DBHZ, real'(estimate) - PULL_CN0_DBHZ);
    end
  end
  channel_test_end();
  loop_report();
endtask
