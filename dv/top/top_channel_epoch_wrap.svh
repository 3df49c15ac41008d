// ============================================================================
// top_channel_epoch_wrap.svh : commands across the 2^32 epoch wrap
// ============================================================================

localparam int WRAP_CHANNELS = 3;
localparam int WRAP_LENGTH = 512;
localparam logic [31:0] WRAP_RATE = 32'h8000_0000;
localparam logic [31:0] WRAP_NEW_RATE = 32'h7000_0000;
localparam logic [31:0] WRAP_FIRST_EPOCH[WRAP_CHANNELS] = '{
    32'hFFFF_FFFE, 32'hFFFF_FFFE, 32'hFFFF_FFFF
};
localparam int WRAP_EPOCHS_WATCHED = 8;

// Status of a tag that must come within `epochs` epochs, and be one of two codes
task automatic expect_wrap_status(input int channel, input int tag, input int first, input int second,
                                  input int epochs);
  int status;
  bit ok;

  wait_status(channel, tag, band_cycles(L5_BAND, epochs * BLOCK_SAMPLES), status, ok);
  if (ok && status != first && status != second) begin
    fail($sformatf("channel %0d: tag %0d ended with status %0d, expected %0d or %0d", channel, tag,
                   status, first, second));
  end
endtask

// Every epoch lasts 1,024 samples at the largest code rate. Channel 0
// gets a rate for the epoch in progress just before the wrap, channel 1
// gets commands for both sides of the wrap before its start, and channel 2
// starts on the last epoch number.
task automatic test_channel_epoch_wrap();
  channel_words_t words;
  int channel_list[$];
  logic [31:0] epoch;
  logic [31:0] state;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < WRAP_CHANNELS; channel++) begin
    l5_channel_words(WRAP_LENGTH, WRAP_RATE, words);
    words[CH_START_CHIP][13:0] = 14'd0;
    words[CH_START_CHIP][31:24] = 8'd0;
    words[CH_START_FRACTION] = 32'h0;
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 2, 3 * channel), WRAP_FIRST_EPOCH[channel],
             8'd1, BAND_MIN_CHIPS[L5_BAND], WRAP_RATE);
    channel_list.push_back(channel);
  end

  // ==========================================================================
  // Commands pushed before the start
  // ==========================================================================

  fw_push_okay(1, OPCODE_CODE_RATE, 8'd2, 32'hFFFF_FFFF, {32'd0, WRAP_NEW_RATE});
  fw_push_okay(1, OPCODE_CARRIER_RATE, 8'd3, 32'h0, {32'd0, $urandom});
  fw_push_okay(1, OPCODE_STOP, 8'd5, 32'h2, 64'd0);
  fw_push_okay(2, OPCODE_CARRIER_RATE, 8'd2, 32'h0, {32'd0, $urandom});
  fw_push_okay(2, OPCODE_CODE_RATE, 8'd3, 32'h1, {32'd0, WRAP_NEW_RATE});

  // ==========================================================================
  // Rate for the epoch in progress, then commands past the wrap
  // ==========================================================================

  wait_dumps(0, 1, band_cycles(L5_BAND, 4 * BLOCK_SAMPLES), ok);
  if (!ok) return;
  fw_push_okay(0, OPCODE_CODE_RATE, 8'd2, 32'hFFFF_FFFF, {32'd0, WRAP_NEW_RATE});
  fw_push_okay(0, OPCODE_CARRIER_RATE, 8'd3, 32'h1, {32'd0, $urandom});
  $display("tb_top: channel 0: rate for epoch 0xFFFFFFFF pushed after the dump of epoch 0x%08h",
           last_dump_epoch[0]);
  expect_wrap_status(0, 2, STATUS_APPLIED, STATUS_LATE, WRAP_EPOCHS_WATCHED);
  expect_wrap_status(0, 3, STATUS_APPLIED, STATUS_APPLIED, WRAP_EPOCHS_WATCHED);

  wait_dumps(0, 3, band_cycles(L5_BAND, WRAP_EPOCHS_WATCHED * BLOCK_SAMPLES), ok);
  if (!ok) return;
  // epoch_bound is past the epoch in progress, and one more keeps the
  // commands clear of the c + 1 case, which may come back LATE
  epoch = 32'(epoch_bound(0) + 1);
  fw_push_okay(0, OPCODE_CODE_RATE, 8'd4, epoch, {32'd0, WRAP_RATE});
  fw_push_okay(0, OPCODE_STOP, 8'd5, epoch + 32'd2, 64'd0);
  $display("tb_top: channel 0: rate for epoch %0d and stop at epoch %0d pushed after the wrap",
           epoch, epoch + 32'd2);
  epoch = 32'(epoch_bound(2) + 1);
  fw_push_okay(2, OPCODE_STOP, 8'd5, epoch, 64'd0);

  // ==========================================================================
  // Outcomes
  // ==========================================================================

  for (int channel = 0; channel < WRAP_CHANNELS; channel++) begin
    for (int tag = 2; tag <= 5; tag++) begin
      if (channel == 0 ? tag <= 3 : tag == 4) continue;
      expect_wrap_status(channel, tag, STATUS_APPLIED, STATUS_APPLIED, WRAP_EPOCHS_WATCHED);
    end
  end
  foreach (channel_list[k]) begin
    int channel = channel_list[k];

    wait_stop(channel, band_cycles(L5_BAND, WRAP_EPOCHS_WATCHED * BLOCK_SAMPLES), ok);
    if (!ok) return;
    if (stop_reason[channel] != STOP_COMMAND) begin
      fail($sformatf("channel %0d: stop reason %0d, COMMAND expected", channel, stop_reason[channel]
           ));
    end
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  foreach (channel_list[k]) begin
    int channel = channel_list[k];

    check_dump_sequence(channel, 1'b1);
    $display("tb_top: channel %0d: %0d dumps, the last of epoch 0x%08h", channel,
             dumps_received[channel], last_dump_epoch[channel]);
    if (dumps_received[channel] == 0 || longint'(last_dump_epoch[channel]) >= 64'hFFFF_FFFE) begin
      fail($sformatf("channel %0d: no dump after the wrap", channel));
    end
    u_axil.write(REG_CH_SELECT, 32'(channel));
    u_axil.write(REG_CH_WORD, 32'(CH_STATE));
    u_axil.read(REG_CH_DATA, state);
    if (state[0] || state[3:1] != 3'(STOP_COMMAND)) begin
      fail($sformatf("channel %0d: CH_STATE 0x%08h after its stop", channel, state));
    end
  end
  u_axil.read_expect(REG_CMD_LEVEL, 32'h0, 32'h1FF);
  channel_test_end();
endtask
