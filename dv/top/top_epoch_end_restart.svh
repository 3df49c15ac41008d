// ============================================================================
// top_epoch_end_restart.svh : restarts after epochs that end a block
// ============================================================================

localparam int EPOCH_END_CHANNELS = 16;
localparam int EPOCH_END_SPLIT_CHANNELS = 8;
localparam logic [31:0] EPOCH_END_RATE = 32'h8000_0000;
localparam int EPOCH_END_BLOCK_CHIPS = 512;
localparam int EPOCH_END_SPLIT_CHIPS = 585;
// n0 this far into a block makes the third 1,170-sample epoch end a block
localparam int EPOCH_END_SPLIT_PHASE = 586;
localparam logic [31:0] EPOCH_END_WRAP_EPOCH = 32'hFFFF_FFFE;
localparam int EPOCH_END_DUMPS_READ = 4;
localparam int EPOCH_END_OFFSETS[8] = '{0, 80, 250, 600, 1100, 2000, 5000, 10000};
localparam int EPOCH_END_SPLIT_OFFSETS[3] = '{40, 3000, 8000};
localparam int EPOCH_END_STOP_CYCLES = 40000;

// Primary length of each channel's latest START. At 0.5 chip a sample an
// epoch is exactly twice that many samples.
int epoch_end_chips[NUM_CHANNELS];

// LFSR codes, start chip 0 and fraction 0, one period an epoch
function automatic void epoch_end_words(input int length, output channel_words_t words);
  l5_channel_words(length, EPOCH_END_RATE, words);
  words[CH_START_CHIP] = 32'h0;
  words[CH_START_FRACTION] = 32'h0;
endfunction

task automatic epoch_end_start(input int channel, input int length, input longint unsigned start,
                               input logic [31:0] epoch, input logic [7:0] tag);
  channel_words_t words;

  epoch_end_words(length, words);
  fw_configure(channel, words);
  epoch_end_chips[channel] = length;
  fw_start(channel, L5_BAND, start, epoch, tag, BAND_MIN_CHIPS[L5_BAND], EPOCH_END_RATE);
endtask

// First sample of the epoch `epoch` on the channel's fixed grid
function automatic longint unsigned epoch_end_first(input int channel, input logic [31:0] epoch);
  logic [31:0] index = epoch - 32'(plans[channel].first_epoch);

  return plans[channel].start + longint'(index) * longint'(2 * epoch_end_chips[channel]);
endfunction

// One stop record after the dumps, naming the epoch after the newest dump
// and a next sample inside that epoch: its first sample, or a block's
// first sample within it. The dumps cover every sample from n0 to the
// first sample of that epoch.
function automatic void check_epoch_end_stop(input int channel, input int reason,
                                             input string what);
  channel_plan_t plan = plans[channel];
  longint unsigned epoch_length = 2 * epoch_end_chips[channel];
  logic [31:0] due_epoch = 32'(plan.first_epoch);
  longint unsigned total = 0;
  longint unsigned first;
  longint unsigned next;
  logic [31:0] index;
  int stops = 0;
  record_t stop;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STOP) begin
      stop = r;
      stops++;
    end else if (record_kind(r) == KIND_DUMP) begin
      if (stops != 0) fail($sformatf("channel %0d, %s: %s after the stop record", channel, what,
                                     record_text(r)));
      due_epoch = 32'(record_epoch(r)) + 32'd1;
      total += dump_count(r);
    end
  end
  if (stops != 1) begin
    fail($sformatf("channel %0d, %s: %0d stop records", channel, what, stops));
    return;
  end
  if (record_code(stop) != reason) begin
    fail($sformatf("channel %0d, %s: %s, reason %0d expected", channel, what, record_text(stop),
                   reason));
    return;
  end

  index = 32'(record_epoch(stop)) - 32'(plan.first_epoch);
  first = epoch_end_first(channel, 32'(record_epoch(stop)));
  next  = stop_next_sample(stop);
  if (32'(record_epoch(stop)) != due_epoch) begin
    fail($sformatf("channel %0d, %s: %s, where the newest dump makes epoch %0d the one in progress",
                   channel, what, record_text(stop), due_epoch));
  end

  // The due-epoch check has failed for an epoch before e0
  if ($signed(index) < 0) return;
  if (next < first || next >= first + epoch_length ||
      (next != first && next % BLOCK_SAMPLES != 0)) begin
    fail($sformatf(
         "channel %0d, %s: %s, but epoch %0d holds samples %0d to %0d, so the next sample is %0d or a block start after it",
         channel,
         what,
         record_text(stop),
         record_epoch(stop),
         first,
         first + epoch_length - 1,
         first
         ));
  end
  if (total != first - plan.start) begin
    fail($sformatf(
         "channel %0d, %s: dump sample counts add up to %0d, %0d samples from n0 %0d to the first sample of epoch %0d",
         channel,
         what,
         total,
         first - plan.start,
         plan.start,
         record_epoch(stop)
         ));
  end
endfunction

// Restart by ENABLE, every channel's TIMEBASE stop checked against the
// grid and the channel model, then the models take the new timebase
task automatic epoch_end_restart(input int channels[$], input string what, output bit ok);
  ok = 1'b1;
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  feed_running = 1'b0;
  fw_open_timebase(timebase_count, 1'b0);
  foreach (channels[k]) begin
    wait_stop(channels[k], EPOCH_END_STOP_CYCLES, ok);
    if (!ok) return;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channels[k]) begin
    check_epoch_end_stop(channels[k], STOP_TIMEBASE, what);
    match_channel(channels[k]);
    check_dump_sequence(channels[k], 1'b1);
  end
  kgm_chan_timebase();
  feed_from(timebase_count);
  while (!feed_have[L5_BAND]) wait_core(16);
endtask

// Every epoch of the first part is one block, from a block start, so every
// epoch ends on a block's last sample. Each trial reads four dumps of each
// channel, waits for a block to complete and restarts at a swept offset
// after it. The second part runs 1,170-sample epochs whose third ends on
// a block's last sample, and restarts after that block completes.
task automatic test_epoch_end_restart();
  int count = (NUM_CHANNELS < EPOCH_END_CHANNELS) ? NUM_CHANNELS : EPOCH_END_CHANNELS;
  int channel_list[$];
  int split_list[$];
  logic [31:0] block;
  logic [31:0] newest;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  for (int channel = 0; channel < count; channel++) channel_list.push_back(channel);
  for (int channel = 0; channel < EPOCH_END_SPLIT_CHANNELS; channel++) split_list.push_back(channel);

  // ==========================================================================
  // Epochs of one block
  // ==========================================================================

  foreach (EPOCH_END_OFFSETS[trial]) begin
    int offset = EPOCH_END_OFFSETS[trial];
    longint unsigned start = (feed_newest[L5_BAND] / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES;
    string what = $sformatf("restart %0d cycles after a block completed", offset);

    foreach (channel_list[k]) begin
      logic [31:0] epoch = (trial == 0 && k == 0) ? EPOCH_END_WRAP_EPOCH : $urandom;

      epoch_end_start(channel_list[k], EPOCH_END_BLOCK_CHIPS, start, epoch, 8'(1 + trial));
    end
    foreach (channel_list[k]) begin
      wait_dumps(channel_list[k], EPOCH_END_DUMPS_READ,
                 band_cycles(L5_BAND, (EPOCH_END_DUMPS_READ + 4) * BLOCK_SAMPLES), ok);
      if (!ok) return;
    end

    // Block completion, offset, restart
    fw_ring_newest(L5_BAND, block);
    newest = block;
    while (newest == block) fw_ring_newest(L5_BAND, newest);
    wait_core(offset);
    epoch_end_restart(channel_list, what, ok);
    if (!ok) return;
    $display("tb_top: %s (block %0d), channel 0 from epoch 0x%08h: %s", what, newest,
             plans[0].first_epoch, record_text(received[0][$]));
  end

  // ==========================================================================
  // Epochs of 1,170 samples, the third ending a block
  // ==========================================================================

  foreach (EPOCH_END_SPLIT_OFFSETS[trial]) begin
    int offset = EPOCH_END_SPLIT_OFFSETS[trial];
    longint unsigned start = (feed_newest[L5_BAND] / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES +
        EPOCH_END_SPLIT_PHASE;
    logic [31:0] end_block = 32'((start + 3 * 2 * EPOCH_END_SPLIT_CHIPS - 1) / BLOCK_SAMPLES);
    string what = $sformatf("restart %0d cycles after the block ending the third epoch", offset);

    foreach (split_list[k]) begin
      epoch_end_start(split_list[k], EPOCH_END_SPLIT_CHIPS, start, $urandom, 8'(100 + trial));
    end

    // Completion of the block that ends the third epoch, offset, restart
    fw_ring_newest(L5_BAND, newest);
    while ($signed(newest - end_block) < 0) fw_ring_newest(L5_BAND, newest);
    wait_core(offset);
    epoch_end_restart(split_list, what, ok);
    if (!ok) return;
    $display("tb_top: %s (block %0d), n0 %0d: %s", what, end_block, start,
             record_text(received[0][$]));
  end

  $display("tb_top: %0d restarts in %0d core cycles", $size(EPOCH_END_OFFSETS) +
           $size(EPOCH_END_SPLIT_OFFSETS), u_watchdog.cycles);
  channel_test_end();
endtask
