// ============================================================================
// top_channel_retire_order.svh : retirement order and the fresh order check
// ============================================================================

localparam int RETIRE_ORDER_CHANNELS = 6;
localparam int RETIRE_ORDER_LENGTH = 600;
localparam int RETIRE_ORDER_FIRST_TAG = 10;
localparam int RETIRE_ORDER_FAR = 40;
localparam int RETIRE_ORDER_RESTART_LEAD = 12;
localparam int RETIRE_ORDER_BYPASS = 3;

typedef struct {
  logic [3:0]  opcode;
  int          argument;
  int          epoch;
  logic [63:0] payload;
} retire_command_t;

// One command of every opcode but START and STOP, two of them for one
// epoch, at epochs from `first` on
function automatic void retire_commands(input int first, input logic [31:0] rate,
                                        output retire_command_t commands[$]);
  retire_command_t entry;

  commands.delete();
  entry = '{OPCODE_CODE_RATE, 0, first, {32'd0, rate}};
  commands.push_back(entry);
  entry = '{OPCODE_CODE_RATE, 0, first, {32'd0, rate - 32'd4096}};
  commands.push_back(entry);
  entry = '{OPCODE_CARRIER_RATE, 0, first + 1, {32'd0, $urandom}};
  commands.push_back(entry);
  entry = '{OPCODE_TAP_OFFSETS, 0, first + 1, {16'(400), 16'(120), 16'(-120), 16'(-400)}};
  commands.push_back(entry);
  entry = '{OPCODE_LOOP_MODE, RETIRE_ORDER_BYPASS, first + 2, 64'd0};
  commands.push_back(entry);
  entry = '{OPCODE_BANDWIDTH, 0, first + 2, 64'($urandom_range(15))};
  commands.push_back(entry);
  entry = '{OPCODE_SLEW, 0, first + 3, {32'd0, 32'(-700)}};
  commands.push_back(entry);
  entry = '{OPCODE_CARRIER_RATE, 0, first + RETIRE_ORDER_FAR, {32'd0, $urandom}};
  commands.push_back(entry);
endfunction

// Every tag from `first_tag` on has exactly one status record, STOPPED, after
// the stop record, and the records follow the tags in queue order.
function automatic void check_retire_order(input int channel, input int first_tag, input int count);
  int place[int];
  int stop_place = -1;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STOP && stop_place < 0) stop_place = k;
    if (record_kind(
            r
        ) != KIND_STATUS || record_tag(
            r
        ) < first_tag || record_tag(
            r
        ) >= first_tag + count) begin
      continue;
    end
    if (place.exists(record_tag(r))) begin
      fail($sformatf(
           "channel %0d: second status record for tag %0d, %s",
           channel,
           record_tag(
               r
           ),
           record_text(
               r
           )
           ));
    end
    place[record_tag(r)] = k;
    if (record_code(r) != STATUS_STOPPED) begin
      fail($sformatf("channel %0d: %s, STOPPED expected", channel, record_text(r)));
    end
  end
  for (int tag = first_tag; tag < first_tag + count; tag++) begin
    if (!place.exists(tag)) begin
      fail($sformatf("channel %0d: no status record for tag %0d", channel, tag));
    end else if (stop_place < 0 || place[tag] < stop_place) begin
      fail($sformatf("channel %0d: tag %0d retired before the stop record", channel, tag));
    end else if (tag > first_tag && place.exists(tag - 1) && place[tag] < place[tag-1]) begin
      fail($sformatf(
           "channel %0d: tag %0d retired before tag %0d, out of queue order", channel, tag, tag - 1
           ));
    end
  end
endfunction

task automatic expect_status(input int channel, input int tag, input int want, input string what);
  int status;
  bit ok;

  wait_status(channel, tag, 20000, status, ok);
  if (ok && status != want) begin
    fail($sformatf("channel %0d: %s: status %0d, %0d expected", channel, what, status, want));
  end
endtask

task automatic test_channel_retire_order();
  channel_words_t words;
  retire_command_t commands[RETIRE_ORDER_CHANNELS][$];
  logic [31:0] rate[RETIRE_ORDER_CHANNELS];
  int stop_epoch[RETIRE_ORDER_CHANNELS];
  int restart_epoch[RETIRE_ORDER_CHANNELS];
  int channel_list[$];
  int stop_group[$];
  int restart_group[$];
  logic [31:0] data;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < RETIRE_ORDER_CHANNELS; channel++) begin
    rate[channel] = fast_code_rate(L5_BAND);
    l5_channel_words(RETIRE_ORDER_LENGTH, rate[channel], words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 3, channel), 100 * channel, 8'd1,
             BAND_MIN_CHIPS[L5_BAND], rate[channel]);
    channel_list.push_back(channel);
    if (channel < RETIRE_ORDER_CHANNELS / 2) stop_group.push_back(channel);
    else restart_group.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
    wait_dumps(k, 2, band_cycles(
               L5_BAND, 3 * BLOCK_SAMPLES + 4 * epoch_samples(RETIRE_ORDER_LENGTH, rate[k])), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Commands queued behind a STOP, or waiting for a timebase restart
  // ==========================================================================

  foreach (channel_list[k]) begin
    // The restart group's commands lie beyond the epochs reached before
    // the restart.
    stop_epoch[k] = int'(epoch_bound(k)) + 2;
    if (k < RETIRE_ORDER_CHANNELS / 2) fw_push_okay(k, OPCODE_STOP, 8'd2, stop_epoch[k], 64'd0);
    else stop_epoch[k] += RETIRE_ORDER_RESTART_LEAD;
    retire_commands(stop_epoch[k] + 1, rate[k], commands[k]);
    for (int c = 0; c < commands[k].size(); c++) begin
      logic [1:0] resp;

      fw_push(k, commands[k][c].opcode, commands[k][c].argument, 8'(RETIRE_ORDER_FIRST_TAG + c),
              commands[k][c].epoch, commands[k][c].payload, resp);
      if (resp != RESP_OKAY) fail($sformatf("channel %0d: push %0d refused", k, c));
    end
  end
  u_axil.read(REG_CMD_LEVEL, data);
  $display("tb_top: %0d commands queued", data);

  foreach (stop_group[k]) begin
    wait_stop(stop_group[k], band_cycles(
              L5_BAND, 4 * epoch_samples(RETIRE_ORDER_LENGTH, rate[stop_group[k]])), ok);
    if (!ok) return;
    if (stop_reason[stop_group[k]] != STOP_COMMAND) begin
      fail($sformatf("channel %0d: stop reason %0d", stop_group[k], stop_reason[stop_group[k]]));
    end
  end
  channel_restart_timebase(restart_group, ok);
  if (!ok) return;
  u_axil.poll(REG_CMD_LEVEL, 32'h1FF, 32'h0, 400, data);
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) begin
    check_dump_sequence(k, 1'b1);
    check_retire_order(k, RETIRE_ORDER_FIRST_TAG, commands[k].size());
  end

  // ==========================================================================
  // The order check starts again with the next START
  // ==========================================================================

  // A command while idle is out of order. The new START names an epoch
  // below the old run's for half the channels and above every queued one
  // for the other half, and later commands are checked against it alone.
  foreach (channel_list[k]) begin
    logic [1:0] resp;

    fw_push_okay(k, OPCODE_CARRIER_RATE, 8'd30, stop_epoch[k] + 1, {32'd0, $urandom});
    restart_epoch[k] = (k < RETIRE_ORDER_CHANNELS / 2) ? 3 : stop_epoch[k] + RETIRE_ORDER_FAR + 10;
    fw_start(k, L5_BAND, future_start(L5_BAND, 3, 7 - k), restart_epoch[k], 8'd31,
             BAND_MIN_CHIPS[L5_BAND], rate[k]);
    fw_push(k, OPCODE_START, 0, 8'd32, restart_epoch[k], 64'(future_start(L5_BAND, 4, 0)), resp);
    fw_push_okay(k, OPCODE_CODE_RATE, 8'd33, restart_epoch[k] - 1, {32'd0, rate[k]});
    fw_push_okay(k, OPCODE_CARRIER_RATE, 8'd34, restart_epoch[k] + 4, {32'd0, $urandom});
    fw_push_okay(k, OPCODE_TAP_OFFSETS, 8'd35, restart_epoch[k] + 3, {
                 16'(300), 16'(90), 16'(-90), 16'(-300)});
    fw_push_okay(k, OPCODE_BANDWIDTH, 8'd36, restart_epoch[k] + 4, 64'd5);
  end
  foreach (channel_list[k]) begin
    expect_status(k, 30, STATUS_OUT_OF_ORDER, "command while idle");
    expect_status(k, 31, STATUS_APPLIED, "START after the stop");
    expect_status(k, 32, STATUS_NOT_IDLE, "second START");
    expect_status(k, 33, STATUS_OUT_OF_ORDER, "command below the new START's epoch");
    expect_status(k, 35, STATUS_OUT_OF_ORDER, "command below the epoch of the one before");
  end
  foreach (channel_list[k]) begin
    wait_status(k, 36, band_cycles(
                L5_BAND, 3 * BLOCK_SAMPLES + 7 * epoch_samples(RETIRE_ORDER_LENGTH, rate[k])),
                status, ok);
    if (!ok) return;
    expect_status(k, 34, STATUS_APPLIED, "command after the new START");
    expect_status(k, 36, STATUS_APPLIED, "command at the epoch of the one before");
  end
  stop_channels(channel_list, 8'd37, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) check_dump_sequence(k, 1'b1);
  u_axil.read_expect(REG_CMD_LEVEL, 32'h0, 32'h1FF);
  channel_test_end();
endtask
