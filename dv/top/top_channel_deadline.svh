// ============================================================================
// top_channel_deadline.svh : commands near and far from their epoch
// ============================================================================

localparam int DEADLINE_CHANNELS = 2;
localparam int DEADLINE_SETTLE_EPOCHS = 20;
localparam int NEAR_PUSHES = 12;
localparam int FAR_PUSHES = 4;

task automatic wait_next_dump(input int channel, input longint unsigned cycles, output bit ok);
  int unsigned count = dumps_received[channel];
  longint unsigned limit = u_watchdog.cycles + cycles;

  while (dumps_received[channel] == count && u_watchdog.cycles < limit) wait_core(16);
  ok = dumps_received[channel] != count;
  if (!ok) fail($sformatf("channel %0d: no new dump in %0d cycles", channel, cycles));
endtask

task automatic test_channel_deadline();
  channel_words_t words;
  logic [31:0] rate[DEADLINE_CHANNELS];
  int channel_list[$];
  int applied = 0;
  int late = 0;
  longint unsigned epoch_cycles;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < DEADLINE_CHANNELS; channel++) begin
    longint unsigned start = future_start(2, 3, $urandom_range(7));

    rate[channel] = fast_code_rate(2) - 32'h0100_0000;
    random_channel_words(2, 520, 1, rate[channel], CODE_WORDS_RANDOM, words);
    fw_configure(channel, words);
    fw_start(channel, 2, start, 0, 8'd1, 520, rate[channel] + 32'h0100_0000);
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end
  epoch_cycles = band_cycles(2, epoch_samples(520, rate[0]));

  // ==========================================================================
  // An epoch older than every checkpoint of the model is late
  // ==========================================================================

  foreach (channel_list[k]) begin
    wait_dumps(k, DEADLINE_SETTLE_EPOCHS, band_cycles(
               2, (DEADLINE_SETTLE_EPOCHS + 2) * epoch_samples(520, rate[k])), ok);
    if (!ok) return;
    fw_push_okay(k, OPCODE_CODE_RATE, 8'd2, 1, {32'd0, rate[k]});
    wait_status(k, 2, 4 * epoch_cycles, status, ok);
    if (!ok) return;
    if (status != STATUS_LATE)
      fail($sformatf("channel %0d: command for epoch 1: status %0d", k, status));
  end

  // ==========================================================================
  // Epoch c or c + 1: either outcome, reported to the model
  // ==========================================================================

  // The channel's records are held while the push is made, so the model can
  // still go back to the boundary of the epoch after the newest dump.
  for (int push = 0; push < NEAR_PUSHES; push++) begin
    int channel = push % DEADLINE_CHANNELS;
    logic [7:0] tag = 8'(16 + push);
    longint unsigned target;
    logic [3:0] opcode;
    logic [63:0] payload;

    case (push % 3)
      0: begin
        opcode  = OPCODE_CODE_RATE;
        payload = {32'd0, rate[channel] + 32'($urandom_range(32'h00FF_FFFF))};
      end
      1: begin
        opcode  = OPCODE_CARRIER_RATE;
        payload = {32'd0, $urandom};
      end
      default: begin
        opcode  = OPCODE_TAP_OFFSETS;
        payload = {16'(384), 16'(96), 16'(-96), 16'(-384)};
      end
    endcase

    if (!model_only) hold_matching[channel] = 1'b1;
    wait_next_dump(channel, 2 * epoch_cycles, ok);
    if (!ok) return;
    if (model_only) target = epoch_bound(channel) + 2;
    else target = longint'(last_dump_epoch[channel]) + 1 + (push / DEADLINE_CHANNELS) % 2;
    fw_push_okay(channel, opcode, tag, 32'(target), payload, 1'b1);
    hold_matching[channel] = 1'b0;

    wait_status(channel, tag, 4 * epoch_cycles, status, ok);
    if (!ok) return;
    if (status == STATUS_APPLIED) applied++;
    else if (status == STATUS_LATE) late++;
    else fail($sformatf("channel %0d: near command of tag %0d: status %0d", channel, tag, status));
  end
  $display(
      "tb_top: %0d commands for the epoch after the newest dump or the one after that: %0d applied, %0d late",
      NEAR_PUSHES, applied, late);

  // ==========================================================================
  // Two or more epochs ahead: never late
  // ==========================================================================

  for (int push = 0; push < FAR_PUSHES; push++) begin
    int channel = push % DEADLINE_CHANNELS;
    logic [7:0] tag = 8'(64 + push);

    fw_push_okay(channel, OPCODE_CARRIER_RATE, tag, 32'(epoch_bound(channel) + 2), {32'd0, $urandom
                 });
    wait_status(channel, tag, 6 * epoch_cycles, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) begin
      fail($sformatf("channel %0d: command two epochs ahead: status %0d", channel, status));
    end
  end

  stop_channels(channel_list, 8'd100, ok);
  if (!ok) return;
  foreach (channel_list[k]) check_dump_sequence(k, 1'b1);
  channel_test_end();
endtask
