// ============================================================================
// top_queue_full.svh : a full command queue, refusals and retirement
// ============================================================================

localparam int FULL_QUEUE_CHANNELS = 8;
localparam int FULL_QUEUE_STOP_EPOCH = 6;
localparam int FULL_QUEUE_FAR_EPOCH = 1000;
localparam int FULL_QUEUE_REFUSED = 5;
localparam int FULL_QUEUE_FIRST_TAG = 10;
localparam int FULL_QUEUE_REFUSED_TAG = 200;

// Status records of one tag of a channel
function automatic int unsigned status_records(input int channel, input int tag);
  int unsigned count = 0;

  for (int k = 0; k < received[channel].size(); k++) begin
    if (record_kind(received[channel][k]) == KIND_STATUS &&
        record_tag(received[channel][k]) == tag) begin
      count++;
    end
  end
  return count;
endfunction

task automatic test_queue_full();
  channel_words_t words;
  logic [31:0] rate = fast_code_rate(L5_BAND);
  int stop_group[$];
  int restart_group[$];
  int queued_tags[FULL_QUEUE_CHANNELS][$];
  int accepted = 0;
  logic [31:0] level;
  logic [31:0] refused_before;
  logic [31:0] data;
  logic [1:0] resp;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Channels: half stop by command, half by a timebase restart
  // ==========================================================================

  for (int channel = 0; channel < FULL_QUEUE_CHANNELS; channel++) begin
    l5_channel_words(600, rate, words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 3, channel), 0, 8'd1, BAND_MIN_CHIPS[L5_BAND],
             rate);
    if (channel % 2 == 0) begin
      fw_push_okay(channel, OPCODE_STOP, 8'd2, FULL_QUEUE_STOP_EPOCH, 64'd0);
      queued_tags[channel].push_back(2);
      accepted++;
      stop_group.push_back(channel);
    end else begin
      restart_group.push_back(channel);
    end
  end

  // ==========================================================================
  // Fill the queue
  // ==========================================================================

  // The commands name epochs that the channels never reach, so each stays
  // queued until its channel stops.
  u_axil.read(REG_CMD_REFUSED, refused_before);
  resp = RESP_OKAY;
  for (int push = 0; resp == RESP_OKAY && push < COMMAND_QUEUE_DEPTH; push++) begin
    int channel = push % FULL_QUEUE_CHANNELS;
    int tag = FULL_QUEUE_FIRST_TAG + push / FULL_QUEUE_CHANNELS;

    fw_push(channel, (push % 3 == 0) ? OPCODE_CARRIER_RATE : OPCODE_CODE_RATE, 0, 8'(tag),
            FULL_QUEUE_FAR_EPOCH + push, {32'd0, rate}, resp);
    if (resp == RESP_OKAY) begin
      queued_tags[channel].push_back(tag);
      accepted++;
    end
  end
  u_axil.read(REG_CMD_LEVEL, level);
  $display("tb_top: queue full after %0d commands, CMD_LEVEL %0d, model %0d", accepted, level,
           kgm_chan_queue_level());
  if (accepted != COMMAND_QUEUE_DEPTH || resp != RESP_SLVERR || level != COMMAND_QUEUE_DEPTH) begin
    fail($sformatf(
         "%0d commands queued before the first refusal, CMD_LEVEL %0d, expected %0d",
         accepted,
         level,
         COMMAND_QUEUE_DEPTH
         ));
  end

  // Refused pushes, and one refused for a clear strobe, which is not counted
  for (int push = 1; push < FULL_QUEUE_REFUSED; push++) begin
    fw_push(push % FULL_QUEUE_CHANNELS, OPCODE_CODE_RATE, 0, 8'(FULL_QUEUE_REFUSED_TAG + push),
            FULL_QUEUE_FAR_EPOCH + COMMAND_QUEUE_DEPTH + push, {32'd0, rate}, resp);
    if (resp != RESP_SLVERR) fail($sformatf("push %0d to a full queue: response %0d", push, resp));
  end
  u_axil.write(REG_CMD_WORD0, {8'(FULL_QUEUE_REFUSED_TAG), 9'd0, 7'd1, 4'd0, OPCODE_CODE_RATE});
  u_axil.write(REG_CMD_WORD3, 32'h0, 4'b0111, RESP_SLVERR);
  u_axil.read_expect(REG_CMD_REFUSED, refused_before + FULL_QUEUE_REFUSED);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_CMD_REFUSED, 32'(1) << INT_CMD_REFUSED);
  u_axil.read_expect(REG_CMD_LEVEL, COMMAND_QUEUE_DEPTH);

  // ==========================================================================
  // Retirement by STOP
  // ==========================================================================

  foreach (stop_group[k]) begin
    wait_stop(stop_group[k], band_cycles(L5_BAND, 20 * BLOCK_SAMPLES), ok);
    if (!ok) return;
    if (stop_reason[stop_group[k]] != STOP_COMMAND) begin
      fail($sformatf("channel %0d: stop reason %0d", stop_group[k], stop_reason[stop_group[k]]));
    end
  end
  level = COMMAND_QUEUE_DEPTH;
  foreach (stop_group[k]) level -= queued_tags[stop_group[k]].size();
  u_axil.poll(REG_CMD_LEVEL, 32'h1FF, level, 400, data);

  // The freed entries take pushes again
  fw_push_okay(restart_group[0], OPCODE_CARRIER_RATE, 8'(FULL_QUEUE_REFUSED_TAG), 32'(
               FULL_QUEUE_FAR_EPOCH + 2 * COMMAND_QUEUE_DEPTH), {32'd0, $urandom});
  queued_tags[restart_group[0]].push_back(FULL_QUEUE_REFUSED_TAG);

  // ==========================================================================
  // Retirement by a timebase restart
  // ==========================================================================

  channel_restart_timebase(restart_group, ok);
  if (!ok) return;
  u_axil.poll(REG_CMD_LEVEL, 32'h1FF, 32'h0, 400, data);
  wait_core(4 * DRAIN_INTERVAL_CYCLES);

  // One status record for every accepted command, after the stop record,
  // and none for a refused push
  for (int channel = 0; channel < FULL_QUEUE_CHANNELS; channel++) begin
    bit stop_seen = 1'b0;

    for (int k = 0; k < queued_tags[channel].size(); k++) begin
      int tag = queued_tags[channel][k];
      int unsigned count = status_records(channel, tag);
      int code = status_of[channel].exists(tag) ? status_of[channel][tag] : -1;
      int want = (tag == 2) ? STATUS_APPLIED : STATUS_STOPPED;

      if (count != 1 || code != want) begin
        fail($sformatf(
             "channel %0d tag %0d: %0d status records, last %0d, expected one of %0d",
             channel,
             tag,
             count,
             code,
             want
             ));
      end
    end
    for (int push = 1; push < FULL_QUEUE_REFUSED; push++) begin
      if (push % FULL_QUEUE_CHANNELS == channel &&
          status_records(channel, FULL_QUEUE_REFUSED_TAG + push) != 0) begin
        fail($sformatf("channel %0d: a status record for a refused push", channel));
      end
    end
    for (int k = 0; k < received[channel].size(); k++) begin
      record_t r = received[channel][k];

      if (record_kind(r) == KIND_STOP) stop_seen = 1'b1;
      if (record_kind(r) == KIND_STATUS && record_code(r) == STATUS_STOPPED && !stop_seen) begin
        fail($sformatf("channel %0d: %s before the stop record", channel, record_text(r)));
      end
    end
    check_dump_sequence(channel, 1'b1);
  end

  // ==========================================================================
  // Restart with lower epochs in the new timebase
  // ==========================================================================

  foreach (restart_group[k]) begin
    int channel = restart_group[k];

    fw_start(channel, L5_BAND, future_start(L5_BAND, 3, channel), 0, 8'd3, BAND_MIN_CHIPS[L5_BAND],
             rate);
    fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'd4, 3, {32'd0, $urandom});
  end
  foreach (restart_group[k]) begin
    wait_status(restart_group[k], 4, band_cycles(L5_BAND, 12 * BLOCK_SAMPLES), status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) begin
      fail($sformatf("channel %0d: command after the restart: status %0d", restart_group[k], status
           ));
    end
  end
  stop_channels(restart_group, 8'd5, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (restart_group[k]) check_dump_sequence(restart_group[k], 1'b1);
  channel_test_end();
endtask
