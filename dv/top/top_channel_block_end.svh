// ============================================================================
// top_channel_block_end.svh : epochs that end on the last sample of a block
// ============================================================================

localparam int BLOCK_END_ROUNDS = 12;
localparam int BLOCK_END_QUALIFIED_MIN = 6;

// Newest complete block of a sub-band, low 32 bits
task automatic fw_ring_newest(input int band, output logic [31:0] block);
  u_axil.read(REG_RING_NEWEST + 16'(4 * band), block);
endtask

task automatic test_channel_block_end();
  int bands[BANDS] = '{0, 1, 2};
  int lengths[BANDS] = '{512, 256, 512};
  channel_words_t words;
  int channel_list[$];
  int qualified = 0;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // One channel per sub-band, 1,024 samples an epoch from a block start
  // ==========================================================================

  // At the largest code rate, the minimum epoch takes exactly one block, so
  // every epoch ends on the last sample of a block.
  foreach (bands[k]) begin
    int band = bands[k];
    longint unsigned start = ((feed_newest[band] / BLOCK_SAMPLES) + 3) * BLOCK_SAMPLES;

    random_channel_words(band, lengths[k], 1, BAND_MAX_CODE_RATE[band], CODE_WORDS_RANDOM, words);
    words[CH_START_FRACTION] = 32'h0;
    words[CH_START_CHIP][31:24] = 8'd0;
    words[CH_START_CHIP][13:0] = 14'd0;
    fw_configure(k, words);
    fw_start(k, band, start, 0, 8'd1, lengths[k], BAND_MAX_CODE_RATE[band]);
    channel_list.push_back(k);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) fail($sformatf("START of channel %0d: status %0d", k, status));
    wait_dumps(k, 2, band_cycles(bands[k], 4 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // A command for c + 2 pushed while the newest block ends epoch c
  // ==========================================================================

  // Epoch d ends on the last sample of block k. The test takes it that a
  // channel reads a block only once it is complete, so while block k is
  // still the newest complete one after the push, c is at most d and the
  // command for d + 2 must be applied. The push comes at a random delay
  // after block k completes, to meet the engine before and after it has
  // taken that block. Rounds in which block k + 1 completed before the read
  // after the push prove nothing and are only counted.
  for (int round = 0; round < BLOCK_END_ROUNDS; round++) begin
    foreach (channel_list[k]) begin
      int band = bands[k];
      longint unsigned block_cycles = longint'(BLOCK_SAMPLES * BAND_DECIMATION[band]) *
          ADC_PERIOD_PS / CORE_PERIOD_PS;
      logic [7:0] tag = 8'(16 + round);
      logic [31:0] previous;
      logic [31:0] newest;
      logic [31:0] after;
      longint unsigned target;
      logic [3:0] opcode;
      logic [63:0] payload;
      bit exact;

      case (round % 3)
        0: begin
          opcode  = OPCODE_CARRIER_RATE;
          payload = {32'd0, $urandom};
        end
        1: begin
          opcode  = OPCODE_TAP_OFFSETS;
          payload = {16'(256), 16'(64), 16'(-64), 16'(-256)};
        end
        default: begin
          opcode  = OPCODE_CODE_RATE;
          payload = {32'd0, BAND_MAX_CODE_RATE[band]};
        end
      endcase

      // Next block completion
      fw_ring_newest(band, previous);
      newest = previous;
      while (newest == previous) fw_ring_newest(band, newest);
      wait_core($urandom_range(block_cycles / 2));

      target = longint'(newest) - plans[k].start / BLOCK_SAMPLES + 2;
      fw_push_okay(k, opcode, tag, 32'(target), payload);
      fw_ring_newest(band, after);
      exact = after == newest;
      if (exact) qualified++;

      wait_status(k, tag, band_cycles(band, 4 * BLOCK_SAMPLES), status, ok);
      if (!ok) begin
        logic [31:0] level;

        u_axil.read(REG_CMD_LEVEL, level);
        fail($sformatf(
             "channel %0d: command for epoch %0d = c + 2 pushed with block %0d newest (last of epoch %0d): no status by the dump of epoch %0d, CMD_LEVEL %0d",
             k,
             target,
             newest,
             target - 2,
             last_dump_epoch[k],
             level
             ));
        return;
      end
      if (status != STATUS_APPLIED && (exact || status != STATUS_LATE)) begin
        fail($sformatf(
             "channel %0d: command for epoch %0d = c + 2 pushed with block %0d newest (last of epoch %0d), %0d after the push: status %0d",
             k,
             target,
             newest,
             target - 2,
             after,
             status
             ));
      end
    end
  end
  $display("tb_top: %0d of %0d pushes made while the block ending epoch c was the newest",
           qualified, BLOCK_END_ROUNDS * BANDS);
  if (qualified < BLOCK_END_QUALIFIED_MIN) begin
    fail($sformatf("only %0d pushes met the channel at the end of a block", qualified));
  end

  // ==========================================================================
  // Epochs
  // ==========================================================================

  stop_channels(channel_list, 8'd100, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) begin
    check_dump_sequence(k, 1'b1);
    for (int r = 0; r < received[k].size(); r++) begin
      record_t dump = received[k][r];

      if (record_kind(dump) != KIND_DUMP) continue;
      if (dump_last_sample(dump) % BLOCK_SAMPLES != BLOCK_SAMPLES - 1 ||
          dump_count(dump) != BLOCK_SAMPLES) begin
        fail($sformatf("channel %0d: %s does not end a block", k, record_text(dump)));
      end
    end
  end
  channel_test_end();
endtask
