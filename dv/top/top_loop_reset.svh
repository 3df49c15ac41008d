// ============================================================================
// top_loop_reset.svh : core reset with loops running
// ============================================================================

localparam int RESET_LOOP_CHANNELS = 4;
localparam int RESET_LOOP_DUMPS = 6;
localparam int RESET_LOOP_ENTRY = 10;

task automatic reset_loop_channels(output bit ok);
  channel_words_t words;
  int channel_list[$];

  for (int channel = 0; channel < RESET_LOOP_CHANNELS; channel++) begin
    random_channel_words(LOOP_BAND, 600, 1, 32'h6000_0000, CODE_WORDS_RANDOM, words);
    words[CH_CTRL][8:7] = 2'(LOOP_TRACKING);
    words[CH_CTRL][23:16] = 8'(RESET_LOOP_ENTRY);
    loop_start(channel, words, future_start(LOOP_BAND, 3, $urandom_range(7)), 0,
               BAND_MIN_CHIPS[LOOP_BAND]);
    channel_list.push_back(channel);
  end
  loop_wait_dumps(channel_list, RESET_LOOP_DUMPS, RESET_LOOP_DUMPS * 1700 + 8192, ok);
endtask

task automatic test_loop_reset();
  bw_entry_t entry;
  int channel_list[$];
  logic [31:0] state;
  int unsigned hold;
  int unsigned bursts;
  bit ok;

  build_sky();
  choose_sample_settings();
  loop_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  entry = loop_entry(loop_plain_design(0.02, 0.01, 0.01), 1600.0);
  entry[7] = {8'd20, 4'd0, 4'd0, 8'd255, 8'd0};
  fw_bw_entry(RESET_LOOP_ENTRY, entry);
  for (int channel = 0; channel < RESET_LOOP_CHANNELS; channel++) channel_list.push_back(channel);
  reset_loop_channels(ok);
  if (!ok) return;

  // Stop and restart of one channel: the stop clears only the lock flags,
  // and the new START sets the loop state up again
  begin
    channel_words_t words;
    int unsigned dumps_before;

    stop_channels('{0}, 8'd2, ok);
    if (!ok) return;
    wait_core(2 * DRAIN_INTERVAL_CYCLES);
    loop_check_state(0, "after its stop");
    random_channel_words(LOOP_BAND, 600, 1, 32'h6000_0000, CODE_WORDS_RANDOM, words);
    words[CH_CTRL][8:7] = 2'(LOOP_TRACKING);
    words[CH_CTRL][23:16] = 8'(RESET_LOOP_ENTRY);
    loop_start(0, words, future_start(LOOP_BAND, 3, $urandom_range(7)), 7,
               BAND_MIN_CHIPS[LOOP_BAND]);
    loop_wait_dumps('{0}, RESET_LOOP_DUMPS, RESET_LOOP_DUMPS * 1700 + 8192, ok);
    if (!ok) return;
  end
  loop_check_state(0, "before the core reset");

  // ==========================================================================
  // Core reset while the loop passes dumps to the ring
  // ==========================================================================

  // Firmware stops reading first, so the reset finds records in the loop
  // engine and on their way to memory.
  drain_paused = 1'b1;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  bursts = u_memory.write_bursts;
  wait (u_memory.write_bursts > bursts + 1 && m_axi_awvalid);
  @(posedge core_clk);
  dump_ring_watch = 1'b0;
  feed_running = 1'b0;
  core_rst_n <= 1'b0;
  hold = 2 + $urandom_range(20);
  repeat (hold) @(posedge core_clk);
  while (!u_memory.idle()) @(posedge core_clk);
  $display("tb_top: core reset of at least %0d cycles with %0d channels tracking", hold,
           RESET_LOOP_CHANNELS);

  // First-cycle reads: the table, then CH_STATE of a tracking channel
  core_rst_n <= 1'b1;
  u_axil.valid_delay_max = 0;
  u_axil.read_expect(REG_BW_DATA, 32'h0);
  u_axil.valid_delay_max = 2;
  fw_read_channel_word(0, CH_STATE, state);
  if (state != 32'h0) fail($sformatf("CH_STATE 0x%08h after the core reset", state));
  u_axil.write(REG_BW_SELECT, 32'(RESET_LOOP_ENTRY));
  for (int word = 0; word < BW_WORDS; word++) u_axil.read_expect(REG_BW_DATA, 32'h0);
  wait_core(2000);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), 32'h0);

  // ==========================================================================
  // Set up again: the loops start from their START state
  // ==========================================================================

  scoreboard_reset();
  kgl_reset();
  loop_monitor_clear();
  configure_sample_path();
  fw_ring_setup();
  dump_ring_watch = 1'b1;
  fw_load_random_code(CODE_WORDS_RANDOM);
  fw_bw_entry(RESET_LOOP_ENTRY, entry);
  channel_open_timebase();
  drain_paused = 1'b0;
  reset_loop_channels(ok);
  if (!ok) return;
  foreach (channel_list[k]) loop_check_state(k, "after the core reset");
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) check_dump_sequence(k, 1'b1);
  channel_test_end();
  loop_report();
endtask
