// ============================================================================
// top_channel_queue_retire.svh : retirement on stop, restart and a full queue
// ============================================================================

localparam int RETIRE_CHANNELS = 8;
localparam int RETIRE_QUEUED = 4;
localparam int FILL_FIRST_CHANNEL = 20;
localparam int FILL_CHANNELS = 2;
localparam int FILL_STOP_EPOCH = 4;

// Status records of a tag since the START
function automatic void count_statuses(input int channel, input int tag, output int count,
                                       output bit after_stop);
  bit stop_seen = 1'b0;

  count = 0;
  after_stop = 1'b1;
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STOP) stop_seen = 1'b1;
    if (record_kind(r) == KIND_STATUS && record_tag(r) == tag) begin
      count++;
      if (!stop_seen) after_stop = 1'b0;
    end
  end
endfunction

task automatic check_retired(input int channel, input int first_tag, input int last_tag);
  for (int tag = first_tag; tag <= last_tag; tag++) begin
    int count;
    bit after_stop;

    count_statuses(channel, tag, count, after_stop);
    if (count != 1 || status_of[channel][tag] != STATUS_STOPPED || !after_stop) begin
      fail($sformatf(
           "channel %0d tag %0d: %0d status records, last %0d, after the stop record %0b",
           channel,
           tag,
           count,
           status_of[channel].exists(
               tag
           ) ? status_of[channel][tag] : -1,
           after_stop
           ));
    end
  end
endtask

task automatic test_channel_queue_retire();
  channel_words_t words;
  logic [31:0] rate;
  logic [31:0] data;
  logic [31:0] refused;
  logic [1:0] resp;
  int channel_list[$];
  int fill_list[$];
  int accepted;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  rate = fast_code_rate(2);

  // ==========================================================================
  // Stops with commands queued behind them
  // ==========================================================================

  for (int channel = 0; channel < RETIRE_CHANNELS; channel++) begin
    random_channel_words(2, 512, 1, rate, CODE_WORDS_RANDOM, words);
    fw_configure(channel, words);
    fw_start(channel, 2, future_start(2, 3, channel), 50, 8'd1, 512, rate);
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
    // The start lies three blocks ahead and the first epoch can be lengthened
    wait_dumps(k, 2, band_cycles(2, 3 * BLOCK_SAMPLES + 4 * epoch_samples(512, rate)), ok);
    if (!ok) return;
  end
  foreach (channel_list[k]) begin
    longint unsigned stop_epoch = epoch_bound(k) + 2;

    fw_push_okay(k, OPCODE_STOP, 8'd2, 32'(stop_epoch), 64'd0);
    fw_push_okay(k, OPCODE_CODE_RATE, 8'd3, 32'(stop_epoch + 1), {32'd0, rate});
    fw_push_okay(k, OPCODE_CARRIER_RATE, 8'd4, 32'(stop_epoch + 1), {32'd0, $urandom});
    fw_push_okay(k, OPCODE_TAP_OFFSETS, 8'd5, 32'(stop_epoch + 2), {
                 16'(300), 16'(100), 16'(-100), 16'(-300)});
    fw_push_okay(k, OPCODE_SLEW, 8'd6, 32'(stop_epoch + 30), {32'd0, 32'(-5000)});
  end
  foreach (channel_list[k]) begin
    wait_stop(k, band_cycles(2, 6 * epoch_samples(512, rate)), ok);
    if (!ok) return;
  end
  foreach (channel_list[k]) begin
    wait_status(k, 2 + RETIRE_QUEUED, 20000, status, ok);
    if (!ok) return;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) begin
    check_dump_sequence(k, 1'b1);
    check_retired(k, 3, 2 + RETIRE_QUEUED);
  end

  // ==========================================================================
  // Restart with lower epochs than before the stop
  // ==========================================================================

  foreach (channel_list[k]) begin
    fw_start(k, 2, future_start(2, 3, 7 - k), 0, 8'd1, 512, rate);
    fw_push_okay(k, OPCODE_CARRIER_RATE, 8'd8, 3, {32'd0, $urandom});
  end
  foreach (channel_list[k]) begin
    wait_status(k, 8, band_cycles(2, 3 * BLOCK_SAMPLES + 5 * epoch_samples(512, rate)), status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("channel %0d: command after the restart: status %0d", k, status));
  end
  stop_channels(channel_list, 8'd7, ok);
  if (!ok) return;
  foreach (channel_list[k]) check_dump_sequence(k, 1'b1);
  u_axil.poll(REG_CMD_LEVEL, 32'h1FF, 32'h0, 200, data);

  // ==========================================================================
  // A full queue
  // ==========================================================================

  // Two channels start well ahead and stop at their fifth epoch. Every
  // command behind the STOP stays queued until then.
  u_axil.read(REG_CMD_REFUSED, refused);
  for (int k = 0; k < FILL_CHANNELS; k++) begin
    int channel = FILL_FIRST_CHANNEL + k;

    random_channel_words(2, 512, 1, rate, CODE_WORDS_RANDOM, words);
    fw_configure(channel, words);
    fw_start(channel, 2, future_start(2, 40, k), 0, 8'd0, 512, rate);
    fw_push_okay(channel, OPCODE_STOP, 8'd1, FILL_STOP_EPOCH, 64'd0);
    fill_list.push_back(channel);
  end
  accepted = FILL_CHANNELS;
  resp = RESP_OKAY;
  for (int push = 0; resp == RESP_OKAY && push < COMMAND_QUEUE_DEPTH; push++) begin
    int channel = FILL_FIRST_CHANNEL + push % FILL_CHANNELS;

    fw_push(channel, OPCODE_CODE_RATE, 0, 8'(2 + push / FILL_CHANNELS),
            FILL_STOP_EPOCH + 1 + push / FILL_CHANNELS, {32'd0, rate}, resp);
    if (resp == RESP_OKAY) accepted++;
  end
  u_axil.read(REG_CMD_LEVEL, data);
  $display("tb_top: queue full after %0d commands, CMD_LEVEL %0d, model %0d", accepted, data,
           kgm_chan_queue_level());
  if (accepted != COMMAND_QUEUE_DEPTH || resp != RESP_SLVERR) begin
    fail($sformatf(
         "%0d commands accepted before the first refusal, expected %0d",
         accepted,
         COMMAND_QUEUE_DEPTH
         ));
  end
  if (data != COMMAND_QUEUE_DEPTH || kgm_chan_queue_level() != COMMAND_QUEUE_DEPTH) begin
    fail($sformatf(
         "CMD_LEVEL %0d and model level %0d with a full queue", data, kgm_chan_queue_level()));
  end
  u_axil.read_expect(REG_CMD_REFUSED, refused + 1);

  // Each queued command ends in one STOPPED status after the stop record
  foreach (fill_list[k]) begin
    wait_stop(fill_list[k], band_cycles(2, 48 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  u_axil.poll(REG_CMD_LEVEL, 32'h1FF, 32'h0, 400, data);
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  foreach (fill_list[k]) begin
    int channel = fill_list[k];

    check_dump_sequence(channel, 1'b1);
    if (!status_of[channel].exists(1) || status_of[channel][1] != STATUS_APPLIED) begin
      fail($sformatf("channel %0d: STOP not applied", channel));
    end
    check_retired(channel, 2, 1 + COMMAND_QUEUE_DEPTH / FILL_CHANNELS - 1);
  end
  channel_test_end();
endtask
