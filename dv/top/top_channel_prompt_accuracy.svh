// ============================================================================
// top_channel_prompt_accuracy.svh : prompt against double precision
// ============================================================================

localparam real PROMPT_LIMIT_DB = 0.1;
localparam int ACCURACY_EPOCHS = 6;

task automatic test_channel_prompt_accuracy();
  int channels[2] = '{5, 90};
  int bands[2] = '{0, 2};
  int lengths[2] = '{1023, 10230};
  int sats[2];
  logic [127:0] image[$];
  channel_words_t words[2];
  int channel_list[$];
  real largest = 0.0;
  int compared = 0;
  int status;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L1, 3.0);
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sats[0] = add_satellite(KGM_PATH_L1, L1_IF_HZ, 4000.0, 0.0, 1575.42e6, 1.023e6, 1023, 55.0,
                          KGM_MOD_BPSK);
  kgm_sig_sat_memory_code(sats[0], KGM_COMP_DATA, 1023);
  kgm_sig_sat_data(sats[0], 20);
  sats[1] = add_satellite(KGM_PATH_L5, L5_IF_HZ, 4000.0, 0.0, 1176.45e6, 10.23e6, 10230, 55.0,
                          KGM_MOD_BPSK);
  kgm_sig_sat_lfsr(sats[1], KGM_COMP_DATA, 13, 0, 0, 0, 0, 0, 0, 10230);
  kgm_sig_sat_data(sats[1], 10);
  foreach (sats[k]) if (sats[k] < 0) fail($sformatf("satellite %0d refused by the model", k));

  choose_sample_settings();
  for (int band = 0; band < BANDS; band++) sample_settings.blank_enable[band] = 0;
  channel_test_start();

  repeat (SECONDARY_WORD_BASE + 6) image.push_back('0);
  put_code(sats[0], KGM_COMP_DATA, 0, image);
  fw_load_code(0, image);

  words[0] = satellite_words(0, 1023, MOD_BPSK, 1'b1, 1'b1);
  words[0][CH_PILOT_BASE] = 0;
  words[0][CH_DATA_BASE] = 0;
  words[1] = satellite_words(2, 10230, MOD_BPSK, 1'b0, 1'b0);
  set_lfsr_words(sats[1], KGM_COMP_DATA, CH_PILOT_LFSR1, words[1]);
  set_lfsr_words(sats[1], KGM_COMP_DATA, CH_DATA_LFSR1, words[1]);

  foreach (channels[k]) begin
    longint unsigned start = future_start(bands[k], 3, $urandom_range(7));
    logic [31:0] rate;

    follow_satellite(sats[k], bands[k], start, lengths[k], 1, 1, words[k]);
    rate = words[k][CH_START_CODE_RATE];
    fw_configure(channels[k], words[k]);
    fw_start(channels[k], bands[k], start, 0, 8'd1, lengths[k], rate + (rate >> 6));
    channel_list.push_back(channels[k]);
  end
  foreach (channels[k]) begin
    wait_status(channels[k], 1, 20000, status, ok);
    if (!ok) return;
  end
  foreach (channels[k]) begin
    longint unsigned samples = epoch_samples(lengths[k], words[k][CH_START_CODE_RATE]);

    wait_dumps(channels[k], ACCURACY_EPOCHS, band_cycles(bands[k], (ACCURACY_EPOCHS + 1) * samples),
               ok);
    if (!ok) return;
  end
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Prompt magnitude of each full epoch against the double-precision prompt
  // ==========================================================================

  foreach (channels[k]) begin
    int channel = channels[k];

    for (int d = 0; d < matched_dumps[channel].size(); d++) begin
      model_record_t entry = matched_dumps[channel][d];
      record_t r = dump_of(channel, record_epoch(entry.words));
      real hardware;
      real reference;
      real difference;

      if (record_kind(r) != KIND_DUMP || dump_flags(r).first) continue;
      hardware  = $sqrt(tap_power(r, 2));
      reference = $sqrt(entry.prompt_i * entry.prompt_i + entry.prompt_q * entry.prompt_q);
      if (hardware <= 0.0 || reference <= 0.0) begin
        fail($sformatf(
             "channel %0d epoch %0d: prompt magnitude %.1f, double %.1f",
             channel,
             record_epoch(r),
             hardware,
             reference
             ));
        continue;
      end
      difference = 20.0 * $log10(hardware / reference);
      if (difference < 0.0) difference = -difference;
      if (difference > largest) largest = difference;
      compared++;
    end
  end
  $display(
      "tb_top: prompt accuracy (make test): worst %.4f dB over %0d epochs, requirement %.1f dB",
      largest, compared, PROMPT_LIMIT_DB);
  if (compared < 2 * (ACCURACY_EPOCHS - 1)) fail($sformatf("only %0d epochs compared", compared));
  if (largest > PROMPT_LIMIT_DB) begin
    fail($sformatf("prompt differs by %.4f dB from double precision", largest));
  end
  channel_test_end();
endtask
