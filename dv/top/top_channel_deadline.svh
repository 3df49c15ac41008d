// ============================================================================
// top_channel_deadline.svh : commands near and far from their epoch
// ============================================================================

localparam int DEADLINE_CHANNELS = 2;
localparam int DEADLINE_SETTLE_EPOCHS = 20;
localparam int DEADLINE_LENGTH = 520;
localparam int NEAR_PUSHES = 24;
localparam int FAR_PUSHES = 4;
localparam int NEAR_STOP_TRIES = 4;
localparam int AHEAD_SHOWN = 4;

// Epochs named so far, kept rising so that no push fails the order check
longint deadline_target[DEADLINE_CHANNELS];

function automatic longint rising_target(input int channel, input longint wanted);
  if (wanted < deadline_target[channel]) wanted = deadline_target[channel];
  deadline_target[channel] = wanted;
  return wanted;
endfunction

task automatic wait_next_dump(input int channel, input longint unsigned cycles, output bit ok);
  int unsigned count = dumps_received[channel];
  longint unsigned limit = u_watchdog.cycles + cycles;

  while (dumps_received[channel] == count && u_watchdog.cycles < limit) wait_core(16);
  ok = dumps_received[channel] != count;
  if (!ok) fail($sformatf("channel %0d: no new dump in %0d cycles", channel, cycles));
endtask

// Waits until the channel's ring records have been compared
task automatic wait_matched(input int channel);
  longint unsigned limit = u_watchdog.cycles + 4 * DRAIN_INTERVAL_CYCLES;

  while (hw_pending[channel].size() != 0 && u_watchdog.cycles < limit) wait_core(1);
endtask

// Bounds on epoch c, the epoch of the newest sample the channel had
// correlated when the push completed. The newest dump read from the ring
// ended before the push, so c is at least its epoch. epoch_bound counts
// every epoch the fed samples could hold, so c is below it.
function automatic void deadline_bounds(input int channel, output longint lower,
                                        output longint upper);
  lower = (last_dump_epoch[channel] >= 0) ? last_dump_epoch[channel] :
      longint'(plans[channel].first_epoch) - 1;
  upper = longint'(epoch_bound(channel)) - 1;
endfunction

// Status against the bounds: below c is late, c + 2 and beyond is applied
function automatic void check_deadline(input int channel, input logic [7:0] tag,
                                       input longint target, input longint lower,
                                       input longint upper, input int status);
  string where = $sformatf(
      "channel %0d: tag %0d for epoch %0d with c from %0d to %0d", channel, tag, target, lower,
      upper);

  if (status != STATUS_APPLIED && status != STATUS_LATE) begin
    fail($sformatf("%s: status %0d", where, status));
  end else if (target < lower && status != STATUS_LATE) begin
    fail($sformatf("%s: applied, although its epoch had begun", where));
  end else if (target >= upper + 2 && status != STATUS_APPLIED) begin
    fail($sformatf("%s: late, although it names c + 2 or later", where));
  end
endfunction

task automatic test_channel_deadline();
  channel_words_t words;
  logic [31:0] rate[DEADLINE_CHANNELS];
  int channel_list[$];
  int applied[AHEAD_SHOWN] = '{default: 0};
  int late[AHEAD_SHOWN] = '{default: 0};
  longint unsigned epoch_cycles;
  longint lower;
  longint upper;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < DEADLINE_CHANNELS; channel++) begin
    longint unsigned start = future_start(2, 3, $urandom_range(7));

    rate[channel] = fast_code_rate(2) - 32'h0100_0000;
    random_channel_words(2, DEADLINE_LENGTH, 1, rate[channel], CODE_WORDS_RANDOM, words);
    fw_configure(channel, words);

    // Slews can shorten an epoch to the sub-band minimum
    fw_start(channel, 2, start, 0, 8'd1, BAND_MIN_CHIPS[2], rate[channel] + 32'h0100_0000);
    deadline_target[channel] = 0;
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end
  epoch_cycles = band_cycles(2, epoch_samples(DEADLINE_LENGTH, rate[0]));

  // ==========================================================================
  // An epoch older than every checkpoint of the model is late
  // ==========================================================================

  foreach (channel_list[k]) begin
    wait_dumps(k, DEADLINE_SETTLE_EPOCHS, band_cycles(
               2, 3 * BLOCK_SAMPLES + (DEADLINE_SETTLE_EPOCHS + 2) * epoch_samples(
               DEADLINE_LENGTH, rate[k])), ok);
    if (!ok) return;
    fw_push_okay(k, OPCODE_CODE_RATE, 8'd2, 32'(rising_target(k, 1)), {32'd0, rate[k]});
    wait_status(k, 2, 4 * epoch_cycles, status, ok);
    if (!ok) return;
    if (status != STATUS_LATE)
      fail($sformatf("channel %0d: command for epoch 1: status %0d", k, status));
  end

  // ==========================================================================
  // One to three epochs past the newest dump, pushed as it arrives
  // ==========================================================================

  // The push follows the dump at once, so c is the epoch after the dump or
  // the one after that. An epoch the model has begun takes the model back
  // to its boundary. Half of the pushes are made with the dump still held
  // from the scoreboard, half once it has been compared, so that the
  // model's rerun meets a dump taken already.
  for (int push = 0; push < NEAR_PUSHES; push++) begin
    int channel = push % DEADLINE_CHANNELS;
    bit hold = (push / (3 * DEADLINE_CHANNELS)) % 2 == 0;
    logic [7:0] tag = 8'(16 + push);
    longint target;
    int ahead;
    logic [3:0] opcode;
    logic [63:0] payload;

    case (push % 4)
      0: begin
        opcode  = OPCODE_CODE_RATE;
        payload = {32'd0, rate[channel] + 32'($urandom_range(32'h00FF_FFFF))};
      end
      1: begin
        opcode  = OPCODE_CARRIER_RATE;
        payload = {32'd0, $urandom};
      end
      2: begin
        opcode  = OPCODE_TAP_OFFSETS;
        payload = {16'(384), 16'(96), 16'(-96), 16'(-384)};
      end
      default: begin
        opcode  = OPCODE_SLEW;
        payload = {32'd0, 32'($urandom_range(3 * 256)) - 32'(384)};
      end
    endcase

    if (!model_only) hold_matching[channel] = hold;
    wait_next_dump(channel, 2 * epoch_cycles, ok);
    if (!ok) return;
    if (!hold) wait_matched(channel);
    if (model_only) target = longint'(epoch_bound(channel)) + 2;
    else target = last_dump_epoch[channel] + 1 + (push / DEADLINE_CHANNELS) % 3;
    target = rising_target(channel, target);
    ahead = int'(target - last_dump_epoch[channel]);
    if (ahead >= AHEAD_SHOWN) ahead = AHEAD_SHOWN - 1;
    fw_push_okay(channel, opcode, tag, 32'(target), payload, 1'b1);
    deadline_bounds(channel, lower, upper);
    hold_matching[channel] = 1'b0;

    wait_status(channel, tag, 6 * epoch_cycles, status, ok);
    if (!ok) return;
    check_deadline(channel, tag, target, lower, upper, status);
    if (status == STATUS_APPLIED) applied[ahead]++;
    else if (status == STATUS_LATE) late[ahead]++;
  end
  for (int ahead = 1; ahead < AHEAD_SHOWN; ahead++) begin
    $display("tb_top: commands %0d%s epochs past the newest dump: %0d applied, %0d late", ahead,
             ahead == AHEAD_SHOWN - 1 ? " or more" : "", applied[ahead], late[ahead]);
  end

  // ==========================================================================
  // Two or more epochs ahead: never late
  // ==========================================================================

  for (int push = 0; push < FAR_PUSHES; push++) begin
    int channel = push % DEADLINE_CHANNELS;
    logic [7:0] tag = 8'(64 + push);
    longint target = rising_target(channel, longint'(epoch_bound(channel)) + 1);

    fw_push_okay(channel, OPCODE_CARRIER_RATE, tag, 32'(target), {32'd0, $urandom});
    deadline_bounds(channel, lower, upper);
    wait_status(channel, tag, 6 * epoch_cycles, status, ok);
    if (!ok) return;
    check_deadline(channel, tag, target, lower, upper, status);
  end

  // ==========================================================================
  // A STOP pushed as the dump before its epoch arrives
  // ==========================================================================

  // An applied STOP needs FINAL on a dump that may already be in the ring,
  // so the model checks the rerun against the dump it compared.
  foreach (channel_list[k]) begin
    bit stopped = 1'b0;

    for (int attempt = 0; attempt < NEAR_STOP_TRIES && !stopped; attempt++) begin
      logic [7:0] tag = 8'(80 + 8 * k + attempt);
      longint target;

      if (!model_only) hold_matching[k] = attempt % 2 == 0;
      wait_next_dump(k, 2 * epoch_cycles, ok);
      if (!ok) return;
      if (attempt % 2 != 0) wait_matched(k);
      target = (model_only || attempt == NEAR_STOP_TRIES - 1) ? longint'(epoch_bound(k)) + 2 :
          last_dump_epoch[k] + 1 + attempt % 2;
      target = rising_target(k, target);
      fw_push_okay(k, OPCODE_STOP, tag, 32'(target), 64'd0, 1'b1);
      deadline_bounds(k, lower, upper);
      hold_matching[k] = 1'b0;
      wait_status(k, tag, 6 * epoch_cycles, status, ok);
      if (!ok) return;
      check_deadline(k, tag, target, lower, upper, status);
      $display("tb_top: channel %0d: STOP for epoch %0d, %0d past the newest dump: status %0d", k,
               target, target - lower, status);
      stopped = status == STATUS_APPLIED;
    end
    wait_stop(k, 4 * epoch_cycles, ok);
    if (!ok) return;
    if (stop_reason[k] != STOP_COMMAND) begin
      fail($sformatf("channel %0d: stop reason %0d", k, stop_reason[k]));
    end
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) check_dump_sequence(k, 1'b1);
  channel_test_end();
endtask
