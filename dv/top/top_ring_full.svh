// ============================================================================
// top_ring_full.svh : a full dump ring holds its writer and the engines
// ============================================================================

localparam int FULL_RING_LOG2 = 10;
localparam int FULL_CHANNELS = 4;
localparam int FULL_LENGTH = 600;
localparam int FULL_HOLD_EPOCHS[2] = '{2, 6};
localparam int FULL_RUN_DUMPS = 3;

task automatic test_ring_full();
  int unsigned size = 1 << FULL_RING_LOG2;
  channel_words_t words;
  logic [31:0] rate[FULL_CHANNELS];
  int channel_list[$];
  int running[$];
  logic [31:0] status;
  logic [31:0] write_pointer;
  int unsigned bursts_full;
  longint unsigned epoch_cycles;
  bit ok;

  build_sky();
  choose_sample_settings();
  dump_ring_log2 = FULL_RING_LOG2;
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < FULL_CHANNELS; channel++) begin
    rate[channel] = fast_code_rate(L5_BAND);
    l5_channel_words(FULL_LENGTH, rate[channel], words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 3, 2 * channel), 0, 8'd1,
             BAND_MIN_CHIPS[L5_BAND], rate[channel]);
    channel_list.push_back(channel);
  end
  epoch_cycles = band_cycles(L5_BAND, epoch_samples(FULL_LENGTH, rate[0]));
  foreach (channel_list[k]) begin
    wait_dumps(k, FULL_RUN_DUMPS, band_cycles(L5_BAND, (FULL_RUN_DUMPS + 3) * 2 * BLOCK_SAMPLES),
               ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Firmware stops reading, briefly and then for long
  // ==========================================================================

  // Either hold may make channels overrun, because the engines stall.
  running = channel_list;
  for (int hold = 0; hold < 2; hold++) begin
    int held[$] = running;

    drain_paused = 1'b1;
    u_axil.poll(ring_reg(RING_DUMP, RING_STATUS), 32'h2, 32'h2, 4000, status);

    // FULL counts records accepted but not yet written, so the pointer is
    // read once the writes in flight have had time to finish.
    wait_core(200);
    u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
    if ((write_pointer + RECORD_BYTES) % size != ring_read_pointer) begin
      fail($sformatf(
           "RING_STATUS.FULL with the write pointer at 0x%0h and the read pointer at 0x%0h",
           write_pointer,
           ring_read_pointer
           ));
    end

    // Commands pushed now name epochs the channels cannot reach while held
    foreach (held[k]) begin
      fw_push_okay(held[k], OPCODE_CARRIER_RATE, 8'(2 + hold), 32'(epoch_bound(held[k]) + 2), {
                   32'd0, $urandom});
    end

    // The writer waits: no write burst once the writes in flight are done
    bursts_full = u_memory.write_bursts;
    wait_core(FULL_HOLD_EPOCHS[hold] * epoch_cycles);
    u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
    u_axil.read_expect(ring_reg(RING_DUMP, RING_STATUS), 32'h2, 32'h3);
    $display("tb_top: dump ring full at 0x%0h for %0d epochs, %0d write bursts meanwhile",
             write_pointer, FULL_HOLD_EPOCHS[hold], u_memory.write_bursts - bursts_full);
    if (u_memory.write_bursts != bursts_full) begin
      fail($sformatf("%0d write bursts while the dump ring was full",
                     u_memory.write_bursts - bursts_full));
    end

    // Firmware reads again, and every record arrives in order
    drain_paused = 1'b0;
    running.delete();
    foreach (held[k]) begin
      int channel = held[k];
      int status_code;

      wait_status(channel, 2 + hold, band_cycles(
                  L5_BAND, (FULL_HOLD_EPOCHS[hold] + 4) * 2 * BLOCK_SAMPLES), status_code, ok);
      if (!ok) return;
      if (status_code != STATUS_APPLIED && !(status_code == STATUS_STOPPED &&
                                             stop_reason[channel] == STOP_OVERRUN)) begin
        fail($sformatf("channel %0d: command pushed while the ring was full: status %0d", channel,
                       status_code));
      end
      if (stop_reason[channel] == 0) running.push_back(channel);
    end
    foreach (running[k]) begin
      int channel = running[k];

      wait_dumps(channel, dumps_received[channel] + FULL_RUN_DUMPS, band_cycles(
                 L5_BAND, (FULL_RUN_DUMPS + 3) * 2 * BLOCK_SAMPLES), ok);
      if (!ok) return;
    end
    $display("tb_top: %0d of %0d channels overran in a hold of %0d epochs",
             held.size() - running.size(), held.size(), FULL_HOLD_EPOCHS[hold]);
    if (running.size() == 0) break;
  end
  stop_channels(running, 8'd3, ok);
  if (!ok) return;
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_STATUS), 32'h0, 32'h3);
  foreach (channel_list[k]) check_dump_sequence(k, 1'b1);
  $display("tb_top: at most %0d records waited in the dump ring of %0d slots", ring_peak_records,
           size / RECORD_BYTES);
  channel_test_end();
  dump_ring_log2 = DUMP_RING_LOG2;
endtask
