// ============================================================================
// top_loop_dump_disabled.svh : loops of a channel that writes no dumps
// ============================================================================

localparam int QUIET_DUMPS = 40;
localparam int QUIET_ENTRY = 11;
localparam int QUIET_NEXT_ENTRY = 12;

// Two channels on one satellite, one with DUMP_ENABLE clear. The first C/N0
// window moves both from entry 11 to entry 12, and the loop rates move the
// epoch ends, so the quiet channel's CH_STATE and stop record show whether
// its loop ran on the dumps that never reach the ring.
task automatic test_loop_dump_disabled();
  channel_words_t words;
  bw_entry_t entry;
  longint unsigned start;
  logic [31:0] state;
  int unsigned expected;
  longint stop_epoch = -1;
  int sat;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(STEPS_CHIP_HZ, STEPS_LENGTH, 0.0, STEPS_CN0_DBHZ, KGM_MOD_BPSK, 0);
  choose_sample_settings();
  sample_settings.agc_manual_l5 = STEPS_AGC_WORD;
  loop_test_start();
  entry = loop_entry(loop_plain_design(0.017, 0.0, 0.01), STEPS_SAMPLES);
  entry[7] = {8'd20, 4'(QUIET_NEXT_ENTRY), 4'(QUIET_NEXT_ENTRY), 8'd30, 8'd0};
  fw_bw_entry(QUIET_ENTRY, entry);
  entry[7] = {8'd20, 4'd0, 4'd0, 8'd255, 8'd0};
  fw_bw_entry(QUIET_NEXT_ENTRY, entry);

  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  words = loop_channel_words(sat, start, STEPS_LENGTH, MOD_BPSK, LOOP_TRACKING, QUIET_ENTRY, 1'b1,
                             STEPS_CHIP_HZ);
  loop_start(0, words, start, 0, STEPS_LENGTH);
  words[CH_CTRL][9] = 1'b0;
  loop_start(1, words, start, 0, STEPS_LENGTH);
  loop_wait_dumps('{0}, QUIET_DUMPS, QUIET_DUMPS * 1400 + 8192, ok);
  if (!ok) return;
  stop_channels('{0, 1}, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  loop_check_state(0, "after its stop");

  // The quiet channel: the loop state after its last epoch, locks cleared
  foreach (received[1][k]) begin
    if (record_kind(received[1][k]) == KIND_STOP) stop_epoch = longint'(record_epoch(received[1][k]));
  end
  fw_read_channel_word(1, CH_STATE, state);
  if (stop_epoch < 1 || kgl_state_after(1, 32'(stop_epoch - 1), expected) == 0) begin
    fail($sformatf("channel 1: stop at epoch %0d, no model dump before it", stop_epoch));
  end else begin
    expected = expected & ~32'h0300_0000;
    $display("tb_top: channel without dumps: CH_STATE 0x%08h after its stop at epoch %0d, loop fields 0x%08h expected",
             state, stop_epoch, expected);
    if ((state & LOOP_STATE_MASK) != expected)
      fail($sformatf("channel 1 without dumps: CH_STATE 0x%08h after its stop", state));
  end
  channel_test_end();
  loop_report();
endtask
