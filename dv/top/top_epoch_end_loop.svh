// ============================================================================
// top_epoch_end_loop.svh : closed loops on epochs that end a block
// ============================================================================

localparam int EPOCH_LOOP_FIXED_ENTRY = 11;
localparam int EPOCH_LOOP_DLL_ENTRY = 12;
localparam logic [31:0] EPOCH_LOOP_RATE = 32'h8000_0000;
localparam logic [31:0] EPOCH_LOOP_WRAP_EPOCH = 32'hFFFF_FFFA;
localparam int EPOCH_LOOP_SPLIT_CHIPS = 585;
// n0 this far into a block makes the third 1,170-sample epoch end a block
localparam int EPOCH_LOOP_SPLIT_PHASE = 586;
localparam int EPOCH_LOOP_SPLIT_BLOCKS[2] = '{8, 2};
// Tong step of -128 chips on 512-chip epochs: each dismissal lengthens its
// epoch to 1,280 samples, and every fourth one puts the grid back on blocks
localparam logic [15:0] EPOCH_LOOP_TONG_STEP = 16'h8000;
localparam int EPOCH_LOOP_TONG_EPOCH = 1280;
localparam int EPOCH_LOOP_COMMAND_AFTER = 3;
localparam int EPOCH_LOOP_STOP_CYCLES = 40000;
localparam int EPOCH_LOOP_OFFSET_MIN = 3000;
localparam int EPOCH_LOOP_OFFSET_MAX = 9000;
localparam logic [7:0] EPOCH_LOOP_STOP_TAG = 8'd200;

// Roles
localparam int ROLE_BLOCK = 0;
localparam int ROLE_DOUBLE = 1;
localparam int ROLE_SPLIT = 2;
localparam int ROLE_TONG_STEP = 3;
localparam int ROLE_TONG_DETECT = 4;
localparam int ROLE_PLAIN = 5;
localparam int ROLE_PLAIN_TONG = 6;

// Rate commands: none, two carrier rates on x and x + 1, two code rates on
// x and x + 2, carrier on x and code on x + 1, both on x + 1
localparam int COMMANDS_NONE = 0;
localparam int COMMANDS_CARRIER = 1;
localparam int COMMANDS_CODE = 2;
localparam int COMMANDS_STAGGER = 3;
localparam int COMMANDS_BOTH = 4;

localparam int EPOCH_LOOP_CHANNELS = 13;
localparam int EPOCH_LOOP_ROLE[EPOCH_LOOP_CHANNELS] = '{
    ROLE_BLOCK,
    ROLE_BLOCK,
    ROLE_BLOCK,
    ROLE_BLOCK,
    ROLE_TONG_STEP,
    ROLE_TONG_DETECT,
    ROLE_DOUBLE,
    ROLE_DOUBLE,
    ROLE_SPLIT,
    ROLE_SPLIT,
    ROLE_PLAIN,
    ROLE_PLAIN,
    ROLE_PLAIN_TONG
};
localparam int EPOCH_LOOP_COMMANDS[EPOCH_LOOP_CHANNELS] = '{
    COMMANDS_NONE,
    COMMANDS_CARRIER,
    COMMANDS_CODE,
    COMMANDS_STAGGER,
    COMMANDS_NONE,
    COMMANDS_NONE,
    COMMANDS_NONE,
    COMMANDS_NONE,
    COMMANDS_NONE,
    COMMANDS_BOTH,
    COMMANDS_NONE,
    COMMANDS_STAGGER,
    COMMANDS_NONE
};
localparam bit EPOCH_LOOP_BUMP[EPOCH_LOOP_CHANNELS] = '{0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 1, 0};

// Longest epoch of each channel, 0 where the loop moves the code rate or
// a bump slews it
int epoch_loop_longest[NUM_CHANNELS];
logic [7:0] epoch_loop_tag[NUM_CHANNELS];
int unsigned epoch_loop_command_epoch[NUM_CHANNELS];

// Figures over both runs
int epoch_loop_block_ends = 0;
int epoch_loop_block_end_loops = 0;
int epoch_loop_block_end_slews = 0;
int epoch_loop_slews = 0;
int epoch_loop_bump_slews = 0;
int epoch_loop_drops = 0;

typedef struct {
  int          channel;
  int unsigned epoch;
} epoch_loop_meeting_t;

epoch_loop_meeting_t epoch_loop_meetings[$];

// ============================================================================
// Channels
// ============================================================================

function automatic bit epoch_loop_fixed(input int channel);
  return EPOCH_LOOP_ROLE[channel] != ROLE_PLAIN && EPOCH_LOOP_ROLE[channel] != ROLE_PLAIN_TONG;
endfunction

// Words of a channel in its role. Fixed-grid channels run at 0.5 chip a
// sample from chip 0, with no aiding and a bandwidth entry without DLL
// gains, so that the loop keeps the code rate at its start value.
function automatic void epoch_loop_words(input int channel, output channel_words_t words,
                                         output int epoch_length);
  int role = EPOCH_LOOP_ROLE[channel];
  int length = 512;
  int periods = 1;
  int mode = LOOP_TRACKING;
  logic [31:0] rate = EPOCH_LOOP_RATE;

  case (role)
    ROLE_DOUBLE: begin
      length  = EPOCH_LOOP_BUMP[channel] ? 1024 : 512;
      periods = EPOCH_LOOP_BUMP[channel] ? 1 : 2;
    end
    ROLE_SPLIT: length = EPOCH_LOOP_SPLIT_CHIPS;
    ROLE_TONG_STEP, ROLE_TONG_DETECT: mode = LOOP_TONG;
    ROLE_PLAIN, ROLE_PLAIN_TONG: begin
      length = BAND_MIN_CHIPS[LOOP_BAND] + $urandom_range(200);
      rate   = 32'h4CCC_CCCC + 32'($urandom_range(32'h2E00_0000));
      if (role == ROLE_PLAIN_TONG) mode = LOOP_TONG;
    end
    default: ;
  endcase

  random_channel_words(LOOP_BAND, length, periods, rate, CODE_WORDS_RANDOM, words);
  words[CH_CTRL][8:7] = 2'(mode);
  words[CH_CTRL][23:16] =
      8'(epoch_loop_fixed(channel) ? EPOCH_LOOP_FIXED_ENTRY : EPOCH_LOOP_DLL_ENTRY);
  words[LOOP_CH_BUMP] = EPOCH_LOOP_BUMP[channel] ? 32'd1 : 32'd0;
  if (epoch_loop_fixed(channel)) begin
    words[CH_START_CHIP] = 32'h0;
    words[CH_START_FRACTION] = 32'h0;
    words[LOOP_CH_AIDING] = 32'h0;
  end else begin
    words[LOOP_CH_AIDING] = $urandom_range(32'h0100_0000);
  end

  // Tong: always dismissed with a backward step, detected at once, or
  // dismissed on noise with a short random step
  case (role)
    ROLE_TONG_STEP: begin
      words[LOOP_CH_TONG] = {EPOCH_LOOP_TONG_STEP, 8'd255, 8'd1};
      words[LOOP_CH_THRESHOLD] = 32'hFFFF_FFFF;
    end
    ROLE_TONG_DETECT: begin
      words[LOOP_CH_TONG] = {16'd0, 8'd4, 8'd1};
      words[LOOP_CH_THRESHOLD] = 32'h0;
    end
    ROLE_PLAIN_TONG: begin
      words[LOOP_CH_TONG] = {16'($urandom_range(512, 64)), 8'd6, 8'd2};
      words[LOOP_CH_THRESHOLD] = 32'hFFFF_FFFF;
    end
    default: ;
  endcase

  case (role)
    ROLE_BLOCK, ROLE_TONG_DETECT: epoch_length = 1024;
    ROLE_DOUBLE: epoch_length = EPOCH_LOOP_BUMP[channel] ? 0 : 2048;
    ROLE_SPLIT: epoch_length = 2 * EPOCH_LOOP_SPLIT_CHIPS;
    ROLE_TONG_STEP: epoch_length = EPOCH_LOOP_TONG_EPOCH;
    default: epoch_length = 0;
  endcase
endfunction

// Starts every channel: fixed-grid ones at the block start `start`, split
// ones `split_blocks` blocks later plus the split phase, plain ones on a
// random lane
task automatic epoch_loop_start_all(input longint unsigned start, input int split_blocks,
                                    input bit wrap);
  for (int channel = 0; channel < EPOCH_LOOP_CHANNELS; channel++) begin
    channel_words_t words;
    longint unsigned n0 = start;
    logic [31:0] epoch = (wrap && channel == 0) ? EPOCH_LOOP_WRAP_EPOCH : $urandom;
    int length;

    epoch_loop_words(channel, words, length);
    if (EPOCH_LOOP_ROLE[channel] == ROLE_SPLIT)
      n0 = start + longint'(split_blocks * BLOCK_SAMPLES + EPOCH_LOOP_SPLIT_PHASE);
    else if (!epoch_loop_fixed(channel)) n0 = start + longint'($urandom_range(BLOCK_SAMPLES - 1));
    epoch_loop_longest[channel] = length;
    epoch_loop_tag[channel] = 8'd2;
    loop_start(channel, words, n0, epoch, BAND_MIN_CHIPS[LOOP_BAND]);
    plans[channel].longest_epoch_samples = (length != 0) ? 2 * length :
        2 * epoch_samples(longint'(words[CH_CODE][13:0]) + 8, words[CH_START_CODE_RATE]);
  end
endtask

// Rate commands of a channel from epoch x on
task automatic epoch_loop_commands(input int channel, input int unsigned x);
  logic [31:0] code = epoch_loop_fixed(
      channel
  ) ? EPOCH_LOOP_RATE : 32'h4CCC_CCCC + 32'($urandom_range(
      32'h2E00_0000
  ));
  int offsets[$];
  logic [3:0] opcodes[$];

  case (EPOCH_LOOP_COMMANDS[channel])
    COMMANDS_CARRIER: begin
      offsets = '{0, 1};
      opcodes = '{OPCODE_CARRIER_RATE, OPCODE_CARRIER_RATE};
    end
    COMMANDS_CODE: begin
      offsets = '{0, 2};
      opcodes = '{OPCODE_CODE_RATE, OPCODE_CODE_RATE};
    end
    COMMANDS_STAGGER: begin
      offsets = '{0, 1};
      opcodes = '{OPCODE_CARRIER_RATE, OPCODE_CODE_RATE};
    end
    COMMANDS_BOTH: begin
      offsets = '{1, 1};
      opcodes = '{OPCODE_CARRIER_RATE, OPCODE_CODE_RATE};
    end
    default: return;
  endcase

  foreach (offsets[k]) begin
    logic [31:0] value = (opcodes[k] == OPCODE_CODE_RATE) ? code : 32'($signed(
        32'($urandom_range(32'h1000_0000))
    ) - 32'sh0800_0000);

    loop_push(channel, opcodes[k], 0, epoch_loop_tag[channel], x + 32'(offsets[k]), {32'd0, value});
    epoch_loop_tag[channel]++;
    epoch_loop_meetings.push_back('{channel, x + 32'(offsets[k])});
  end
  epoch_loop_command_epoch[channel] = x;
endtask

// Commands of the channels that take them once they have a few dumps; the
// split channel with commands took its own at the START
task automatic epoch_loop_push_commands(output bit ok);
  ok = 1'b1;
  for (int channel = 0; channel < EPOCH_LOOP_CHANNELS; channel++) begin
    if (EPOCH_LOOP_COMMANDS[channel] == COMMANDS_NONE || EPOCH_LOOP_ROLE[channel] == ROLE_SPLIT)
      continue;
    wait_dumps(channel, EPOCH_LOOP_COMMAND_AFTER, band_cycles(
               LOOP_BAND, (EPOCH_LOOP_COMMAND_AFTER + 4) * 2 * BLOCK_SAMPLES), ok);
    if (!ok) return;
    epoch_loop_commands(channel, loop_safe_epoch(channel));
  end
endtask

// ============================================================================
// Checks
// ============================================================================

// One stop record after the dumps, naming the epoch after the newest dump.
// The dumps cover every sample from n0 to the first sample of that epoch. A
// STOP leaves the next sample there. A restart leaves it there or on a
// block start inside the epoch, below its longest length where that is known.
function automatic void check_epoch_loop_stop(input int channel, input int reason,
                                              input string what);
  channel_plan_t plan = plans[channel];
  logic [31:0] due_epoch = 32'(plan.first_epoch);
  longint unsigned first = plan.start;
  longint unsigned total = 0;
  longint unsigned next;
  int stops = 0;
  record_t stop;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STOP) begin
      stop = r;
      stops++;
    end else if (record_kind(r) == KIND_DUMP) begin
      if (stops != 0)
        fail($sformatf("channel %0d, %s: %s after the stop record", channel, what, record_text(r)));
      due_epoch = 32'(record_epoch(r)) + 32'd1;
      first = dump_last_sample(r) + 1;
      total += dump_count(r);
    end
  end
  if (stops != 1) begin
    fail($sformatf("channel %0d, %s: %0d stop records", channel, what, stops));
    return;
  end
  if (record_code(stop) != reason) begin
    fail($sformatf(
         "channel %0d, %s: %s, reason %0d expected", channel, what, record_text(stop), reason));
    return;
  end
  if (32'(record_epoch(stop)) != due_epoch) begin
    fail($sformatf(
         "channel %0d, %s: %s, where the newest dump makes epoch %0d the one in progress",
         channel,
         what,
         record_text(
             stop
         ),
         due_epoch
         ));
  end
  if (total != first - plan.start) begin
    fail($sformatf(
         "channel %0d, %s: dump sample counts add up to %0d, %0d samples from n0 %0d to sample %0d",
         channel,
         what,
         total,
         first - plan.start,
         plan.start,
         first
         ));
  end

  next = stop_next_sample(stop);
  if (reason == STOP_COMMAND) begin
    if (next != first) begin
      fail($sformatf(
           "channel %0d, %s: %s, where epoch %0d begins at sample %0d",
           channel,
           what,
           record_text(
               stop
           ),
           due_epoch,
           first
           ));
    end
  end else if (next < first || (next != first && next % BLOCK_SAMPLES != 0) ||
               (epoch_loop_longest[channel] != 0 &&
                next >= first + longint'(epoch_loop_longest[channel]))) begin
    fail($sformatf(
         "channel %0d, %s: %s, but epoch %0d begins at sample %0d, so the next sample is %0d or a block start inside the epoch",
         channel,
         what,
         record_text(
             stop
         ),
         due_epoch,
         first,
         first
         ));
  end
endfunction

// Epochs ending on a block's last sample, and what the loop gave the next.
// A rate command at y drops the loop rate of its type for y + 1 when the
// dump of y - 1 gave one.
function automatic void epoch_loop_tally(input int channel);
  record_t dumps[$];

  for (int m = epoch_loop_meetings.size() - 1; m >= 0; m--) begin
    int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
    longint prompt;
    int unsigned code_rate;

    if (epoch_loop_meetings[m].channel != channel) continue;
    if (kgl_dump_figures(
            channel,
            epoch_loop_meetings[m].epoch - 1,
            mode,
            phase,
            dll,
            prompt,
            rates,
            carrier_rate,
            code_rate,
            slew_valid,
            slew
        ) != 0 && rates != 0)
      epoch_loop_drops++;
    epoch_loop_meetings.delete(m);
  end

  loop_dumps(channel, dumps);
  foreach (dumps[d]) begin
    bit block_end = (dump_last_sample(dumps[d]) + 1) % BLOCK_SAMPLES == 0;

    if (dump_flags(dumps[d]).slew) begin
      epoch_loop_slews++;
      if (EPOCH_LOOP_BUMP[channel]) epoch_loop_bump_slews++;
    end
    if (!block_end) continue;
    epoch_loop_block_ends++;
    if (d + 1 < dumps.size()) begin
      if (dump_flags(dumps[d+1]).loop) epoch_loop_block_end_loops++;
      if (dump_flags(dumps[d+1]).slew) epoch_loop_block_end_slews++;
    end
  end
endfunction

// Restart by ENABLE, every channel's TIMEBASE stop checked, then the models
// take the new timebase
task automatic epoch_loop_restart(input string what, output bit ok);
  ok = 1'b1;
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  feed_running = 1'b0;
  fw_open_timebase(timebase_count, 1'b0);
  for (int channel = 0; channel < EPOCH_LOOP_CHANNELS; channel++) begin
    wait_stop(channel, EPOCH_LOOP_STOP_CYCLES, ok);
    if (!ok) return;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  for (int channel = 0; channel < EPOCH_LOOP_CHANNELS; channel++) begin
    match_channel(channel);
    check_epoch_loop_stop(channel, STOP_TIMEBASE, what);
    check_dump_sequence(channel, 1'b1);
    epoch_loop_tally(channel);
  end
  kgm_chan_timebase();
  feed_from(timebase_count);
  while (!feed_have[LOOP_BAND]) wait_core(16);
endtask

// ============================================================================
// Test
// ============================================================================

// Fixed-grid channels end epochs on block ends again and again (1,024 and
// 2,048 samples), or once (1,170 samples), next to channels whose loops move
// the code rate. The first run ends in a restart a few thousand cycles after
// the block that ends the split channels' third epoch completes. The second
// run ends in STOPs, those of the split channels at their third epoch end.
task automatic test_epoch_end_loop();
  channel_words_t words;
  loop_gains_t gains;
  bw_entry_t entry;
  int channel_list[$];
  longint unsigned start;
  logic [31:0] end_block;
  logic [31:0] newest;
  int offset = $urandom_range(EPOCH_LOOP_OFFSET_MAX, EPOCH_LOOP_OFFSET_MIN);
  string what;
  bit ok;

  build_sky();
  choose_sample_settings();
  loop_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // Entries without and with DLL gains
  gains = loop_plain_design(0.01, 0.005, 0.0);
  fw_bw_entry(EPOCH_LOOP_FIXED_ENTRY, loop_entry(gains, 1024.0));
  gains = loop_plain_design(0.01, 0.005, 0.005);
  entry = loop_entry(gains, 1300.0);
  entry[4] = loop_word(0.0005 * 4294967296.0 / 1300.0);
  entry[6] = loop_word(0.0002 * 4294967296.0 / 1300.0);
  fw_bw_entry(EPOCH_LOOP_DLL_ENTRY, entry);
  for (int channel = 0; channel < EPOCH_LOOP_CHANNELS; channel++) channel_list.push_back(channel);

  // ==========================================================================
  // First run, ended by a restart
  // ==========================================================================

  start = (feed_newest[LOOP_BAND] / BLOCK_SAMPLES + 3) * BLOCK_SAMPLES;
  end_block = 32'(start / BLOCK_SAMPLES) + 32'(EPOCH_LOOP_SPLIT_BLOCKS[0] + 3);
  epoch_loop_start_all(start, EPOCH_LOOP_SPLIT_BLOCKS[0], 1'b1);
  foreach (channel_list[k]) begin
    if (EPOCH_LOOP_ROLE[k] == ROLE_SPLIT) epoch_loop_commands(k, plans[k].first_epoch);
  end
  epoch_loop_push_commands(ok);
  if (!ok) return;

  // Completion of the block that ends the third split epoch, offset, restart
  fw_ring_newest(LOOP_BAND, newest);
  while ($signed(
      newest - end_block
  ) < 0) begin
    wait_core(64);
    fw_ring_newest(LOOP_BAND, newest);
  end
  wait_core(offset);
  what = $sformatf("restart %0d cycles after block %0d completed", offset, end_block);
  epoch_loop_restart(what, ok);
  if (!ok) return;
  $display("tb_top: %s, channel 0: %s, channel 8: %s", what, record_text(received[0][$]),
           record_text(received[8][$]));

  // ==========================================================================
  // Second run, ended by STOPs
  // ==========================================================================

  start = (feed_newest[LOOP_BAND] / BLOCK_SAMPLES + 3) * BLOCK_SAMPLES;
  epoch_loop_start_all(start, EPOCH_LOOP_SPLIT_BLOCKS[1], 1'b0);
  foreach (channel_list[k]) begin
    if (EPOCH_LOOP_ROLE[k] != ROLE_SPLIT) continue;
    epoch_loop_commands(k, plans[k].first_epoch);
    fw_push_okay(k, OPCODE_STOP, EPOCH_LOOP_STOP_TAG, plans[k].first_epoch + 3, 64'd0);
  end
  epoch_loop_push_commands(ok);
  if (!ok) return;

  // Three dumps past the last command, then STOPs at epochs not yet begun
  foreach (channel_list[k]) begin
    if (EPOCH_LOOP_COMMANDS[k] == COMMANDS_NONE || EPOCH_LOOP_ROLE[k] == ROLE_SPLIT) continue;
    while (stop_reason[k] == 0 && (dumps_received[k] == 0 || $signed(
        32'(last_dump_epoch[k]) - (epoch_loop_command_epoch[k] + 32'd4)
    ) < 0))
    wait_core(1000);
  end
  foreach (channel_list[k]) begin
    if (EPOCH_LOOP_ROLE[k] != ROLE_SPLIT) loop_check_state(k, "before the stop");
  end
  begin
    int others[$];

    foreach (channel_list[k]) if (EPOCH_LOOP_ROLE[k] != ROLE_SPLIT) others.push_back(k);
    stop_channels(others, EPOCH_LOOP_STOP_TAG, ok);
    if (!ok) return;
  end
  foreach (channel_list[k]) begin
    if (EPOCH_LOOP_ROLE[k] != ROLE_SPLIT) continue;
    wait_stop(k, band_cycles(LOOP_BAND, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  foreach (channel_list[k]) begin
    match_channel(k);
    check_epoch_loop_stop(k, STOP_COMMAND, "at its STOP");
    check_dump_sequence(k, 1'b1);
    epoch_loop_tally(k);
    for (logic [7:0] t = 8'd2; t < epoch_loop_tag[k]; t++) begin
      if (!status_of[k].exists(t) || status_of[k][t] != STATUS_APPLIED)
        fail($sformatf("channel %0d: rate command of tag %0d not APPLIED", k, t));
    end
  end

  // Split channels stop where their third epoch ends a block
  foreach (channel_list[k]) begin
    record_t last_dump = dump_of(k, plans[k].first_epoch + 2);

    if (EPOCH_LOOP_ROLE[k] != ROLE_SPLIT) continue;
    if (record_kind(
            last_dump
        ) != KIND_DUMP || !dump_flags(
            last_dump
        ).final_dump || (dump_last_sample(
            last_dump
        ) + 1) % BLOCK_SAMPLES != 0) begin
      fail($sformatf("channel %0d: the FINAL dump does not end a block", k));
    end
  end

  // The detecting Tong channel tracks by the end
  begin
    int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
    longint prompt;
    int unsigned code_rate;
    int detect = 0;

    foreach (channel_list[k]) if (EPOCH_LOOP_ROLE[k] == ROLE_TONG_DETECT) detect = k;

    if (kgl_dump_figures(
            detect,
            32'(last_dump_epoch[detect]),
            mode,
            phase,
            dll,
            prompt,
            rates,
            carrier_rate,
            code_rate,
            slew_valid,
            slew
        ) == 0 || mode != LOOP_TRACKING) begin
      fail($sformatf("channel %0d: not tracking after its Tong detection", detect));
    end
  end

  $display(
      "tb_top: %0d epochs ended on a block's last sample, %0d followed by an epoch with loop rates and %0d by a loop slew, %0d slews (%0d bumps), %0d loop rates dropped for a command at the epoch before (make test, top_epoch_end_loop)",
      epoch_loop_block_ends, epoch_loop_block_end_loops, epoch_loop_block_end_slews,
      epoch_loop_slews, epoch_loop_bump_slews, epoch_loop_drops);
  if (epoch_loop_block_end_loops == 0) fail("no loop rate applied after an epoch ending a block");
  if (epoch_loop_block_end_slews == 0) fail("no loop slew applied after an epoch ending a block");
  if (epoch_loop_bump_slews == 0) fail("no bump-jump slew");
  if (epoch_loop_drops == 0) fail("no loop rate dropped for a command at the epoch before");
  channel_test_end();
  loop_report();
endtask
