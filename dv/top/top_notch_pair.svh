// ============================================================================
// top_notch_pair.svh : two CW jammers on L1/E1, both notches enabled
// ============================================================================

task automatic test_notch_pair();
  logic [31:0] setting[BANDS] = '{32'h93, 32'h0, 32'h0};
  int channels[$];
  bit ok;

  notch_sky();
  notch_jammer(0, 2.0e6, 5.0, 0.0);
  notch_jammer(0, -1.5e6, 3.5, 0.0);
  notch_test_start(setting, 1'b0);
  notch_channels(channels, ok);
  if (!ok) return;
  notch_wait_dumps(channels, ok);
  if (!ok) return;

  // Notch 0 starts above the centre and takes the upper jammer
  notch_check_lock(notch_jammers[0], 0);
  notch_check_lock(notch_jammers[1], 1);
  notch_test_end("top_notch_pair", channels);
endtask
