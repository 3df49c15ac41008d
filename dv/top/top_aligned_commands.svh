// ============================================================================
// top_aligned_commands.svh : commands and stops around block-aligned epoch ends
// ============================================================================

localparam int ALIGNED_PER_BAND = 4;
localparam int ALIGNED_RUNS = 4;
localparam int ALIGNED_ENTRIES[2] = '{4, 5};
localparam logic [31:0] ALIGNED_WRAP_EPOCH = 32'hFFFF_FFFE;
localparam int ALIGNED_L5_EVENTS = 16;
localparam int ALIGNED_STOP_PERCENT = 12;
localparam int ALIGNED_SHORT_HOLD_MAX = 4;
localparam int ALIGNED_LONG_HOLD_MIN = 9;
localparam int ALIGNED_LONG_HOLD_MAX = 11;
localparam int ALIGNED_HOLD_AFTER_MAX = 4;
localparam int ALIGNED_AFTER_HOLD_BLOCKS = 3;
localparam int ALIGNED_TIGHT_MIN = 8;
localparam int ALIGNED_STOP_CYCLES = 60000;
localparam int ALIGNED_RESTART_POLLS = 100;

// Run endings
localparam int ENDING_STOPS = 0;
localparam int ENDING_RESTART = 1;
localparam int ENDING_OVERRUN = 2;
localparam string ENDING_NAME[3] = '{"STOPs", "restart", "overrun"};

// Commands pushed right after a START
localparam int OPENING_NONE = 0;
localparam int OPENING_STOP_NEXT = 1;
localparam int OPENING_STOP_SECOND = 2;
localparam int OPENING_RATES = 3;

// Epochs are held as offsets from the channel's e0, so that a wrap of the
// 32-bit epoch number needs no care.
typedef struct {
  int         channel;
  logic [7:0] tag;
  logic [3:0] opcode;
  int         target;
  int         ahead;
  int         bound;
  int         delay;
  bit         must_apply;
  bit         must_late;
  bit         near;
} aligned_command_t;

aligned_command_t aligned_commands[$];
int               aligned_band_channels [BANDS] [$];
int               aligned_last_target   [NUM_CHANNELS];
logic       [7:0] aligned_next_tag      [NUM_CHANNELS];
int               aligned_stop_tag      [NUM_CHANNELS];
semaphore         aligned_push_lock = new(1);

// Figures over the whole test
int               aligned_by_bound      [3] [3];
int               aligned_tight = 0;
int               aligned_tight_stops = 0;
int               aligned_ending_count  [4];
int               aligned_overruns = 0;
int               aligned_checked_commands = 0;
int               aligned_channel_overruns [NUM_CHANNELS];

// ============================================================================
// Channels
// ============================================================================

function automatic int aligned_first_block(input int channel);
  return int'(plans[channel].start / BLOCK_SAMPLES);
endfunction

function automatic int aligned_offset(input int channel, input longint unsigned epoch);
  return int'($signed(32'(epoch) - 32'(plans[channel].first_epoch)));
endfunction

// Epoch offset of the last sample of a block, e0 - 1 before the first block
function automatic int aligned_block_epoch(input int channel, input int block);
  int offset = block - aligned_first_block(channel);

  return (offset < -1) ? -1 : offset;
endfunction

// Epoch offset the model is in, from the samples fed so far
function automatic int aligned_model_epoch(input int channel);
  channel_plan_t plan = plans[channel];

  if (feed_newest[plan.band] < plan.start) return -1;
  return int'((feed_newest[plan.band] - plan.start) / BLOCK_SAMPLES);
endfunction

function automatic longint unsigned aligned_first_sample(input int channel, input int offset);
  return plans[channel].start + longint'(offset) * BLOCK_SAMPLES;
endfunction

function automatic int aligned_block_cycles(input int band);
  return int'(longint'(BLOCK_SAMPLES * BAND_DECIMATION[band]) * ADC_PERIOD_PS / CORE_PERIOD_PS);
endfunction

// One primary period an epoch at the sub-band's largest code rate, from
// chip 0 with no fraction, so every epoch is one block. The loop entries
// have no DLL gain and the aiding is zero, so tracking keeps the code rate.
function automatic void command_channel_words(input int band, input bit tracking,
                                      output channel_words_t words);
  random_channel_words(band, BAND_MIN_CHIPS[band], 1, BAND_MAX_CODE_RATE[band], CODE_WORDS_RANDOM,
                       words);
  words[CH_START_FRACTION] = 32'h0;
  words[CH_START_CHIP][31:24] = 8'd0;
  words[CH_START_CHIP][13:0] = 14'd0;
  words[CH_CTRL][8:7] = tracking ? 2'(LOOP_TRACKING) : 2'(LOOP_OPEN);
  words[CH_CTRL][23:16] = 8'(ALIGNED_ENTRIES[$urandom_range(1)]);
endfunction

task automatic aligned_start(input int channel, input int band, input longint unsigned start,
                             input logic [31:0] epoch, input bit tracking);
  channel_words_t words;

  command_channel_words(band, tracking, words);
  loop_watch[channel] = 1'b1;
  loop_written_epoch[channel] = -1;
  foreach (words[word]) kgl_stream_config(channel, word, words[word]);
  fw_configure(channel, words);
  fw_start(channel, band, start, epoch, 8'd1, BAND_MIN_CHIPS[band], BAND_MAX_CODE_RATE[band]);
  plans[channel].longest_epoch_samples = BLOCK_SAMPLES;
  aligned_last_target[channel] = 0;
  aligned_next_tag[channel] = 8'd2;
  aligned_stop_tag[channel] = -1;
endtask

// ============================================================================
// Pushes
// ============================================================================

function automatic logic [63:0] aligned_payload(input int channel, input logic [3:0] opcode,
                                                output int argument);
  int band = plans[channel].band;
  int period = 256 * BAND_MIN_CHIPS[band];

  argument = 0;
  case (opcode)
    OPCODE_CARRIER_RATE:
    return {32'd0, 32'($signed(32'($urandom_range(32'h1000_0000))) - 32'sh0800_0000)};
    OPCODE_CODE_RATE: return {32'd0, BAND_MAX_CODE_RATE[band]};
    OPCODE_TAP_OFFSETS:
    return {
      16'($urandom_range(2048, 512)),
      16'($urandom_range(256, 32)),
      16'(-$urandom_range(256, 32)),
      16'(-$urandom_range(2048, 512))
    };

    // A slew of a whole epoch either way, or none, keeps the block grid
    OPCODE_SLEW: return {32'd0, 32'(($urandom_range(2) - 1) * period)};
    OPCODE_LOOP_MODE: begin
      int modes[3] = '{LOOP_OPEN, LOOP_TRACKING, LOOP_BYPASS};

      argument = modes[$urandom_range(2)];
      return 64'd0;
    end
    OPCODE_BANDWIDTH: return {32'd0, 32'(ALIGNED_ENTRIES[$urandom_range(1)])};
    default: return 64'd0;
  endcase
endfunction

function automatic logic [3:0] aligned_opcode(input bit with_stop);
  logic [3:0] others[6] = '{
      OPCODE_CARRIER_RATE,
      OPCODE_CODE_RATE,
      OPCODE_TAP_OFFSETS,
      OPCODE_SLEW,
      OPCODE_LOOP_MODE,
      OPCODE_BANDWIDTH
  };

  if (with_stop && $urandom_range(99) < ALIGNED_STOP_PERCENT) return OPCODE_STOP;
  return others[$urandom_range(5)];
endfunction

// Pushes a command for epoch offset `target`, with `block` the newest
// complete block before the push. The channel has correlated no sample of
// a block that was not complete, so c is at most the epoch of the newest
// block read after the write response, and a target two past that must be
// applied. The newest dump read before the push is a lower bound of c.
task automatic aligned_push(input int channel, input logic [3:0] opcode, input int target,
                            input int block, input int delay);
  channel_plan_t plan = plans[channel];
  aligned_command_t command;
  logic [63:0] payload;
  logic [31:0] after;
  int argument;
  int lower;

  if (target < aligned_last_target[channel]) target = aligned_last_target[channel];
  aligned_last_target[channel] = target;
  payload = aligned_payload(channel, opcode, argument);
  lower = (last_dump_epoch[channel] >= 0) ? aligned_offset(channel, last_dump_epoch[channel]) : -1;

  command.channel = channel;
  command.tag = aligned_next_tag[channel];
  command.opcode = opcode;
  command.target = target;
  command.ahead = target - aligned_block_epoch(channel, block);
  command.delay = delay;
  aligned_next_tag[channel]++;

  aligned_push_lock.get(1);
  loop_push(channel, opcode, argument, command.tag, plan.first_epoch + 32'(target), payload);
  aligned_push_lock.put(1);
  command.near = target <= aligned_model_epoch(channel) + 1;
  fw_ring_newest(plan.band, after);

  command.bound = aligned_block_epoch(channel, int'(after));
  command.must_apply = target >= command.bound + 2;
  command.must_late = target < lower;
  if (command.must_apply && target == command.bound + 2 && int'(after) == block &&
      command.bound >= 0) begin
    aligned_tight++;
    if (opcode == OPCODE_STOP) aligned_tight_stops++;
  end
  aligned_commands.push_back(command);
  if (opcode == OPCODE_STOP) aligned_stop_tag[channel] = int'(command.tag);
endtask

// A channel takes a push when it runs, has no STOP whose outcome is open or
// applied, and has no command whose outcome the model waits for.
function automatic bit aligned_available(input int channel);
  if (stop_reason[channel] != 0) return 1'b0;
  if (aligned_stop_tag[channel] >= 0) begin
    if (!status_of[channel].exists(aligned_stop_tag[channel])) return 1'b0;
    if (status_of[channel][aligned_stop_tag[channel]] != STATUS_LATE) return 1'b0;
    aligned_stop_tag[channel] = -1;
  end
  foreach (aligned_commands[k]) begin
    if (aligned_commands[k].channel == channel && aligned_commands[k].near &&
        !status_of[channel].exists(int'(aligned_commands[k].tag))) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

function automatic bit aligned_stop_applied(input int channel);
  int tag = aligned_stop_tag[channel];

  return tag >= 0 && status_of[channel].exists(tag) && status_of[channel][tag] == STATUS_APPLIED;
endfunction

function automatic bit aligned_settled(input int channel);
  return stop_reason[channel] != 0 || aligned_stop_applied(channel) || aligned_available(channel);
endfunction

// Waits until the channel can take a push, has an applied STOP or has stopped
task automatic aligned_settle(input int channel, output bit ok);
  longint unsigned limit = u_watchdog.cycles +
      band_cycles(plans[channel].band, 8 * BLOCK_SAMPLES);

  while (!aligned_settled(channel) && u_watchdog.cycles < limit) wait_core(64);
  ok = aligned_settled(channel);
  if (!ok) fail($sformatf("channel %0d: outcomes still open after %0d cycles", channel,
                          band_cycles(plans[channel].band, 8 * BLOCK_SAMPLES)));
endtask

// ============================================================================
// Block completions
// ============================================================================

// The fed samples show when a block is about to complete, and RING_NEWEST
// is then read until it moves.
task automatic aligned_next_completion(input int band, output int block);
  logic [31:0] previous;
  logic [31:0] newest;
  longint unsigned last;

  fw_ring_newest(band, previous);
  last = (longint'(previous) + 2) * BLOCK_SAMPLES - 1;
  while (feed_newest[band] < last) wait_core(16);
  newest = previous;
  while (newest == previous) fw_ring_newest(band, newest);
  block = int'(newest);
endtask

// Right after the completion, a little later, or up to the next one
function automatic int aligned_delay(input int band);
  int cycles = aligned_block_cycles(band);
  int pick = $urandom_range(9);

  if (pick < 4) return $urandom_range(300);
  if (pick < 7) return $urandom_range(3000, 300);
  return $urandom_range(cycles - 400, 3000);
endfunction

task automatic aligned_wait_until(input longint unsigned from, input int delay);
  while (u_watchdog.cycles < from + longint'(delay)) wait_core(1);
endtask

// Random commands for the channels of one sub-band, one or two after each
// of its block completions
task automatic aligned_band_commands(input int band, input int events, input bit with_stop);
  for (int event_index = 0; event_index < events; event_index++) begin
    int live[$];
    int delays[$];
    longint unsigned detected;
    int block;

    aligned_next_completion(band, block);
    detected = u_watchdog.cycles;
    for (int k = 0; k < aligned_band_channels[band].size(); k++) begin
      if (aligned_available(aligned_band_channels[band][k]))
        live.push_back(aligned_band_channels[band][k]);
    end
    if (live.size() == 0) continue;
    live.shuffle();
    delays.push_back(aligned_delay(band));
    if (live.size() > 1 && $urandom_range(1) == 1) delays.push_back(aligned_delay(band));
    delays.sort();

    foreach (delays[k]) begin
      int channel = live[k];
      int target = aligned_block_epoch(channel, block) + $urandom_range(4, 1);
      logic [3:0] opcode = aligned_opcode(with_stop);
      int applied_delay;

      aligned_wait_until(detected, delays[k]);
      applied_delay = int'(u_watchdog.cycles - detected);
      if (target < 1) target = 1;
      aligned_push(channel, opcode, target, block, applied_delay);

      // A command for the epoch of a STOP that the channel cannot have met
      if (opcode == OPCODE_STOP && !aligned_commands[$].near && $urandom_range(1) == 1) begin
        aligned_push(channel, aligned_opcode(1'b0), aligned_last_target[channel], block,
                     int'(u_watchdog.cycles - detected));
      end
    end
  end
endtask

// Every sub-band at once, for the same span of time
task automatic aligned_command_phase(input int l5_events, input bit with_stop);
  fork
    aligned_band_commands(0, l5_events / 2, with_stop);
    aligned_band_commands(1, l5_events / 4, with_stop);
    aligned_band_commands(2, l5_events, with_stop);
  join
endtask

// A STOP for c + 2 to c + 4 on every channel still running
task automatic aligned_final_stops(output bit ok);
  int channels[$];

  ok = 1'b1;
  for (int band = 0; band < BANDS; band++) begin
    channels = {channels, aligned_band_channels[band]};
  end
  foreach (channels[k]) begin
    aligned_settle(channels[k], ok);
    if (!ok) return;
    if (stop_reason[channels[k]] == 0 && !aligned_stop_applied(channels[k])) begin
      logic [31:0] block;

      fw_ring_newest(plans[channels[k]].band, block);
      aligned_push(channels[k], OPCODE_STOP, aligned_block_epoch(channels[k], int'(block)) +
                       $urandom_range(4, 2), int'(block), -1);
    end
  end
  foreach (channels[k]) begin
    wait_stop(channels[k], band_cycles(plans[channels[k]].band, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
endtask

// ============================================================================
// Ring hold and restart
// ============================================================================

// The dump ring is disabled at a random point around an L5/E5a block
// completion `lead` completions on, for `blocks` completions, and enabled
// again at a random point.
task automatic aligned_hold(input int lead, input int blocks);
  logic [31:0] held_from;
  logic [31:0] newest;
  int block;

  repeat (lead) aligned_next_completion(L5_BAND, block);
  wait_core(aligned_delay(L5_BAND));
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);
  fw_ring_newest(L5_BAND, held_from);
  repeat (blocks) aligned_next_completion(L5_BAND, block);
  wait_core(aligned_delay(L5_BAND));
  fw_ring_newest(L5_BAND, newest);
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  $display("tb_top: dump ring held from L5/E5a block %0d to block %0d", held_from, newest);
endtask

// Restart by ENABLE around a completion of a random sub-band. The models
// take the new timebase once every channel has its stop record.
task automatic aligned_restart(input int channels[$], output bit ok);
  int band = $urandom_range(BANDS - 1);
  int delay = aligned_delay(band);
  logic [31:0] status;
  int block;

  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  aligned_next_completion(band, block);
  wait_core(delay);
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  feed_running = 1'b0;
  $display("tb_top: restart %0d cycles after %s block %0d completed", delay, BAND_NAME[band],
           block);
  u_axil.poll(REG_INT_STATUS, 32'(1) << INT_TIMEBASE, 32'(1) << INT_TIMEBASE,
              ALIGNED_RESTART_POLLS, status);
  fw_open_timebase(timebase_count, 1'b0);
  foreach (channels[k]) begin
    wait_stop(channels[k], ALIGNED_STOP_CYCLES, ok);
    if (!ok) return;
  end
endtask

task automatic aligned_new_timebase();
  bit waiting = 1'b1;

  kgm_chan_timebase();
  feed_from(timebase_count);
  while (waiting) begin
    wait_core(16);
    waiting = 1'b0;
    for (int band = 0; band < BANDS; band++) if (!feed_have[band]) waiting = 1'b1;
  end
endtask

// ============================================================================
// Checks
// ============================================================================

function automatic int aligned_index(input int channel, input int kind, input int offset);
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == kind && aligned_offset(channel, record_epoch(r)) == offset) return k;
  end
  return -1;
endfunction

// Dumps of one block each on the grid, one stop record after them that
// names the epoch after the newest dump and that epoch's first sample, and
// the FINAL flag and the STOP's status before it for a COMMAND stop.
function automatic void aligned_check_stop(input int channel, output int reason,
                                           output int stop_epoch);
  channel_plan_t plan = plans[channel];
  int dumps = 0;
  int stops = 0;
  int stop_index = -1;
  record_t stop;

  reason = 0;
  stop_epoch = 0;
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STOP) begin
      stop = r;
      stop_index = k;
      stops++;
    end else if (record_kind(r) == KIND_DUMP) begin
      int offset = aligned_offset(channel, record_epoch(r));

      if (stops != 0) fail($sformatf("channel %0d: %s after the stop record", channel,
                                     record_text(r)));
      if (dump_count(r) != BLOCK_SAMPLES || dump_last_sample(r) + 1 !=
          aligned_first_sample(channel, offset + 1)) begin
        fail($sformatf("channel %0d: %s, where epoch %0d is samples %0d to %0d", channel,
                       record_text(r), record_epoch(r), aligned_first_sample(channel, offset),
                       aligned_first_sample(channel, offset + 1) - 1));
      end
      dumps++;
    end
  end
  check_dump_sequence(channel, 1'b1);
  if (stops != 1) begin
    fail($sformatf("channel %0d: %0d stop records", channel, stops));
    return;
  end

  reason = record_code(stop);
  stop_epoch = aligned_offset(channel, record_epoch(stop));
  if (stop_epoch != dumps) begin
    fail($sformatf("channel %0d: %s after %0d dumps from epoch %0d, so epoch %0d was next",
                   channel, record_text(stop), dumps, plan.first_epoch,
                   plan.first_epoch + 32'(dumps)));
  end
  if (stop_next_sample(stop) != aligned_first_sample(channel, stop_epoch)) begin
    fail($sformatf("channel %0d: %s, where epoch %0d begins at sample %0d", channel,
                   record_text(stop), record_epoch(stop), aligned_first_sample(channel, stop_epoch)
                   ));
  end

  if (reason == STOP_COMMAND) begin
    int status_index = -1;

    for (int k = 0; k < stop_index; k++) begin
      record_t r = received[channel][k];

      if (record_kind(r) == KIND_STATUS && record_opcode(r) == OPCODE_STOP &&
          record_code(r) == STATUS_APPLIED &&
          aligned_offset(channel, record_epoch(r)) == stop_epoch) begin
        status_index = k;
      end
    end
    if (status_index < 0) begin
      fail($sformatf("channel %0d: %s without the STOP's APPLIED status before it", channel,
                     record_text(stop)));
    end
    if (stop_epoch > 0) begin
      int last = aligned_index(channel, KIND_DUMP, stop_epoch - 1);

      if (last < 0 || !dump_flags(received[channel][last]).final_dump) begin
        fail($sformatf("channel %0d: %s, but the dump of the epoch before has no FINAL flag",
                       channel, record_text(stop)));
      end
    end
  end
endfunction

// Outcome of every command of the run against c, and the place of each
// APPLIED status between the dumps of the epoch before and of its own
function automatic void aligned_check_commands(input int channel, input int reason,
                                               input int stop_epoch);
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];
    int offset;
    int previous;
    int own;

    if (!is_applied_status(r)) continue;
    offset = aligned_offset(channel, record_epoch(r));
    previous = aligned_index(channel, KIND_DUMP, offset - 1);
    own = aligned_index(channel, KIND_DUMP, offset);
    if (offset > 0 && (previous < 0 || previous > k)) begin
      fail($sformatf("channel %0d: %s not after the dump of the epoch before", channel,
                     record_text(r)));
    end
    if (own >= 0 && own < k) begin
      fail($sformatf("channel %0d: %s after the dump of its epoch", channel, record_text(r)));
    end
  end

  foreach (aligned_commands[m]) begin
    aligned_command_t command = aligned_commands[m];
    string what;
    int status;
    int column;
    bit stopped_ok;

    if (command.channel != channel) continue;
    what = $sformatf(
        "channel %0d: opcode %0d tag %0d for epoch e0 + %0d, %0d past the newest block's epoch and %0d past its bound of c, pushed %0d cycles after the completion",
        channel,
        command.opcode,
        command.tag,
        command.target,
        command.ahead,
        command.target - command.bound,
        command.delay
    );
    if (!status_of[channel].exists(int'(command.tag))) begin
      fail($sformatf("%s: no status", what));
      continue;
    end
    status = status_of[channel][int'(command.tag)];
    aligned_checked_commands++;
    stopped_ok = (reason == STOP_COMMAND) ? command.target > stop_epoch :
        command.target >= stop_epoch;

    // A push that came after the stop record was queued meets the entry
    // checks of an idle channel, and the held ring can hide that stop
    if (status == STATUS_OUT_OF_ORDER && stopped_ok && reason != 0) status = STATUS_STOPPED;

    if (status == STATUS_STOPPED && !stopped_ok) begin
      fail($sformatf("%s: STOPPED, with the channel stopped at epoch e0 + %0d (reason %0d)", what,
                     stop_epoch, reason));
    end else if (command.must_apply && status != STATUS_APPLIED && status != STATUS_STOPPED) begin
      fail($sformatf("%s: status %0d, where c + 2 or later must be APPLIED", what, status));
    end else if (command.must_late && status != STATUS_LATE && status != STATUS_STOPPED) begin
      fail($sformatf("%s: status %0d, where an epoch below c must be LATE", what, status));
    end else if (status != STATUS_APPLIED && status != STATUS_LATE &&
                 status != STATUS_STOPPED) begin
      fail($sformatf("%s: status %0d", what, status));
    end

    column = command.target - command.bound;
    column = (column >= 2) ? 2 : (column == 1) ? 1 : 0;
    if (status == STATUS_APPLIED) aligned_by_bound[column][0]++;
    else if (status == STATUS_LATE) aligned_by_bound[column][1]++;
    else aligned_by_bound[column][2]++;
  end
endfunction

task automatic aligned_check_run(input int channels[$], input string what);
  logic [31:0] counted;

  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channels[k]) begin
    int channel = channels[k];

    foreach (aligned_commands[m]) begin
      if (aligned_commands[m].channel == channel &&
          !status_of[channel].exists(int'(aligned_commands[m].tag))) begin
        int status;
        bit ok;

        wait_status(channel, int'(aligned_commands[m].tag), 4 * DRAIN_INTERVAL_CYCLES, status, ok);
      end
    end
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  foreach (channels[k]) begin
    int channel = channels[k];
    int reason;
    int stop_epoch;
    logic [31:0] state;
    int expected_overruns;

    match_channel(channel);
    if ($test$plusargs("aligned_trace")) begin
      for (int r = 0; r < received[channel].size(); r++) begin
        $display("tb_top: trace channel %0d: %s", channel, record_text(received[channel][r]));
      end
    end
    aligned_check_stop(channel, reason, stop_epoch);
    aligned_check_commands(channel, reason, stop_epoch);
    if (reason >= 1 && reason <= 3) aligned_ending_count[reason]++;
    if (reason == STOP_OVERRUN) begin
      aligned_overruns++;
      aligned_channel_overruns[channel]++;
    end

    // Idle, with the stop reason and its own overrun count
    expected_overruns = (aligned_channel_overruns[channel] > 255) ? 255 :
        aligned_channel_overruns[channel];
    fw_read_channel_word(channel, CH_STATE, state);
    if (state[0] != 1'b0 || int'(state[3:1]) != reason || int'(state[15:8]) != expected_overruns)
    begin
      fail($sformatf("channel %0d: CH_STATE 0x%08h after stop reason %0d and %0d overruns",
                     channel, state, reason, expected_overruns));
    end
    if (k % ALIGNED_PER_BAND == 0) begin
      $display("tb_top: %s: channel %0d (%s, e0 0x%08h): %0d dumps, %s", what, channel,
               BAND_NAME[plans[channel].band], plans[channel].first_epoch, dumps_received[channel],
               record_text(received[channel][$]));
    end
  end
  u_axil.read(REG_OVERRUN_COUNT, counted);
  if (counted != aligned_overruns) begin
    fail($sformatf("OVERRUN_COUNT %0d with %0d OVERRUN stop records", counted, aligned_overruns));
  end
endtask

// ============================================================================
// Runs
// ============================================================================

// Four channels on each sub-band, two open-loop and two tracking, all from
// the start of a block two blocks ahead on their own sub-band. One channel
// of each sub-band takes a STOP or two rate commands for e0 + 1 and e0 + 2
// right after its START, and another one the rate commands.
task automatic aligned_start_run(input int run, output int channels[$]);
  int pool[$];

  aligned_commands.delete();
  channels.delete();
  for (int channel = 0; channel < NUM_CHANNELS; channel++) pool.push_back(channel);
  pool.shuffle();

  for (int band = 0; band < BANDS; band++) begin
    longint unsigned start = (feed_newest[band] / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES;
    bit tracking[ALIGNED_PER_BAND];

    foreach (tracking[k]) tracking[k] = k % 2;
    tracking.shuffle();
    aligned_band_channels[band].delete();
    for (int k = 0; k < ALIGNED_PER_BAND; k++) begin
      int channel = pool.pop_front();
      logic [31:0] epoch = (run == 0 && band == 0 && k == 0) ? ALIGNED_WRAP_EPOCH : $urandom;
      int opening = (k == 0) ? 1 + (run + band) % 3 : (k == 1) ? OPENING_RATES : OPENING_NONE;
      logic [31:0] block;

      aligned_start(channel, band, start, epoch, tracking[k]);
      fw_ring_newest(band, block);
      case (opening)
        OPENING_STOP_NEXT: aligned_push(channel, OPCODE_STOP, 1, int'(block), -1);
        OPENING_STOP_SECOND: aligned_push(channel, OPCODE_STOP, 2, int'(block), -1);
        OPENING_RATES: begin
          logic [3:0] rates[2] = '{OPCODE_CARRIER_RATE, OPCODE_CODE_RATE};

          aligned_push(channel, rates[$urandom_range(1)], 1, int'(block), -1);
          aligned_push(channel, rates[$urandom_range(1)], 2, int'(block), -1);
        end
        default: ;
      endcase
      aligned_band_channels[band].push_back(channel);
      channels.push_back(channel);
    end
  end
endtask

task automatic command_run(input int run, input int ending, output bit ok);
  int channels[$];
  string what = $sformatf("run %0d, ended by %s", run, ENDING_NAME[ending]);

  ok = 1'b1;
  aligned_start_run(run, channels);
  foreach (channels[k]) begin
    int status;

    wait_status(channels[k], 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) fail($sformatf("START of channel %0d: status %0d", channels[k],
                                                 status));
  end

  case (ending)
    ENDING_STOPS: begin
      aligned_command_phase(ALIGNED_L5_EVENTS, 1'b1);
      aligned_final_stops(ok);
      if (!ok) return;
      aligned_check_run(channels, what);
    end

    ENDING_RESTART: begin
      int active[$];

      // A short hold while commands go on, in the first restart run only
      if (run == 1) begin
        fork
          aligned_command_phase(ALIGNED_L5_EVENTS, 1'b1);
          aligned_hold($urandom_range(ALIGNED_HOLD_AFTER_MAX, 1),
                       $urandom_range(ALIGNED_SHORT_HOLD_MAX, 1));
        join
      end else begin
        aligned_command_phase(ALIGNED_L5_EVENTS / 2, 1'b1);
      end
      foreach (channels[k]) if (stop_reason[channels[k]] == 0) active.push_back(channels[k]);
      aligned_restart(active, ok);
      if (!ok) return;
      aligned_check_run(channels, what);
      aligned_new_timebase();
    end

    default: begin
      int counted = 0;
      int block;

      // No random STOP, so that the L5/E5a channels run into the hold
      fork
        aligned_command_phase(ALIGNED_L5_EVENTS, 1'b0);
        aligned_hold($urandom_range(ALIGNED_HOLD_AFTER_MAX, 1),
                     $urandom_range(ALIGNED_LONG_HOLD_MAX, ALIGNED_LONG_HOLD_MIN));
      join
      repeat (ALIGNED_AFTER_HOLD_BLOCKS) aligned_next_completion(L5_BAND, block);
      wait_core(4 * DRAIN_INTERVAL_CYCLES);
      foreach (channels[k]) if (stop_reason[channels[k]] == STOP_OVERRUN) counted++;
      $display("tb_top: %0d channels stopped by OVERRUN after the hold", counted);
      if (counted == 0) fail("no channel overran in the long hold, so the case was not exercised");
      aligned_final_stops(ok);
      if (!ok) return;
      aligned_check_run(channels, what);
    end
  endcase
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_aligned_commands();
  int endings[ALIGNED_RUNS] = '{ENDING_STOPS, ENDING_RESTART, ENDING_OVERRUN, ENDING_RESTART};
  string columns[3] = '{
      "at or below the bound of c", "one past the bound of c", "two or more past the bound of c"
  };
  bit ok;

  build_sky();
  choose_sample_settings();
  loop_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  fw_bw_entry(ALIGNED_ENTRIES[0], loop_entry(loop_plain_design(0.01, 0.005, 0.0), 1024.0));
  fw_bw_entry(ALIGNED_ENTRIES[1], loop_entry(loop_plain_design(0.02, 0.01, 0.0), 1024.0));
  foreach (aligned_by_bound[column, k]) aligned_by_bound[column][k] = 0;
  foreach (aligned_ending_count[k]) aligned_ending_count[k] = 0;
  foreach (aligned_channel_overruns[channel]) aligned_channel_overruns[channel] = 0;

  for (int run = 0; run < ALIGNED_RUNS; run++) begin
    command_run(run, endings[run], ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Figures
  // ==========================================================================

  foreach (columns[column]) begin
    $display("tb_top: commands %s: %0d APPLIED, %0d LATE, %0d STOPPED", columns[column],
             aligned_by_bound[column][0], aligned_by_bound[column][1], aligned_by_bound[column][2]);
  end
  $display(
      "tb_top: %0d commands checked, %0d for c + 2 with the newest block ending epoch c (%0d STOPs), stops by COMMAND %0d, OVERRUN %0d, TIMEBASE %0d",
      aligned_checked_commands, aligned_tight, aligned_tight_stops,
      aligned_ending_count[STOP_COMMAND], aligned_ending_count[STOP_OVERRUN],
      aligned_ending_count[STOP_TIMEBASE]);
  if (aligned_tight < ALIGNED_TIGHT_MIN) begin
    fail($sformatf("only %0d pushes named c + 2 while the block ending epoch c was the newest",
                   aligned_tight));
  end
  if (aligned_ending_count[STOP_TIMEBASE] == 0) fail("no channel stopped at the restart");
  $display("tb_top: %0d core cycles", u_watchdog.cycles);
  channel_test_end();
  loop_report();
endtask
