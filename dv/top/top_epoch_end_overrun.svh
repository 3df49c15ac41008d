// ============================================================================
// top_epoch_end_overrun.svh : overruns after epochs that end a block
// ============================================================================

localparam int OVERRUN_END_BLOCK_CHANNELS = 12;
localparam int OVERRUN_END_SPLIT_CHANNELS = 4;
localparam int OVERRUN_END_DUMPS_READ = 2;
localparam int OVERRUN_END_HOLD_BLOCKS = 8;
localparam int OVERRUN_END_AFTER_BLOCKS = 4;

// Twelve channels run epochs of one block from a block start, and four run
// 1,170-sample epochs whose third ends on a block's last sample. The dump
// ring is disabled at a random point of a block for eight blocks, which
// holds the engines back until the channels' blocks have left the ring.
task automatic test_epoch_end_overrun();
  int channel_list[$];
  int running[$];
  longint unsigned first_block;
  longint unsigned block_cycles = longint'(BLOCK_SAMPLES * BAND_DECIMATION[L5_BAND]) *
      ADC_PERIOD_PS / CORE_PERIOD_PS;
  int unsigned overruns = 0;
  logic [31:0] held_from;
  logic [31:0] newest;
  logic [31:0] counted;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  first_block = feed_newest[L5_BAND] / BLOCK_SAMPLES + 2;

  for (int channel = 0; channel < OVERRUN_END_BLOCK_CHANNELS + OVERRUN_END_SPLIT_CHANNELS;
       channel++) begin
    bit split = channel >= OVERRUN_END_BLOCK_CHANNELS;

    epoch_end_start(channel, split ? EPOCH_END_SPLIT_CHIPS : EPOCH_END_BLOCK_CHIPS,
                    first_block * BLOCK_SAMPLES + (split ? EPOCH_END_SPLIT_PHASE : 0), $urandom,
                    8'd1);
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_dumps(channel_list[k], OVERRUN_END_DUMPS_READ,
               band_cycles(L5_BAND, (OVERRUN_END_DUMPS_READ + 4) * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Dump ring disabled for eight blocks
  // ==========================================================================

  fw_ring_newest(L5_BAND, held_from);
  newest = held_from;
  while (newest == held_from) fw_ring_newest(L5_BAND, newest);
  wait_core($urandom_range(block_cycles - 1000));
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);
  fw_ring_newest(L5_BAND, held_from);
  newest = held_from;
  while (newest - held_from < OVERRUN_END_HOLD_BLOCKS) fw_ring_newest(L5_BAND, newest);
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  $display("tb_top: dump ring disabled from block %0d to block %0d", held_from, newest);

  held_from = newest;
  while (newest - held_from < OVERRUN_END_AFTER_BLOCKS) fw_ring_newest(L5_BAND, newest);
  wait_core(4 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Stopped channels
  // ==========================================================================

  foreach (channel_list[k]) begin
    int channel = channel_list[k];
    string what = $sformatf("%0d-sample epochs, overrun", 2 * epoch_end_chips[channel]);

    if (stop_reason[channel] == 0) begin
      running.push_back(channel);
      continue;
    end
    overruns++;
    check_epoch_end_stop(channel, STOP_OVERRUN, what);
    match_channel(channel);
    check_dump_sequence(channel, 1'b1);
    $display("tb_top: channel %0d, %s after %0d dumps", channel,
             record_text(received[channel][$]), dumps_received[channel]);
  end

  u_axil.read(REG_OVERRUN_COUNT, counted);
  $display("tb_top: %0d of %0d channels stopped by overrun, OVERRUN_COUNT %0d", overruns,
           channel_list.size(), counted);
  if (overruns == 0) fail("no channel overran, so the case was not exercised");
  if (counted != overruns) begin
    fail($sformatf("OVERRUN_COUNT %0d with %0d OVERRUN stop records", counted, overruns));
  end

  // ==========================================================================
  // Channels that kept running
  // ==========================================================================

  if (running.size() != 0) begin
    stop_channels(running, 8'd2, ok);
    if (!ok) return;
    wait_core(2 * DRAIN_INTERVAL_CYCLES);
    foreach (running[k]) check_dump_sequence(running[k], 1'b1);
  end
  $display("tb_top: %0d core cycles", u_watchdog.cycles);
  channel_test_end();
endtask
