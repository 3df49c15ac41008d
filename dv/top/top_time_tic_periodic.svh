// ============================================================================
// top_time_tic_periodic.svh : periodic TICs, spacing, refusal and restart
// ============================================================================

localparam int TIME_HOLD_CHANNELS = 24;
localparam int TIME_HOLD_FIRST = 32;

task automatic time_wait_number(input int number, input longint unsigned cycles, output bit ok);
  longint unsigned limit = u_watchdog.cycles + cycles;

  while (kgt_tic_number() != number && u_watchdog.cycles < limit) wait_core(16);
  ok = kgt_tic_number() == number;
  if (!ok) fail($sformatf("TIC %0d not set in %0d cycles", number, cycles));
endtask

task automatic test_time_tic_periodic();
  channel_words_t words;
  int channels[$];
  int hold[$];
  int outcome;
  int done;
  int refused_before;
  int number;
  longint unsigned limit;
  logic [31:0] status;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);
  time_start_channels(0, 2, 2, channels);
  time_wait_started(channels, ok);
  if (!ok) return;
  foreach (channels[k]) begin
    wait_dumps(channels[k], 1, band_cycles(plans[channels[k]].band, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // A series with a period off the grid of 8
  // ==========================================================================

  time_tic_period(8192 + $urandom_range(3000));
  time_tic_ctrl(1'b1);
  time_tic_arm(latest_high() + 1000 + $urandom_range(2000));
  time_wait_done(3, 4 * TIME_DONE_CYCLES, ok);
  if (!ok) return;

  // TIC_NOW just after a periodic TIC is set lands 8,192 counts after it,
  // and the next periodic TIC moves to 8,192 counts after that
  time_wait_number((kgt_tic_number() + 1) & 255, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  time_tic_now(outcome);
  if (outcome != KGT_TIC_SET) fail("TIC_NOW within a periodic series refused");
  time_wait_done(7, 5 * TIME_DONE_CYCLES, ok);
  if (!ok) return;

  // ==========================================================================
  // The armed TIC stays armed as the last of the series
  // ==========================================================================

  time_tic_ctrl(1'b0);
  done = kgt_records(KIND_TIC_DONE);
  time_wait_number((kgt_tic_number() + 1) & 255, 2 * TIME_DONE_CYCLES, ok);
  if (!ok) return;
  time_wait_done(done + 1, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  time_tic_status_check("after the last of the series");

  // ==========================================================================
  // Two TICs pending, so a third is refused
  // ==========================================================================

  refused_before = time_tics_refused;
  for (int k = 0; k < 3; k++) begin
    time_tic_now(outcome);
    if (outcome != ((k < 2) ? KGT_TIC_SET : KGT_TIC_REFUSED)) begin
      fail($sformatf("TIC_NOW %0d of 3 back to back: outcome %0d", k + 1, outcome));
    end
  end
  u_axil.read(REG_TIC_STATUS, status);
  if (!status[TIC_STATUS_REFUSED] || status[1:0] != 2'd2 || int'(status[15:8]) != kgt_tic_number())
    fail($sformatf("TIC_STATUS 0x%08h after a refused TIC_NOW", status));
  u_axil.write(REG_TIC_STATUS, 32'(1) << TIC_STATUS_REFUSED);
  u_axil.read_expect(REG_TIC_STATUS, 32'h0, 32'(1) << TIC_STATUS_REFUSED);
  time_wait_done(kgt_records(KIND_TIC_DONE) + 2, 3 * TIME_DONE_CYCLES, ok);
  if (!ok) return;

  // ==========================================================================
  // Periodic TICs with the measurement ring held: the third is refused and
  // the series skips one period
  // ==========================================================================

  // Only G1 channels run here, because their rings hold the longest
  stop_channels(channels, 8'd3, ok);
  if (!ok) return;
  for (int k = 0; k < TIME_HOLD_CHANNELS; k++) begin
    int channel = TIME_HOLD_FIRST + k;
    int length = BAND_MIN_CHIPS[1] + $urandom_range(200);

    random_channel_words(1, length, 1, 32'h3F00_0000, TIME_CODE_WORDS, words);
    fw_configure(channel, words);
    time_start(channel, 1, future_start(1, 1, $urandom_range(7)), 10 * k, 8'd1, BAND_MIN_CHIPS[1],
               32'h3F00_0000);
    hold.push_back(channel);
  end
  time_wait_started(hold, ok);
  if (!ok) return;
  foreach (hold[k]) begin
    wait_dumps(hold[k], 1, band_cycles(1, 4 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  time_tic_period(0);
  time_tic_ctrl(1'b1);
  done = kgt_records(KIND_TIC_DONE);
  refused_before = time_tics_refused;
  number = kgt_tic_number();
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h0);
  time_tic_arm(latest_high() + 2000);
  time_wait_number((number + 2) & 255, 3 * TIME_DONE_CYCLES, ok);
  if (!ok) return;
  limit = u_watchdog.cycles + 2 * TIME_DONE_CYCLES;
  while (time_tics_refused == refused_before && u_watchdog.cycles < limit) wait_core(64);
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h1);
  $display("tb_top: measurement ring held until count %0d, %0d periodic TICs refused", latest_high(),
           time_tics_refused - refused_before);
  if (time_tics_refused == refused_before) fail("no periodic TIC refused while the ring was held");
  time_wait_done(done + 4, 4 * TIME_DONE_CYCLES, ok);
  if (!ok) return;

  // ==========================================================================
  // Restart with a periodic TIC armed and one pending
  // ==========================================================================

  time_wait_number((kgt_tic_number() + 1) & 255, 2 * TIME_DONE_CYCLES, ok);
  if (!ok) return;
  time_restart(hold, ok);
  if (!ok) return;
  done = kgt_records(KIND_TIC_DONE);
  time_wait_done(done + 3, 4 * TIME_DONE_CYCLES, ok);
  time_tic_ctrl(1'b0);
  time_wait_number((kgt_tic_number() + 1) & 255, 2 * TIME_DONE_CYCLES, ok);
  time_wait_done(kgt_records(KIND_TIC_DONE) + 1, 2 * TIME_DONE_CYCLES, ok);
  time_tic_status_check("at the end");

  foreach (channels[k]) check_dump_sequence(channels[k], 1'b1);
  channel_test_end();
  time_test_end("top_time_tic_periodic");
endtask
