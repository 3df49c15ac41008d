// ============================================================================
// top_channel_near_commands.svh : commands for the model's current or next epoch
// ============================================================================

localparam int NEAR_CHANNELS = 2;
localparam int NEAR_LENGTH = 512;
localparam int NEAR_BAND = 2;
localparam int NEAR_RING_LOG2 = 8;
localparam int NEAR_ROUNDS = 4;
localparam int NEAR_ARRIVED = 16;
localparam int NEAR_BLOCK_MARGIN = 256;
localparam int NEAR_STALL_EPOCHS = 4;
localparam int NEAR_LAG_BLOCKS_MAX = 5;
localparam int NEAR_OFFSET[NEAR_CHANNELS] = '{64, 200};

// Epochs of exactly one block at 0.5 chip a sample, so every boundary falls
// at the same block offset. The channel model takes each sample as it
// reaches the ADC, ahead of the engines, which wait for whole blocks. A
// command is pushed in two ways:
//   - "next": for epoch x just after the first samples of x - 1 reached the
//     model, while their block is still being written, so the model has
//     begun x - 1 and no engine has,
//   - "current": for the epoch the model is in, while the dump ring is held
//     and the engines are stalled at least two epochs behind it.
// Either way the command names c + 2 or later, so it must be APPLIED, and
// the model has to take back the epochs it made since the boundary.
function automatic longint unsigned near_boundary(input longint unsigned start,
                                                  input longint unsigned epoch);
  return start + epoch * BLOCK_SAMPLES;
endfunction

function automatic longint unsigned near_model_epoch(input longint unsigned start);
  longint unsigned newest = feed_newest[NEAR_BAND];

  return (newest < start) ? 0 : (newest - start) / BLOCK_SAMPLES;
endfunction

function automatic logic [63:0] near_payload(input logic [3:0] opcode);
  case (opcode)
    OPCODE_CARRIER_RATE: return {32'd0, $urandom};
    OPCODE_TAP_OFFSETS:
    return {16'(128 + $urandom_range(256)), 16'(64), 16'(-64), 16'(-128 - $urandom_range(256))};
    default: return {32'd0, BAND_MAX_CODE_RATE[NEAR_BAND]};
  endcase
endfunction

task automatic test_channel_near_commands();
  channel_words_t words;
  longint unsigned first[NEAR_CHANNELS];
  int channel_list[$];
  int applied[2] = '{0, 0};
  int late[2] = '{0, 0};
  string way[2] = '{"next", "current"};
  logic [3:0] opcodes[3] = '{OPCODE_CARRIER_RATE, OPCODE_TAP_OFFSETS, OPCODE_CODE_RATE};
  logic [7:0] tag[NEAR_CHANNELS] = '{8'd2, 8'd2};
  int unsigned named[NEAR_CHANNELS];
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  dump_ring_log2 = NEAR_RING_LOG2;
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < NEAR_CHANNELS; channel++) begin
    longint unsigned start = (((feed_newest[NEAR_BAND] >> 10) + 3) << 10) + NEAR_OFFSET[channel];

    random_channel_words(NEAR_BAND, NEAR_LENGTH, 1, BAND_MAX_CODE_RATE[NEAR_BAND],
                         CODE_WORDS_RANDOM, words);
    words[CH_START_CHIP] = {8'd0, 1'b0, 7'($urandom_range(words[CH_SECONDARY][7:0] - 1)), 16'd0};
    words[CH_START_FRACTION] = 32'h0;
    fw_configure(channel, words);
    fw_start(channel, NEAR_BAND, start, 0, 8'd1, BAND_MIN_CHIPS[NEAR_BAND],
             BAND_MAX_CODE_RATE[NEAR_BAND]);
    first[channel] = start;
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end

  for (int round = 0; round < 2 * NEAR_ROUNDS; round++) begin
    int kind = round % 2;

    // ========================================================================
    // Pushes of one round, both channels before either status
    // ========================================================================

    if (kind == 0) begin
      int unsigned x = 32'(near_model_epoch(first[0]) + 2);

      foreach (channel_list[k]) begin
        longint unsigned boundary = near_boundary(first[k], x - 1);
        longint unsigned newest;

        named[k] = x;
        while (feed_newest[NEAR_BAND] < boundary + NEAR_ARRIVED) wait_core(4);
        fw_push_okay(k, opcodes[(round/2+k)%3], tag[k], x, near_payload(opcodes[(round/2+k)%3]),
                     1'b1);
        newest = feed_newest[NEAR_BAND];
        if ((newest >> 10) != (boundary >> 10) ||
            (boundary | (BLOCK_SAMPLES - 1)) - newest < NEAR_BLOCK_MARGIN) begin
          fail($sformatf(
               "channel %0d: push for epoch %0d done with sample %0d fed, too near the end of the block of sample %0d",
               k,
               x,
               newest,
               boundary
               ));
        end
      end
    end else begin
      logic [31:0] newest_dump[NEAR_CHANNELS];

      // Both channels stall once the held ring and the queues behind it
      // are full, which CH_EPOCH shows by standing still for an epoch.
      drain_paused = 1'b1;
      for (int wait_epochs = 0; wait_epochs < 2 * NEAR_STALL_EPOCHS; wait_epochs++) begin
        bit moving = 1'b0;

        foreach (channel_list[k]) begin
          logic [31:0] epoch;

          fw_read_channel_word(k, 33, epoch);
          if (wait_epochs == 0 || epoch != newest_dump[k]) moving = 1'b1;
          newest_dump[k] = epoch;
        end
        if (!moving) break;
        wait_core(band_cycles(NEAR_BAND, BLOCK_SAMPLES) - band_cycles(NEAR_BAND, 0));
      end
      foreach (channel_list[k]) begin
        logic [31:0] again;

        fw_read_channel_word(k, 33, again);
        if (again != newest_dump[k])
          fail($sformatf("channel %0d: not stalled with the dump ring held", k));
        named[k] = newest_dump[k] + 3;
        if (near_model_epoch(first[k]) > named[k]) named[k] = near_model_epoch(first[k]);
        while (near_model_epoch(first[k]) < named[k]) wait_core(4);
        if (feed_newest[NEAR_BAND] - near_boundary(
                first[k], newest_dump[k] + 1
            ) > NEAR_LAG_BLOCKS_MAX * BLOCK_SAMPLES) begin
          fail($sformatf("channel %0d: the model is too far ahead of the stalled channel", k));
        end
        fw_push_okay(k, opcodes[(round/2+k)%3], tag[k], named[k], near_payload(
                     opcodes[(round/2+k)%3]), 1'b1);
        $display(
            "tb_top: channel %0d: CH_EPOCH %0d with the ring held, command for epoch %0d, the model at sample %0d of it",
            k, newest_dump[k], named[k], feed_newest[NEAR_BAND] - near_boundary(first[k], named[k]
            ));
      end
      drain_paused = 1'b0;
    end

    // ========================================================================
    // Statuses
    // ========================================================================

    foreach (channel_list[k]) begin
      wait_status(k, tag[k], band_cycles(NEAR_BAND, 8 * BLOCK_SAMPLES), status, ok);
      if (!ok) return;
      if (status == STATUS_APPLIED) applied[kind]++;
      else late[kind]++;
      if (status != STATUS_APPLIED) begin
        fail($sformatf(
             "channel %0d: %s command of tag %0d for epoch %0d came back with status %0d",
             k,
             way[kind],
             tag[k],
             named[k],
             status
             ));
      end
      tag[k]++;
    end
  end

  // A STOP pushed in the same way as a "next" command
  begin
    int unsigned x = 32'(near_model_epoch(first[0]) + 2);

    foreach (channel_list[k]) begin
      while (feed_newest[NEAR_BAND] < near_boundary(first[k], x - 1) + NEAR_ARRIVED) wait_core(4);
      fw_push_okay(k, OPCODE_STOP, tag[k], x, 64'd0, 1'b1);
      named[k] = x;
    end
    foreach (channel_list[k]) begin
      wait_status(k, tag[k], band_cycles(NEAR_BAND, 8 * BLOCK_SAMPLES), status, ok);
      if (!ok) return;
      if (status != STATUS_APPLIED) fail($sformatf("channel %0d: STOP status %0d", k, status));
      wait_stop(k, band_cycles(NEAR_BAND, 4 * BLOCK_SAMPLES), ok);
      if (!ok) return;
      if (stop_reason[k] != STOP_COMMAND)
        fail($sformatf("channel %0d: stop reason %0d", k, stop_reason[k]));
    end
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Checks
  // ==========================================================================

  foreach (channel_list[k]) begin
    check_dump_sequence(k, 1'b1);
    for (int epoch = 0; epoch < named[k]; epoch++) begin
      record_t r = dump_of(k, epoch);

      if (record_kind(r) != KIND_DUMP) begin
        fail($sformatf("channel %0d: no dump of epoch %0d", k, epoch));
      end else if (dump_last_sample(r) + 1 != near_boundary(first[k], epoch + 1)) begin
        fail($sformatf(
             "channel %0d: %s, expected to end at sample %0d",
             k,
             record_text(
                 r
             ),
             near_boundary(
                 first[k], epoch + 1
             ) - 1
             ));
      end
    end
  end
  for (int kind = 0; kind < 2; kind++) begin
    $display("tb_top: %s commands: %0d APPLIED, %0d LATE", way[kind], applied[kind], late[kind]);
  end
  if (applied[0] == 0 || applied[1] == 0) fail("a kind of near command was never APPLIED");
  channel_test_end();
endtask
