// ============================================================================
// top_notch_pulsed.svh : pulsed jammer blanked ahead of a notched CW jammer
// ============================================================================

task automatic test_notch_pulsed();
  logic [31:0] setting[BANDS] = '{32'h91, 32'h0, 32'h91};
  logic [31:0] window_word;
  int channels[$];
  int blanked = 0;
  int jammer;
  bit ok;

  notch_sky();
  notch_jammer(0, 1.3e6, 4.0, 0.0);
  notch_jammer(2, 2.7e6, 4.0, 0.0);
  jammer = kgm_sig_add_jammer(KGM_PATH_L1, KGM_JAM_PULSED_NOISE, 0.0, 25.0, 3000, 40, 100);
  if (jammer < 0) fail("pulsed jammer refused by the model");
  jammer = kgm_sig_add_jammer(KGM_PATH_L5, KGM_JAM_PULSED_CW, L5_IF_HZ - 3.0e6, 30.0, 2500, 30, 0);
  if (jammer < 0) fail("pulsed jammer refused by the model");
  sample_threshold_override = 1'b1;
  notch_test_start(setting, 1'b1);
  sample_threshold_override = 1'b0;
  notch_channels(channels, ok);
  if (!ok) return;
  foreach (channels[k]) begin
    longint unsigned limit = u_watchdog.cycles + band_cycles(plans[channels[k]].band,
        2 * (NOTCH_DUMPS + 2) * epoch_samples(NOTCH_CODE_LENGTH[plans[channels[k]].band],
                                              plans[channels[k]].max_rate));

    while (dumps_received[channels[k]] < NOTCH_DUMPS && u_watchdog.cycles < limit) begin
      u_axil.read(mit_reg(0, MIT_WINDOW), window_word);
      if (window_word[10:0] > blanked) blanked = int'(window_word[10:0]);
      wait_core(2000);
    end
    wait_dumps(channels[k], NOTCH_DUMPS, 1, ok);
    if (!ok) return;
  end
  $display("tb_top: up to %0d L1 samples blanked in one window", blanked);
  if (blanked == 0) fail("no L1 sample blanked, so the set-up misses the blanker");
  notch_check_lock(notch_jammers[0], 0);
  notch_check_lock(notch_jammers[1], 0);
  notch_test_end("top_notch_pulsed", channels);
endtask
