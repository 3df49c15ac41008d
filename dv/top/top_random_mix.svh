// ============================================================================
// top_random_mix.svh : seeded mix of channels, commands and acquisition
// ============================================================================

localparam int MIX_CHANNELS_MIN = 6;
localparam int MIX_CHANNELS_MAX = 10;
localparam int MIX_CH_EPOCH = 33;
localparam int MIX_FIRST_ENTRY = 1;
localparam int MIX_ENTRIES = 3;
localparam int MIX_TAG_LIMIT = 240;
localparam int MIX_FILL_TAG_LIMIT = 100;
localparam int MIX_RESTART_TAG_LIMIT = 200;
localparam longint unsigned MIX_FULL_HOLD_CYCLES = 20_000;
localparam int MIX_FILL_CHANNELS = 3;
localparam int MIX_FILL_MAX_PUSHES = 300;
localparam int MIX_COUNTER_SLACK = 16;
localparam longint unsigned MIX_TRAFFIC_CYCLES = 1_400_000;
localparam int MIX_ACQ_BLOCKS = 2;
localparam int MIX_LOAD_FIRST_WORD = 256;
localparam longint unsigned MIX_FILL_RETRY_CYCLES = 50_000;
localparam int MIX_STALE_BLOCKS_MIN = 9;
localparam int MIX_STALE_BLOCKS_MAX = 13;
localparam longint unsigned MIX_STALE_RETRY_CYCLES = 2_000_000;
localparam int MIX_STALE_RETRY_INTERVAL = 5_000;
localparam int MIX_HOLD_BLOCKS_MIN = 10;
localparam int MIX_HOLD_BLOCKS_MAX = 16;
localparam int MIX_HOLDS_MAX = 3;
localparam int MIX_ERRORS = 1;
localparam longint unsigned MIX_FIRST_ERROR_CYCLES = 0;
localparam longint unsigned MIX_VARIANT_TRAFFIC_CYCLES = 900_000;

typedef enum int {
  MIX_START,
  MIX_FAR,
  MIX_NEAR,
  MIX_LATE,
  MIX_ORDER,
  MIX_FIELD,
  MIX_NOT_IDLE,
  MIX_IDLE
} mix_class_e;

typedef struct {
  int          channel;
  int          run;
  logic [7:0]  tag;
  logic [3:0]  opcode;
  longint      target;
  mix_class_e  kind;
  bit          refused;
} mix_push_t;

// CH_STATE read of a running channel, judged once the run is over
typedef struct {
  int          channel;
  int          run;
  bit          stop_pushed;
  logic [31:0] state;
} mix_state_read_t;

// ACTIVE_CHANNELS read and the channels that could only have stopped by
// overrun since it was issued
typedef struct {
  int unsigned value;
  int unsigned lower;
} mix_active_read_t;

// Rate read that matched no rate of the samples it could come from, judged
// once the run's stop shows whether the channel still ran at the response
typedef struct {
  int              channel;
  int              run;
  longint unsigned last;
  logic [31:0]     code;
  logic [31:0]     carrier;
} mix_rate_read_t;

// ============================================================================
// State
// ============================================================================

mix_push_t        mix_pushes        [$];
mix_state_read_t  mix_state_reads   [$];
mix_active_read_t mix_active_reads  [$];
int               mix_used          [$];
int               mix_run           [NUM_CHANNELS];
int               mix_next_tag      [NUM_CHANNELS];
longint           mix_prev_epoch    [NUM_CHANNELS];
int               mix_waiting_tag   [NUM_CHANNELS];
bit               mix_started       [NUM_CHANNELS];
bit               mix_stop_pushed   [NUM_CHANNELS];
bit               mix_near_only     [NUM_CHANNELS];
int               mix_end_reason    [NUM_CHANNELS] [int];
int               mix_stop_tag      [NUM_CHANNELS];
channel_words_t   mix_words         [NUM_CHANNELS];
logic [31:0]      mix_rate_low      [NUM_CHANNELS];
int unsigned      mix_class_count   [int];
int unsigned      mix_status_count  [int];
int unsigned      mix_accepted = 0;
int unsigned      mix_refused = 0;
longint unsigned  mix_refused_at = 0;
int unsigned      mix_archived_statuses = 0;
int unsigned      mix_archived_overruns = 0;
int unsigned      mix_full_refusals = 0;
int unsigned      mix_full_bad_refusals = 0;
int unsigned      mix_register_reads = 0;
int unsigned      mix_window_refusals = 0;
int               mix_window_accepted[$];
int unsigned      mix_restarts = 0;
longint unsigned  mix_clear_issued = 0;
longint unsigned  mix_clear_done = 0;
longint unsigned  mix_busy_last     [NUM_ENGINES];
bit               mix_quiet = 1'b0;
bit               mix_acq_stop = 1'b0;
bit               mix_acq_done = 1'b0;
bit               mix_backpressure_done = 1'b0;
int unsigned      mix_resets = 0;
int unsigned      mix_overruns_earlier = 0;
int unsigned      mix_refused_cleared = 0;
int unsigned      mix_overruns_cleared_low = 0;
int unsigned      mix_overruns_cleared_high = 0;
int unsigned      mix_captures = 0;
int unsigned      mix_searches = 0;

// Variant switches, all clear in the plain mix
bit               mix_stale_starts = 1'b0;
bit               mix_force_stale = 1'b0;
bit               mix_ring_holds = 1'b0;
bit               mix_check_rates = 1'b0;
bit               mix_check_overruns = 1'b0;
bit               mix_far_only = 1'b0;
bit               mix_ring_errors = 1'b0;
bit               mix_reuse_tags = 1'b0;
bit               mix_early_stops = 1'b0;
int unsigned      mix_early_stop_count = 0;
bit               mix_gap_run       [NUM_CHANNELS];
int unsigned      mix_errors_made = 0;
int unsigned      mix_errors_skipped = 0;
bit               mix_tics = 1'b0;
bit               mix_restart_timebase = 1'b0;
int unsigned      mix_tic_actions = 0;
int unsigned      mix_timebase_restarts = 0;

bit               mix_stale         [NUM_CHANNELS];
int unsigned      mix_overrun_tally [NUM_CHANNELS];
mix_rate_read_t   mix_rate_suspects [$];
int unsigned      mix_rate_checked = 0;
int unsigned      mix_rate_unknown = 0;
int unsigned      mix_stale_count = 0;
int unsigned      mix_holds = 0;
longint unsigned  mix_traffic_cycles = MIX_TRAFFIC_CYCLES;

// ============================================================================
// Bookkeeping
// ============================================================================

function automatic int mix_status_records(input int channel);
  int unsigned count = 0;

  for (int k = 0; k < received[channel].size(); k++) if (record_kind(received[channel][k]) == KIND_STATUS) count++;
  return count;
endfunction

// Status records seen so far, over every channel and run
function automatic int unsigned mix_statuses_seen();
  int unsigned count = mix_archived_statuses;

  for (int channel = 0; channel < NUM_CHANNELS; channel++) count += mix_status_records(channel);
  return count;
endfunction

function automatic int unsigned mix_overruns_seen();
  int unsigned count = mix_archived_overruns;

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    if (mix_started[channel] && stop_reason[channel] == STOP_OVERRUN) count++;
  end
  return count;
endfunction

// A channel running in this run: START accepted, no stop record seen yet
function automatic bit mix_running(input int channel);
  return mix_started[channel] && stop_reason[channel] == 0;
endfunction

// Commands may go to a channel once its last near command has its status,
// because the model waits at that epoch for the outcome.
function automatic bit mix_ready(input int channel);
  return mix_waiting_tag[channel] < 0 || status_of[channel].exists(mix_waiting_tag[channel]);
endfunction

// A STOP that came back LATE leaves the channel running.
function automatic bit mix_stop_live(input int channel);
  return mix_stop_pushed[channel] && !(status_of[channel].exists(mix_stop_tag[channel]) &&
                                       status_of[channel][mix_stop_tag[channel]] == STATUS_LATE);
endfunction

function automatic bit mix_has_tags(input int channel);
  return mix_next_tag[channel] < MIX_TAG_LIMIT;
endfunction

function automatic bit mix_is_used(input int channel);
  foreach (mix_used[k]) if (mix_used[k] == channel) return 1'b1;
  return 1'b0;
endfunction

function automatic int mix_pick(input int candidates[$]);
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size() - 1)];
endfunction

function automatic void mix_running_list(output int candidates[$], input bit need_ready = 1'b1,
                                         input bit need_no_stop = 1'b1);
  candidates.delete();
  foreach (mix_used[k]) begin
    int channel = mix_used[k];

    if (!mix_running(channel) || !mix_has_tags(channel)) continue;
    // The model stops a start outside the intact window at the push, the
    // block only at its dispatch, so such a channel takes no commands.
    if (mix_stale[channel]) continue;
    if (need_ready && !mix_ready(channel)) continue;
    if (need_no_stop && mix_stop_live(channel)) continue;
    candidates.push_back(channel);
  end
endfunction

// Class of a command on a running channel, from section 5.3: c is at least
// the newest dump seen before the push, and below epoch_bound after it.
function automatic mix_class_e mix_deadline_class(input longint target, input longint lower,
                                                  input int channel);
  longint upper = longint'(epoch_bound(channel)) - 1;

  if (target >= upper + 2) return MIX_FAR;
  if (target < lower) return MIX_LATE;
  return MIX_NEAR;
endfunction

// ============================================================================
// Pushes
// ============================================================================

// Pushes one command with the next tag of the channel and records what the
// specification allows for it. The plain mix keeps tags apart across runs,
// and the variants start each run's tags again at 0.
task automatic mix_push(input int channel, input logic [3:0] opcode, input int argument,
                        input longint target, input logic [63:0] payload,
                        input mix_class_e kind, output logic [1:0] resp);
  mix_push_t push;
  longint lower = (last_dump_epoch[channel] >= 0) ? last_dump_epoch[channel] :
      longint'(plans.exists(channel) ? plans[channel].first_epoch : 0) - 1;
  int unsigned accepted_before = mix_accepted;
  int unsigned seen_before = mix_statuses_seen();

  push.channel = channel;
  push.run = mix_run[channel];
  push.tag = 8'(mix_next_tag[channel]++);
  push.opcode = opcode;
  push.target = target;

  if (loop_watch[channel]) kgl_stream_command(channel, int'(opcode), argument, int'(push.tag));
  fw_push(channel, opcode, argument, push.tag, 32'(target), payload, resp);
  push.refused = resp != RESP_OKAY;

  // Section 5.4: a refusal means 256 queued commands, and the commands
  // without a status seen yet can only be more.
  if (push.refused) begin
    mix_refused++;
    mix_refused_at = u_watchdog.cycles;
    if (accepted_before - seen_before < COMMAND_QUEUE_DEPTH) begin
      fail($sformatf(
           "push to channel %0d refused with at most %0d commands queued (%0d accepted, %0d statuses seen)",
           channel, accepted_before - seen_before, accepted_before, seen_before));
    end
  end else begin
    mix_accepted++;
  end

  if (kind == MIX_FAR || kind == MIX_NEAR || kind == MIX_LATE) begin
    kind = mix_deadline_class(target, lower, channel);
  end
  push.kind = kind;
  mix_pushes.push_back(push);
  if (!mix_class_count.exists(int'(kind))) mix_class_count[int'(kind)] = 0;
  mix_class_count[int'(kind)]++;
  if (push.refused) return;

  if (kind inside {MIX_START, MIX_FAR, MIX_NEAR, MIX_LATE}) begin
    mix_prev_epoch[channel] = target;
    if (opcode == OPCODE_STOP) begin
      mix_stop_pushed[channel] = 1'b1;
      mix_stop_tag[channel] = int'(push.tag);
    end
  end
  if (kind == MIX_NEAR || kind == MIX_LATE) mix_waiting_tag[channel] = int'(push.tag);
endtask

function automatic logic [31:0] mix_code_rate(input int band);
  logic [31:0] largest = BAND_MAX_CODE_RATE[band];

  return largest - 32'($urandom_range(largest / 10 * 4));
endfunction

// Valid command of a random type, at a far, near or late epoch
task automatic mix_command(input int channel);
  int band = plans[channel].band;
  int choice = $urandom_range(99);
  int argument = 0;
  logic [3:0] opcode;
  logic [63:0] payload = 64'd0;
  longint target;
  longint newest = last_dump_epoch[channel];
  logic [1:0] resp;
  int length = int'(mix_words[channel][CH_CODE][13:0]);
  int periods = int'(mix_words[channel][CH_CODE][23:16]);
  int span = 2 * length * periods * 256;

  case ($urandom_range(12))
    0, 7: begin
      opcode  = OPCODE_CODE_RATE;
      payload = {32'd0, mix_code_rate(band)};
    end
    1, 8: begin
      opcode  = OPCODE_CARRIER_RATE;
      payload = {32'd0, 32'($signed(32'($urandom_range(400_000_000))) - 200_000_000)};
    end
    2, 9: begin
      opcode  = OPCODE_SLEW;
      payload = {32'd0, 32'($urandom_range(2 * span)) - 32'(span)};
    end
    3, 10: begin
      opcode  = OPCODE_TAP_OFFSETS;
      payload = {
        16'($urandom_range(4096)) - 16'd2048,
        16'($urandom_range(4096)) - 16'd2048,
        16'($urandom_range(4096)) - 16'd2048,
        16'($urandom_range(4096)) - 16'd2048
      };
    end
    4, 11: begin
      opcode   = OPCODE_LOOP_MODE;
      argument = $urandom_range(LOOP_TRACKING);
    end
    5: begin
      opcode  = OPCODE_BANDWIDTH;
      payload = {56'd0, 8'(MIX_FIRST_ENTRY + $urandom_range(MIX_ENTRIES - 1))};
    end
    default: opcode = OPCODE_STOP;
  endcase

  // Far epochs are never late, near ones may be, and late ones are below
  // the newest dump. A far command holds off near ones until the channel
  // has passed it, so some channels take near and late ones only.
  // With TICs the model must not take a channel back past a latch it gave,
  // so commands go to epochs the channel cannot have reached.
  if (mix_far_only) begin
    choice = 99;
    // Far STOPs wait for epochs, so most are made rate commands to keep
    // channels running between restarts.
    if (opcode == OPCODE_STOP && $urandom_range(2) != 0) begin
      opcode  = OPCODE_CARRIER_RATE;
      payload = {32'd0, 32'($signed(32'($urandom_range(400_000_000))) - 200_000_000)};
    end
  end
  if (mix_near_only[channel] && !mix_far_only) begin
    choice = choice % 60;
    if (choice < 20 && newest - 1 < mix_prev_epoch[channel]) return;
    if (!(newest >= 0 && newest + 1 >= mix_prev_epoch[channel])) return;
  end
  if (choice < 20 && newest - 1 >= mix_prev_epoch[channel]) begin
    target = mix_prev_epoch[channel] + longint'($urandom_range(int'(newest - 1 -
                                                                    mix_prev_epoch[channel])));
  end else if (choice < 60 && newest >= 0 && newest + 1 >= mix_prev_epoch[channel]) begin
    target = newest + 1 + longint'($urandom_range(1));
  end else begin
    target = longint'(epoch_bound(channel)) + 2 + longint'($urandom_range(1));
  end
  if (target < mix_prev_epoch[channel]) target = mix_prev_epoch[channel];
  mix_push(channel, opcode, argument, target, payload, MIX_FAR, resp);
endtask

// Command that fails the entry checks of section 5.2
task automatic mix_bad_command(input int channel, input bit running);
  logic [3:0] opcode = OPCODE_CARRIER_RATE;
  int argument = 0;
  logic [63:0] payload = {32'd0, $urandom};
  longint target = running ? mix_prev_epoch[channel] + 1 : longint'($urandom_range(1000));
  int band = mix_started[channel] ? plans[channel].band : 0;
  mix_class_e kind = MIX_FIELD;
  logic [1:0] resp;

  case ($urandom_range(running ? 7 : 6))
    0: opcode = 4'($urandom_range(1) == 0 ? 0 : 9 + $urandom_range(6));
    1: argument = 1 + $urandom_range(14);
    // An idle channel has no sub-band, so its rate limit is not known.
    2: begin
      if (running) begin
        opcode  = OPCODE_CODE_RATE;
        payload = {32'd0, BAND_MAX_CODE_RATE[band] + 32'd1 + 32'($urandom_range(1000))};
      end else begin
        opcode = 4'd15;
      end
    end
    3: begin
      opcode  = OPCODE_BANDWIDTH;
      payload = {56'd0, 8'(16 + $urandom_range(239))};
    end
    4: begin
      opcode   = OPCODE_LOOP_MODE;
      argument = 4 + $urandom_range(11);
      payload  = 64'd0;
    end
    5: begin
      opcode  = OPCODE_TAP_OFFSETS;
      payload = {16'd512, 16'd64, 16'(-64), 16'(-2049 - $urandom_range(2000))};
    end
    6: begin
      kind = running ? MIX_NOT_IDLE : MIX_IDLE;
      if (running) begin
        opcode  = OPCODE_START;
        payload = 64'(feed_newest[band] + BLOCK_SAMPLES);
      end else begin
        opcode  = OPCODE_SLEW;
        payload = {32'd0, 32'd256};
      end
    end
    default: begin
      kind = MIX_ORDER;
      if (mix_prev_epoch[channel] < 1) begin
        kind = MIX_FIELD;
        argument = 1;
      end else begin
        target = mix_prev_epoch[channel] - 1 - longint'($urandom_range(
            int'(mix_prev_epoch[channel] - 1 < 4 ? mix_prev_epoch[channel] - 1 : 4)));
      end
    end
  endcase
  mix_push(channel, opcode, argument, target, payload, kind, resp);
endtask

// ============================================================================
// Channels
// ============================================================================

function automatic void mix_channel_words(input int band, output channel_words_t words,
                                          output bit tracking);
  int periods = 1 + $urandom_range(2);
  int length = (BAND_MIN_CHIPS[band] + periods - 1) / periods + $urandom_range(200 / periods);
  logic [31:0] rate = mix_code_rate(band);

  random_channel_words(band, length, periods, rate, CODE_WORDS_RANDOM, words);
  tracking = $urandom_range(2) == 0;
  words[CH_CTRL][8:7] = tracking ? 2'(LOOP_TRACKING) : 2'(LOOP_OPEN);
  words[CH_CTRL][23:16] = 8'(MIX_FIRST_ENTRY + $urandom_range(MIX_ENTRIES - 1));
  words[LOOP_CH_AIDING] = $urandom_range(32'h0100_0000);
endfunction

// Configures and starts a channel on a random sub-band, in the future or
// in the recent past, on any lane
task automatic mix_start(input int channel);
  int band = $urandom_range(BANDS - 1);
  channel_words_t words;
  bit tracking;
  longint unsigned start;
  longint unsigned epoch = longint'($urandom_range(1_000_000));
  channel_plan_t plan;
  logic [1:0] resp;
  bit stale;

  if (mix_force_stale) band = L5_BAND;
  mix_channel_words(band, words, tracking);

  // A start sample this far back lies outside the intact window at any
  // dispatch, so the channel must stop with OVERRUN at once (section 4.7).
  stale = mix_stale_starts && (mix_force_stale || $urandom_range(2) == 0) &&
      feed_newest[band] > longint'(MIX_STALE_BLOCKS_MAX + 8) * BLOCK_SAMPLES;
  if (stale) begin
    start = ((feed_newest[band] - longint'($urandom_range(MIX_STALE_BLOCKS_MAX,
                                                          MIX_STALE_BLOCKS_MIN)) * BLOCK_SAMPLES) &
             ~longint'(7)) + longint'($urandom_range(7));
  end else if ($urandom_range(3) == 0 && feed_newest[band] > 3 * BLOCK_SAMPLES) begin
    start = ((feed_newest[band] - longint'((1 + $urandom_range(1)) * BLOCK_SAMPLES)) &
             ~longint'(7)) + longint'($urandom_range(7));
  end else begin
    start = future_start(band, 1 + $urandom_range(2), $urandom_range(7));
  end

  // After a restart by ENABLE, starts are kept off the blocks before the
  // first complete block, so that those runs correlate. A start after the
  // core reset can still fall there and stop with OVERRUN at once.
  if (!stale && mix_timebase_restarts != 0) begin
    longint unsigned first_whole = (timebase_count / BAND_DECIMATION[band] / BLOCK_SAMPLES + 2) *
        BLOCK_SAMPLES;

    if (start < first_whole) start = first_whole + longint'($urandom_range(2047));
  end

  mix_words[channel] = words;
  mix_rate_low[channel] = BAND_MAX_CODE_RATE[band] - BAND_MAX_CODE_RATE[band] / 10 * 4;
  mix_waiting_tag[channel] = -1;
  mix_stop_pushed[channel] = 1'b0;
  mix_near_only[channel] = $urandom_range(1);
  mix_prev_epoch[channel] = longint'(epoch);
  mix_gap_run[channel] = 1'b0;
  loop_watch[channel] = 1'b1;
  loop_written_epoch[channel] = -1;
  foreach (words[word]) kgl_stream_config(channel, word, words[word]);
  fw_configure(channel, words);

  // fw_start would push with a tag of its own, so the plan is set here.
  plan.band = band;
  plan.start = start;
  plan.first_epoch = 32'(epoch);
  plan.min_chips = BAND_MIN_CHIPS[band];
  plan.max_rate = BAND_MAX_CODE_RATE[band];
  plans[channel] = plan;
  dumps_received[channel] = 0;
  last_dump_epoch[channel] = -1;
  stop_reason[channel] = 0;
  status_of[channel].delete();
  received[channel].delete();
  mix_started[channel] = 1'b1;
  mix_stale[channel] = stale;
  if (mix_tics) begin
    time_note_stops();
    time_stop_reported[channel] = 1'b0;
  end
  if (mix_reuse_tags) mix_next_tag[channel] = 0;
  mix_push(channel, OPCODE_START, 0, longint'(epoch), 64'(start), MIX_START, resp);
  if (mix_tics && resp == RESP_OKAY) kgt_channel_start(channel, u_monitor.count);
  // A full queue refuses the START as well, and the channel stays idle.
  if (resp != RESP_OKAY) begin
    mix_started[channel] = 1'b0;
    $display("tb_top: START of channel %0d refused on a full queue", channel);
    return;
  end
  if (stale) mix_stale_count++;

  // A start in an earlier timebase is outside the intact window as well,
  // which the model shows by stopping the channel at once.
  if (!stale && !kgm_chan_active(channel)) mix_stale[channel] = 1'b1;

  // A STOP for the start epoch before the first sample is applied (no
  // dumps) or late (section 5.3).
  if (mix_early_stops && start > feed_newest[band] && $urandom_range(5) == 0) begin
    mix_push(channel, OPCODE_STOP, 0, longint'(epoch), 64'd0, MIX_NEAR, resp);
    mix_early_stop_count++;
  end
  $display("tb_top: channel %0d run %0d: band %0d, %0d x %0d chips, %s, start %0d%s, epoch %0d",
           channel, mix_run[channel], band, words[CH_CODE][23:16], words[CH_CODE][13:0],
           tracking ? "tracking" : "open loop", start, stale ? " (outside the intact window)" : "",
           epoch);
endtask

// Checks every command of the channel's run once its records are in, then
// opens the next run. Section 5.3 gives one status per accepted command,
// none for a refused push, and the codes allowed for each class.
function automatic void mix_close_run(input int channel, input bit reset = 1'b0);
  int stop_index = -1;
  longint stop_epoch = -1;
  record_t stop = '0;
  int run = mix_run[channel];

  for (int k = 0; k < received[channel].size(); k++) begin
    if (record_kind(received[channel][k]) == KIND_STOP && stop_index < 0) begin
      stop_index = k;
      stop = received[channel][k];
      stop_epoch = longint'(record_epoch(stop));
    end
  end
  // Dumps discarded by a ring error leave gaps that the scoreboard counted
  if (mix_started[channel] && !mix_gap_run[channel]) check_dump_sequence(channel, stop_index >= 0);
  if (mix_started[channel] && mix_check_overruns && !reset) mix_check_stop(channel, stop_index, stop);

  foreach (mix_pushes[p]) begin
    mix_push_t push = mix_pushes[p];
    int count = 0;
    int code = -1;
    int index = -1;
    bit ok;
    string where;

    if (push.channel != channel || push.run != run) continue;
    for (int k = 0; k < received[channel].size(); k++) begin
      if (record_kind(received[channel][k]) == KIND_STATUS &&
          record_tag(received[channel][k]) == int'(push.tag)) begin
        count++;
        code  = record_code(received[channel][k]);
        index = k;
      end
    end
    where = $sformatf("channel %0d run %0d tag %0d (opcode %0d, epoch %0d, class %s)", channel,
                      run, push.tag, push.opcode, push.target, push.kind.name());
    if (push.refused) begin
      if (count != 0) fail($sformatf("%s: refused push has %0d status records", where, count));
      continue;
    end
    if (count != 1) begin
      if (!(reset && count == 0)) fail($sformatf("%s: %0d status records", where, count));
      continue;
    end
    if (!mix_status_count.exists(code)) mix_status_count[code] = 0;
    mix_status_count[code]++;

    case (push.kind)
      MIX_START:    ok = code == STATUS_APPLIED;
      MIX_FAR:      ok = code == STATUS_APPLIED || (code == STATUS_STOPPED && stop_index >= 0);
      MIX_NEAR:
      ok = code == STATUS_APPLIED || code == STATUS_LATE ||
          (code == STATUS_STOPPED && stop_index >= 0);
      MIX_LATE:     ok = code == STATUS_LATE || (code == STATUS_STOPPED && stop_index >= 0);
      MIX_ORDER:    ok = code == STATUS_OUT_OF_ORDER;
      MIX_FIELD:    ok = code == STATUS_BAD_FIELD;
      MIX_NOT_IDLE: ok = code == STATUS_NOT_IDLE;
      default:      ok = code == STATUS_OUT_OF_ORDER;
    endcase

    // A far command before the epoch of a STOP that was reached is applied,
    // and one past it is retired.
    if (ok && push.kind == MIX_FAR && stop_index >= 0 &&
        stop_reason[channel] == STOP_COMMAND && push.opcode != OPCODE_STOP) begin
      if (push.target < stop_epoch) ok = code == STATUS_APPLIED;
      else if (push.target > stop_epoch) ok = code == STATUS_STOPPED;
    end

    // An overrun or restart ends the epoch in progress. Earlier epochs were
    // dumped, so their commands were not retired, and an epoch past the next
    // one cannot have begun.
    if (ok && mix_check_overruns && stop_index >= 0 && stop_reason[channel] != STOP_COMMAND &&
        push.kind inside {MIX_FAR, MIX_NEAR, MIX_LATE}) begin
      if (push.target < stop_epoch) ok = code != STATUS_STOPPED;
      else if (push.target == stop_epoch + 1) ok = code != STATUS_APPLIED;
      else if (push.target > stop_epoch + 1) ok = code == STATUS_STOPPED;
    end
    if (!ok) fail($sformatf("%s: status %0d", where, code));
    if (code == STATUS_STOPPED && index < stop_index) begin
      fail($sformatf("%s: STOPPED status ahead of the channel-stop record", where));
    end
  end

  // Rate reads that matched nothing fail unless the channel had stopped
  // by the newest sample fed at the response
  foreach (mix_rate_suspects[k]) begin
    mix_rate_read_t read = mix_rate_suspects[k];

    if (read.channel != channel || read.run != run || reset) continue;
    if (stop_index < 0 || stop_next_sample(stop) > read.last) begin
      fail($sformatf(
           "channel %0d run %0d: CH_CODE_RATE 0x%08h and CH_CARRIER_RATE 0x%08h, not both in use up to sample %0d",
           channel, run, read.code, read.carrier, read.last));
    end
  end

  if (mix_started[channel] && stop_index >= 0) begin
    mix_end_reason[channel][run] = stop_reason[channel];
    if (stop_reason[channel] == STOP_OVERRUN) begin
      mix_archived_overruns++;
      if (mix_overrun_tally[channel] < 255) mix_overrun_tally[channel]++;
    end
  end
  mix_archived_statuses += mix_status_records(channel);
  received[channel].delete();
  status_of[channel].delete();
  mix_started[channel] = 1'b0;
  mix_run[channel]++;
  mix_waiting_tag[channel] = -1;
  mix_prev_epoch[channel] = 0;
endfunction

// A run that overran: its stop record names the epoch after its last dump
// (or its start epoch) and a next sample past its dumps. A run started
// outside the intact window stops at its start sample without dumps.
function automatic void mix_check_stop(input int channel, input int stop_index,
                                       input record_t stop);
  channel_plan_t plan = plans[channel];
  bit dumped = dumps_received[channel] != 0;
  longint unsigned dumped_to = dumped ? last_dump_sample[channel] + 1 : plan.start;
  longint due_epoch = dumped ? last_dump_epoch[channel] + 1 : longint'(plan.first_epoch);
  string where = $sformatf("channel %0d run %0d", channel, mix_run[channel]);

  if (mix_stale[channel]) begin
    if (stop_index < 0 || record_code(stop) != STOP_OVERRUN ||
        record_epoch(stop) != longint'(plan.first_epoch) || stop_next_sample(stop) != plan.start ||
        dumped) begin
      fail($sformatf("%s: start %0d outside the intact window ended with %0d dumps and %s", where,
                     plan.start, dumps_received[channel],
                     stop_index < 0 ? "no stop record" : record_text(stop)));
    end
    return;
  end
  if (stop_index < 0 || record_code(stop) != STOP_OVERRUN) return;
  if (longint'(record_epoch(stop)) != due_epoch || stop_next_sample(stop) < dumped_to) begin
    fail($sformatf("%s: %s after dumps up to epoch %0d and sample %0d", where, record_text(stop),
                   due_epoch - 1, dumped_to - 1));
  end
endfunction

// Every accepted command of the run has its status and every record of the
// channel has been compared
function automatic bit mix_run_settled(input int channel);
  foreach (mix_pushes[p]) begin
    if (mix_pushes[p].channel == channel && mix_pushes[p].run == mix_run[channel] &&
        !mix_pushes[p].refused && !status_of[channel].exists(int'(mix_pushes[p].tag))) begin
      return 1'b0;
    end
  end
  return hw_pending[channel].size() == 0;
endfunction

// ============================================================================
// Register reads
// ============================================================================

task automatic mix_read_registers();
  logic [31:0] value;
  int unsigned seen;
  int unsigned accepted;
  int candidates[$];
  int channel;

  mix_register_reads++;
  if (mix_check_rates && $urandom_range(9) == 0) begin
    mix_running_list(candidates, 1'b0, 1'b0);
    channel = mix_pick(candidates);
    if (channel >= 0) mix_read_rates(channel);
    return;
  end
  case ($urandom_range(8))
    0: begin
      seen = mix_statuses_seen();
      u_axil.read(REG_CMD_LEVEL, value);
      accepted = mix_accepted;
      if (value > COMMAND_QUEUE_DEPTH || value > accepted - seen) begin
        fail($sformatf("CMD_LEVEL %0d with %0d accepted and %0d statuses seen", value, accepted,
                       seen));
      end
    end
    1: u_axil.read_expect(REG_CMD_REFUSED, mix_refused);
    2: begin
      seen = mix_overruns_seen();
      u_axil.read(REG_OVERRUN_COUNT, value);
      if (value < seen) fail($sformatf("OVERRUN_COUNT %0d with %0d overrun stops seen", value, seen));

      // Only channels still running by the response can add to it
      if (mix_check_overruns) begin
        int unsigned running = 0;

        foreach (mix_used[k]) if (mix_running(mix_used[k])) running++;
        if (value > mix_overruns_seen() + running) begin
          fail($sformatf("OVERRUN_COUNT %0d with %0d overrun stops seen and %0d channels running",
                         value, mix_overruns_seen(), running));
        end
      end
    end
    3: begin
      mix_active_read_t read;
      int unsigned upper = 0;

      foreach (mix_used[k]) if (mix_running(mix_used[k])) upper++;
      u_axil.read(REG_ACTIVE_CHANNELS, value);
      read.value = value[7:0];
      read.lower = 0;
      foreach (mix_used[k]) begin
        if (mix_running(mix_used[k]) && !mix_stop_pushed[mix_used[k]]) read.lower++;
      end
      mix_active_reads.push_back(read);
      if (value[7:0] > upper) begin
        fail($sformatf("ACTIVE_CHANNELS %0d with at most %0d channels running", value[7:0], upper));
      end
    end
    4: mix_read_engines();
    5, 6: begin
      foreach (mix_used[k]) if (mix_started[mix_used[k]]) candidates.push_back(mix_used[k]);
      channel = mix_pick(candidates);
      if (channel < 0) return;
      if ($urandom_range(1) == 0) mix_read_state(channel);
      else mix_read_epoch(channel);
    end
    7: mix_read_newest($urandom_range(BANDS - 1));
    default: begin
      mix_running_list(candidates, 1'b0, 1'b1);
      channel = mix_pick(candidates);
      if (channel >= 0) mix_window_refused(channel);
    end
  endcase
endtask

// Busy never exceeds total, never falls, and total counts the cycles since
// the clear (section 8.4).
task automatic mix_read_engines();
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    longint unsigned busy;
    longint unsigned total;
    longint unsigned issued = u_watchdog.cycles;
    longint unsigned returned;

    fw_read_engine(engine, busy, total);
    returned = u_watchdog.cycles;
    if (busy > total || busy < mix_busy_last[engine] ||
        total + MIX_COUNTER_SLACK < issued - mix_clear_done ||
        total > returned - mix_clear_issued + MIX_COUNTER_SLACK) begin
      fail($sformatf(
           "engine %0d: busy %0d, total %0d, %0d to %0d cycles since the clear, busy %0d before",
           engine, busy, total, issued - mix_clear_done, returned - mix_clear_issued,
           mix_busy_last[engine]));
    end
    mix_busy_last[engine] = busy;
  end
endtask

// CH_STATE: the loop fields against the stream model, and the active bit,
// stop reason and overrun count of an idle channel
task automatic mix_read_state(input int channel);
  logic [31:0] state;
  bit running = mix_running(channel);
  bit stop_pushed = mix_stop_pushed[channel];

  if (loop_watch[channel]) begin
    loop_check_state(channel, "in mixed traffic");
    state = loop_state_read[channel];
  end else begin
    fw_read_channel_word(channel, CH_STATE, state);
  end
  if (running) begin
    mix_state_reads.push_back('{channel, mix_run[channel], stop_pushed, state});
  end else if (state[0] || int'(state[3:1]) != stop_reason[channel]) begin
    fail($sformatf("channel %0d: CH_STATE 0x%08h after a stop with reason %0d", channel, state,
                   stop_reason[channel]));
  end
  if (mix_check_overruns) mix_check_overrun_field(channel, state, running);
endtask

// Overrun stops of CH_STATE: those of the closed runs, plus the current
// run's once its OVERRUN stop is seen. A running channel can overrun
// during the read.
function automatic void mix_check_overrun_field(input int channel, input logic [31:0] state,
                                                input bit running);
  int unsigned closed = mix_overrun_tally[channel];
  int unsigned expected = closed;

  if (!running && mix_started[channel] && stop_reason[channel] == STOP_OVERRUN) expected++;
  if (expected > 255) expected = 255;
  if (state[15:8] == 8'(expected)) return;
  if (running && closed < 255 && state[15:8] == 8'(closed + 1)) return;
  fail($sformatf("channel %0d: CH_STATE 0x%08h with %0d overrun stops seen%s", channel, state,
                 expected, running ? " while running" : ""));
endfunction

// CH_CODE_RATE and CH_CARRIER_RATE of a running channel: the rates the
// model gives one of its samples from the end of the newest dump seen to
// the newest sample fed at the response (section 4.2)
task automatic mix_read_rates(input int channel);
  longint unsigned first = (dumps_received[channel] != 0) ? last_dump_sample[channel] :
      plans[channel].start;
  int run = mix_run[channel];
  logic [31:0] code;
  logic [31:0] carrier;
  longint unsigned last;
  int found;

  fw_read_channel_word(channel, LOOP_CH_CODE_RATE, code);
  fw_read_channel_word(channel, LOOP_CH_CARRIER_RATE, carrier);
  last = feed_newest[plans[channel].band];
  found = kgm_chan_rates_in_use(channel, first, last, code, carrier);
  if (found[1:0] == 2'b11) begin
    mix_rate_checked++;
  end else if (!found[2]) begin
    mix_rate_unknown++;
  end else begin
    mix_rate_suspects.push_back('{channel, run, last, code, carrier});
  end
endtask

// CH_EPOCH lies between the newest dump seen and the epoch bound
task automatic mix_read_epoch(input int channel);
  logic [31:0] value;
  longint newest = last_dump_epoch[channel];
  bit running = mix_running(channel);

  fw_read_channel_word(channel, MIX_CH_EPOCH, value);
  if (newest < 0) return;
  if (running ? (longint'(value) < newest || longint'(value) >= longint'(epoch_bound(channel))) :
      longint'(value) != newest) begin
    fail($sformatf("channel %0d: CH_EPOCH %0d, newest dump seen %0d, bound %0d", channel, value,
                   newest, epoch_bound(channel)));
  end
endtask

// RING_NEWEST: at least the block of every dumped sample of the sub-band,
// and no block whose samples have not all been fed (section 3.8)
task automatic mix_read_newest(input int band);
  logic [31:0] value;
  longint unsigned dumped = 0;
  bit have = 1'b0;
  longint unsigned fed_blocks;

  foreach (mix_used[k]) begin
    int channel = mix_used[k];

    // Blocks of an earlier timebase are not complete in this one.
    if ((mix_restart_timebase ? mix_running(channel) : mix_started[channel]) &&
        plans[channel].band == band && dumps_received[channel] != 0 &&
        last_dump_sample[channel] >= dumped) begin
      dumped = last_dump_sample[channel];
      have   = 1'b1;
    end
  end
  u_axil.read(REG_RING_NEWEST + 16'(4 * band), value);
  fed_blocks = (feed_newest[band] + 1) / BLOCK_SAMPLES;
  if ((have && value < 32'(dumped / BLOCK_SAMPLES)) || (value != 0 && longint'(value) >= fed_blocks)) begin
    fail($sformatf("RING_NEWEST[%0d] %0d, newest dumped sample %0d, %0d blocks fed", band, value,
                   dumped, fed_blocks));
  end
endtask

// A window write to an active channel returns SLVERR and changes nothing
task automatic mix_window_refused(input int channel);
  int word = ($urandom_range(1) == 0) ? CH_START_CODE_RATE : CH_START_FRACTION;
  logic [31:0] value;

  u_axil.write(REG_CH_SELECT, 32'(channel));
  u_axil.write(REG_CH_WORD, 32'(word));
  u_axil.check_bresp = 1'b0;
  u_axil.write(REG_CH_DATA, ~mix_words[channel][word]);
  u_axil.check_bresp = 1'b1;

  // Only an overrun can have made the channel idle, which the end of the
  // run shows.
  if (u_axil.last_bresp != RESP_SLVERR) begin
    mix_window_accepted.push_back(channel);
    mix_window_accepted.push_back(mix_run[channel]);
    mix_words[channel][word] = ~mix_words[channel][word];
    kgm_chan_config(channel, word, mix_words[channel][word]);
    return;
  end
  fw_read_channel_word(channel, word, value);
  mix_window_refusals++;
  if (value != mix_words[channel][word]) begin
    fail($sformatf("channel %0d: window word %0d reads 0x%08h after a refused write, 0x%08h set",
                   channel, word, value, mix_words[channel][word]));
  end
endtask

// ============================================================================
// Ring hold
// ============================================================================

// Firmware clears ENABLE of the dump ring, which holds its writer and so the
// engines (section 7.1), for longer than the L5/E5a ring takes to be
// written over. Channels then overrun, and no record is dropped.
task automatic mix_ring_hold();
  int blocks = $urandom_range(MIX_HOLD_BLOCKS_MAX, MIX_HOLD_BLOCKS_MIN);
  int unsigned overruns_before = mix_overruns_seen();
  logic [31:0] write_pointer;
  logic [31:0] held_pointer;

  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), held_pointer);
  wait_core(band_cycles(L5_BAND, longint'(blocks) * BLOCK_SAMPLES));
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  if (write_pointer != held_pointer) begin
    fail($sformatf("dump ring write pointer moved from 0x%0h to 0x%0h while disabled", held_pointer,
                   write_pointer));
  end
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  mix_holds++;
  $display("tb_top: dump ring held for %0d L5/E5a blocks, %0d overrun stops seen since", blocks,
           mix_overruns_seen() - overruns_before);
endtask

// ============================================================================
// Queue pressure
// ============================================================================

// STOPs a few epochs ahead on some channels, then commands past them until
// the queue is full, then two more pushes, one with a bad field. The filled
// commands retire with STOPPED when the channels stop.
task automatic mix_fill_queue(output bit done);
  int candidates[$];
  int fillers[$];
  logic [1:0] resp = RESP_OKAY;
  longint stop_epoch[int];
  int pushes = 0;
  int channel;
  logic [31:0] level;
  int unsigned seen;

  done = 1'b0;
  mix_running_list(candidates);
  candidates.shuffle();
  foreach (candidates[k]) begin
    if (fillers.size() < MIX_FILL_CHANNELS && mix_next_tag[candidates[k]] < MIX_FILL_TAG_LIMIT) begin
      fillers.push_back(candidates[k]);
    end
  end
  if (fillers.size() < 2) return;
  done = 1'b1;

  foreach (fillers[k]) begin
    channel = fillers[k];
    stop_epoch[channel] = longint'(epoch_bound(channel)) + 8;
    mix_push(channel, OPCODE_STOP, 0, stop_epoch[channel], 64'd0, MIX_FAR, resp);
    if (resp != RESP_OKAY) return;
  end

  while (resp == RESP_OKAY && pushes < MIX_FILL_MAX_PUSHES) begin
    channel = fillers[pushes % fillers.size()];
    if (!mix_has_tags(channel) || !mix_running(channel)) break;
    mix_push(channel, OPCODE_CARRIER_RATE, 0, stop_epoch[channel] + 1 + pushes, {32'd0, $urandom},
             MIX_FAR, resp);
    pushes++;
  end
  if (resp == RESP_OKAY) begin
    if (pushes >= MIX_FILL_MAX_PUSHES) begin
      fail($sformatf("queue still took pushes after %0d filling commands", pushes));
    end else begin
      $display("tb_top: queue filling ended after %0d pushes, before the queue was full", pushes);
    end
    return;
  end
  mix_full_refusals++;

  // A full queue refuses before the entry checks (section 5.2). Commands
  // of other channels retire meanwhile, so the queue is topped up until a
  // bad command meets it full.
  mix_running_list(candidates);
  channel = mix_pick(candidates);
  for (int attempt = 0; channel >= 0 && attempt < MIX_FILL_CHANNELS * 4; attempt++) begin
    int filler = fillers[attempt % fillers.size()];

    mix_push(channel, OPCODE_BANDWIDTH, 0, mix_prev_epoch[channel] + 1, 64'd99, MIX_FIELD, resp);
    if (resp != RESP_OKAY) begin
      mix_full_bad_refusals++;
      break;
    end
    while (resp == RESP_OKAY && mix_has_tags(filler) && mix_running(filler)) begin
      mix_push(filler, OPCODE_CARRIER_RATE, 0, mix_prev_epoch[filler] + 1, {32'd0, $urandom},
               MIX_FAR, resp);
    end
    if (resp == RESP_OKAY) break;
    mix_full_refusals++;
  end

  seen = mix_statuses_seen();
  u_axil.read(REG_CMD_LEVEL, level);
  $display("tb_top: queue full after %0d filling pushes on %0d channels, CMD_LEVEL %0d", pushes,
           fillers.size(), level);
  if (level > COMMAND_QUEUE_DEPTH || level > mix_accepted - seen) begin
    fail($sformatf("CMD_LEVEL %0d on a full queue, %0d accepted, %0d statuses seen", level,
                   mix_accepted, seen));
  end
  u_axil.read_expect(REG_CMD_REFUSED, mix_refused);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_CMD_REFUSED, 32'(1) << INT_CMD_REFUSED);
endtask

// Code-memory load above the words the channels use, for manager reads
// under backpressure
task automatic mix_load_code();
  logic [127:0] image[$];

  repeat (16 + $urandom_range(80)) image.push_back({$urandom, $urandom, $urandom, $urandom});
  acq_load_code(MIX_LOAD_FIRST_WORD + $urandom_range(1000), image);
endtask

// ============================================================================
// Background
// ============================================================================

// Random ready and valid rates, latency and stalls on the AXI4 memory
task automatic mix_backpressure();
  while (!mix_quiet) begin
    wait_core($urandom_range(3000, 300));
    u_memory.ready_percent = $urandom_range(100, 25);
    u_memory.valid_percent = $urandom_range(100, 25);
    u_memory.latency_max = $urandom_range(120, 8);
    if ($urandom_range(2) == 0) begin
      case ($urandom_range(4))
        0:       u_memory.stall("aw", $urandom_range(1500, 50));
        1:       u_memory.stall("w", $urandom_range(1500, 50));
        2:       u_memory.stall("ar", $urandom_range(1500, 50));
        3:       u_memory.stall("b", $urandom_range(1500, 50));
        default: u_memory.stall("r", $urandom_range(1500, 50));
      endcase
    end
  end
  u_memory.ready_percent = 70;
  u_memory.valid_percent = 80;
  u_memory.latency_max = 40;
  mix_backpressure_done = 1'b1;
endtask

// Ring captures of random sub-bands, each searched against one spectrum,
// and now and then a raw capture
task automatic mix_acquisition();
  acq_outcome_t outcome;
  logic [31:0] code[8];
  logic [31:0] words[$];
  int log2 = 11 + $urandom_range(1);
  int points = 1 << log2;
  int doppler_bins = 2 + $urandom_range(4);
  int length = MIX_ACQ_BLOCKS << log2;

  acq_code_words(acq_ca_code(), code);
  acq_code(code);
  acq_settings(log2, MIX_ACQ_BLOCKS, doppler_bins, 32'h0, 32'h0, length, 0, 1 + $urandom_range(3));
  acq_run(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), "spectrum build", 20 * points + 20000,
          outcome);
  for (int d = 0; d < doppler_bins; d++) words.push_back($urandom);
  acq_doppler_list(words);

  while (outcome.ok && !mix_acq_stop) begin
    int band = $urandom_range(BANDS - 1);
    bit raw = $urandom_range(3) == 0;
    string label = raw ? "raw capture" : $sformatf("capture of sub-band %0d", band);

    wait_core($urandom_range(20000));
    acq_run(acq_ctrl(KGA_JOB_CAPTURE, raw ? ACQ_SOURCE_RAW : band, 1'($urandom), 1'b0), label,
            2 * band_cycles(band, length) + 40000, outcome);
    if (!outcome.ok) break;
    mix_captures++;
    if (outcome.status != KGA_STATUS_DONE) begin
      fail($sformatf("%s ended with status %0d", label, outcome.status));
    end
    if (raw) continue;
    acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'($urandom)), "search",
            longint'(doppler_bins + 1) * MIX_ACQ_BLOCKS * points + 100000, outcome);
    if (outcome.ok) mix_searches++;
  end
  mix_acq_done = 1'b1;
endtask

// ============================================================================
// Phases
// ============================================================================

task automatic mix_bandwidth_table();
  loop_gains_t gains;

  // Entries of different gains for epochs near 1,300 samples
  for (int entry = 0; entry < MIX_ENTRIES; entry++) begin
    gains = loop_plain_design(0.005 * (entry + 1), 0.002 * (entry + 1), 0.002 * (entry + 1));
    fw_bw_entry(MIX_FIRST_ENTRY + entry, loop_entry(gains, 1300.0));
  end
endtask

// Starts every channel of the set, clears the engine counters and starts
// the background processes
task automatic mix_run_start();
  foreach (mix_used[k]) mix_start(mix_used[k]);
  mix_clear_issued = u_watchdog.cycles;
  u_axil.write(REG_ENG_CLEAR, 32'h1);
  mix_clear_done = u_watchdog.cycles;
  foreach (mix_busy_last[engine]) mix_busy_last[engine] = 0;
  mix_quiet = 1'b0;
  mix_acq_stop = 1'b0;
  mix_acq_done = 1'b0;
  mix_backpressure_done = 1'b0;
  fork
    mix_backpressure();
    mix_acquisition();
  join_none
endtask

task automatic mix_background_stop();
  mix_quiet = 1'b1;
  mix_acq_stop = 1'b1;
  wait (mix_acq_done && mix_backpressure_done);
endtask

task automatic mix_traffic(input longint unsigned cycles);
  longint unsigned traffic_end = u_watchdog.cycles + cycles;
  longint unsigned fill_at = u_watchdog.cycles + cycles / 4 + $urandom_range(cycles / 4);
  longint unsigned hold_at = u_watchdog.cycles + cycles / (MIX_HOLDS_MAX + 1);
  longint unsigned error_at = u_watchdog.cycles + MIX_FIRST_ERROR_CYCLES;
  int candidates[$];

  while (u_watchdog.cycles < traffic_end) begin
    int action = $urandom_range(99);
    int channel;

    wait_core($urandom_range(1500, 50));
    if (mix_ring_holds && mix_holds < MIX_HOLDS_MAX && u_watchdog.cycles >= hold_at) begin
      mix_ring_hold();
      hold_at = u_watchdog.cycles + cycles / (MIX_HOLDS_MAX + 1);
      continue;
    end
    if (mix_restart_timebase && mix_timebase_restarts == 0 &&
        u_watchdog.cycles >= traffic_end - cycles / 2) begin
      mix_timebase_restart();
      continue;
    end
    if (mix_ring_errors && mix_errors_made + mix_errors_skipped < MIX_ERRORS &&
        u_watchdog.cycles >= error_at) begin
      mix_ring_error();
      continue;
    end
    if (mix_stale_starts && mix_stale_count == 0 && u_watchdog.cycles >= traffic_end - cycles / 3) begin
      mix_stale_round();
      continue;
    end
    if (mix_tics && $urandom_range(99) < 4) begin
      mix_tic_action();
      continue;
    end
    if (fill_at != 0 && u_watchdog.cycles >= fill_at) begin
      bit filled;

      mix_fill_queue(filled);
      fill_at = filled ? 0 : u_watchdog.cycles + MIX_FILL_RETRY_CYCLES;
      continue;
    end

    if (action < 45) begin
      mix_running_list(candidates);
      channel = mix_pick(candidates);
      if (channel >= 0) mix_command(channel);
    end else if (action < 55) begin
      mix_running_list(candidates);
      channel = mix_pick(candidates);
      if (channel >= 0) mix_bad_command(channel, 1'b1);
    end else if (action < 60) begin
      // Idle channels, used or not, refuse everything but a START.
      channel = $urandom_range(NUM_CHANNELS - 1);
      if (!mix_started[channel] && mix_next_tag[channel] < MIX_TAG_LIMIT &&
          !mix_is_used(channel)) begin
        mix_bad_command(channel, 1'b0);
      end
    end else if (action < 62) begin
      mix_load_code();
    end else if (action < 68) begin
      // Restart a stopped channel once its run is settled and the queue
      // has room
      candidates.delete();
      foreach (mix_used[k]) begin
        if (mix_next_tag[mix_used[k]] >= MIX_RESTART_TAG_LIMIT ||
            (mix_refused != 0 && u_watchdog.cycles < mix_refused_at + MIX_FULL_HOLD_CYCLES)) begin
          continue;
        end
        if (!mix_started[mix_used[k]] || (stop_reason[mix_used[k]] != 0 &&
                                          mix_run_settled(mix_used[k]))) begin
          candidates.push_back(mix_used[k]);
        end
      end
      channel = mix_pick(candidates);
      if (channel >= 0) begin
        mix_close_run(channel);
        mix_start(channel);
        mix_restarts++;
      end
    end else begin
      mix_read_registers();
    end
  end
endtask

// Restarts one settled channel on L5/E5a with a start outside the intact
// window, where the traffic made none by chance
task automatic mix_stale_round();
  int candidates[$];
  int channel;

  foreach (mix_used[k]) begin
    if (!mix_started[mix_used[k]] || (stop_reason[mix_used[k]] != 0 &&
                                      mix_run_settled(mix_used[k]))) begin
      candidates.push_back(mix_used[k]);
    end
  end
  channel = mix_pick(candidates);
  if (channel < 0) return;
  mix_close_run(channel);
  mix_force_stale = 1'b1;
  mix_start(channel);
  mix_force_stale = 1'b0;
  mix_restarts++;
endtask

// The queue filled in the traffic can stay full until the traffic ends,
// behind channels with long epochs, and refuse every START of the stale
// round. The round is then tried again whenever the queue has room.
task automatic mix_stale_retry();
  longint unsigned limit = u_watchdog.cycles + MIX_STALE_RETRY_CYCLES;
  logic [31:0] level;

  while (mix_stale_count == 0 && u_watchdog.cycles < limit) begin
    u_axil.read(REG_CMD_LEVEL, level);
    if (level < COMMAND_QUEUE_DEPTH) mix_stale_round();
    if (mix_stale_count == 0) wait_core(MIX_STALE_RETRY_INTERVAL);
  end
endtask

// STOPs on every running channel, once its near commands are settled
task automatic mix_stop_all(output bit ok);
  ok = 1'b1;
  foreach (mix_used[k]) begin
    int channel = mix_used[k];
    int status;

    if (!mix_running(channel) || mix_stale[channel]) continue;
    if (!mix_ready(channel)) begin
      wait_status(channel, mix_waiting_tag[channel], band_cycles(plans[channel].band, 6 *
                  epoch_samples(2 * 3 * 712, mix_rate_low[channel])), status, ok);
      if (!ok) return;
    end
    if (mix_stop_pushed[channel] && !status_of[channel].exists(mix_stop_tag[channel])) begin
      wait_status(channel, mix_stop_tag[channel], band_cycles(plans[channel].band, 6 *
                  epoch_samples(2 * 3 * 712, mix_rate_low[channel])), status, ok);
      if (!ok) return;
    end
    if (mix_running(channel) && !mix_stop_live(channel)) begin
      logic [1:0] resp;

      // The STOP names an epoch no earlier than the channel's newest
      // accepted command, so that the order check of section 5.2 takes it
      longint target = longint'(epoch_bound(channel)) + 2;

      if (target < mix_prev_epoch[channel]) target = mix_prev_epoch[channel];
      mix_push(channel, OPCODE_STOP, 0, target, 64'd0, MIX_FAR, resp);
    end
  end
  foreach (mix_used[k]) begin
    int channel = mix_used[k];

    if (!mix_started[channel]) continue;
    if (mix_check_overruns && stop_reason[channel] == 0) begin
      $display("tb_top: waiting for the stop of channel %0d run %0d (%s, newest dump %0d, model %s)",
               channel, mix_run[channel], mix_stale[channel] ? "start outside the window" : "STOP pushed",
               last_dump_epoch[channel], kgm_chan_active(channel) ? "active" : "idle");
    end
    wait_stop(channel, band_cycles(plans[channel].band, 8 *
              epoch_samples(2 * 3 * 712, mix_rate_low[channel])), ok);
    if (!ok) begin
      mix_stall_report(channel);
      return;
    end
  end
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
endtask

// State of a channel whose stop never came
task automatic mix_stall_report(input int channel);
  logic [31:0] state;
  logic [31:0] epoch;
  logic [31:0] level;

  fw_read_channel_word(channel, CH_STATE, state);
  fw_read_channel_word(channel, MIX_CH_EPOCH, epoch);
  u_axil.read(REG_CMD_LEVEL, level);
  $display("tb_top: channel %0d: CH_STATE 0x%08h, CH_EPOCH %0d, CMD_LEVEL %0d, newest dump %0d, STOP for epoch %0d, newest sample fed %0d",
           channel, state, epoch, level, last_dump_epoch[channel], mix_prev_epoch[channel],
           feed_newest[plans[channel].band]);
  for (int k = received[channel].size() > 6 ? received[channel].size() - 6 : 0;
       k < received[channel].size(); k++) begin
    $display("tb_top:   %s", record_text(received[channel][k]));
  end
endtask

task automatic mix_final_checks();
  logic [31:0] value;
  int unsigned overruns;

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    longint unsigned limit = u_watchdog.cycles + 20 * DRAIN_INTERVAL_CYCLES;

    if (!mix_started[channel] && mix_next_tag[channel] == 0) continue;
    while (!mix_run_settled(channel) && u_watchdog.cycles < limit) wait_core(64);
    mix_close_run(channel);
  end

  foreach (mix_state_reads[k]) begin
    mix_state_read_t read = mix_state_reads[k];
    int reason = mix_end_reason[read.channel].exists(read.run) ?
        mix_end_reason[read.channel][read.run] : 0;

    if (!read.stop_pushed && reason != STOP_OVERRUN && !read.state[0]) begin
      fail($sformatf("channel %0d: CH_STATE 0x%08h while running, active bit clear", read.channel,
                     read.state));
    end
  end
  for (int k = 0; k + 1 < mix_window_accepted.size(); k += 2) begin
    int channel = mix_window_accepted[k];
    int run = mix_window_accepted[k+1];

    if (!mix_end_reason[channel].exists(run) || mix_end_reason[channel][run] != STOP_OVERRUN) begin
      fail($sformatf("channel %0d run %0d: window write taken while the channel was active",
                     channel, run));
    end
  end
  if (mix_overruns_seen() + mix_overruns_earlier == 0) begin
    foreach (mix_active_reads[k]) begin
      if (mix_active_reads[k].value < mix_active_reads[k].lower) begin
        fail($sformatf("ACTIVE_CHANNELS %0d with %0d channels running and no STOP queued",
                       mix_active_reads[k].value, mix_active_reads[k].lower));
      end
    end
  end

  if (mix_check_overruns) begin
    foreach (mix_used[k]) begin
      logic [31:0] state;

      fw_read_channel_word(mix_used[k], CH_STATE, state);
      if (state[0]) fail($sformatf("channel %0d: CH_STATE 0x%08h after every stop", mix_used[k], state));
      mix_check_overrun_field(mix_used[k], state, 1'b0);
    end
    $display("tb_top: %0d starts outside the intact window, %0d ring holds, %0d overrun stops",
             mix_stale_count, mix_holds, mix_overruns_seen());
    if (mix_stale_starts && mix_stale_count == 0) fail("no START outside the intact window was made");
    if (mix_ring_holds && mix_overruns_seen() <= mix_stale_count) begin
      fail("no channel overran while the dump ring was held");
    end
  end
  if (mix_check_rates) begin
    $display("tb_top: rate reads: %0d matched the model, %0d at epochs the model had not settled, %0d judged at the stop",
             mix_rate_checked, mix_rate_unknown, mix_rate_suspects.size());
    if (mix_rate_checked == 0) fail("no rate read was checked against the model");
  end

  u_axil.read_expect(REG_CMD_LEVEL, 32'h0);
  u_axil.read_expect(REG_CMD_REFUSED, mix_refused);
  u_axil.read_expect(REG_OVERRUN_COUNT, mix_overruns_seen());
  u_axil.read_expect(REG_ACTIVE_CHANNELS, 32'h0);
  // Only sources after the last INT_STATUS clear of the traffic are set. An
  // overrun between the two count reads around that clear may show either way.
  u_axil.read(REG_INT_STATUS, value);
  overruns = mix_overruns_seen();
  if ((overruns > mix_overruns_cleared_high && !value[INT_OVERRUN]) ||
      (overruns == mix_overruns_cleared_low && value[INT_OVERRUN]) ||
      value[INT_CMD_REFUSED] != (mix_refused != mix_refused_cleared)) begin
    fail($sformatf(
         "INT_STATUS 0x%08h with %0d overruns (%0d to %0d before the last clear) and %0d refused pushes (%0d before it)",
         value, overruns, mix_overruns_cleared_low, mix_overruns_cleared_high, mix_refused,
         mix_refused_cleared));
  end
  if (kgm_chan_queue_level() != 0) begin
    fail($sformatf("the model still holds %0d queued commands", kgm_chan_queue_level()));
  end
  mix_read_engines();

  $display("tb_top: %0d channels, %0d restarts, %0d core resets, %0d pushes accepted, %0d refused, %0d register reads, %0d refused window writes",
           mix_used.size(), mix_restarts, mix_resets, mix_accepted, mix_refused, mix_register_reads,
           mix_window_refusals);
  $display("tb_top: pushes by class: start %0d, far %0d, near %0d, late %0d, order %0d, field %0d, not idle %0d, idle %0d",
           mix_class_count.exists(int'(MIX_START)) ? mix_class_count[int'(MIX_START)] : 0,
           mix_class_count.exists(int'(MIX_FAR)) ? mix_class_count[int'(MIX_FAR)] : 0,
           mix_class_count.exists(int'(MIX_NEAR)) ? mix_class_count[int'(MIX_NEAR)] : 0,
           mix_class_count.exists(int'(MIX_LATE)) ? mix_class_count[int'(MIX_LATE)] : 0,
           mix_class_count.exists(int'(MIX_ORDER)) ? mix_class_count[int'(MIX_ORDER)] : 0,
           mix_class_count.exists(int'(MIX_FIELD)) ? mix_class_count[int'(MIX_FIELD)] : 0,
           mix_class_count.exists(int'(MIX_NOT_IDLE)) ? mix_class_count[int'(MIX_NOT_IDLE)] : 0,
           mix_class_count.exists(int'(MIX_IDLE)) ? mix_class_count[int'(MIX_IDLE)] : 0);
  foreach (mix_status_count[code]) begin
    $display("tb_top: status %0d: %0d commands", code, mix_status_count[code]);
  end
  $display("tb_top: %0d refusals by a filled queue, %0d of them of a bad field, %0d overruns",
           mix_full_refusals + mix_full_bad_refusals, mix_full_bad_refusals, mix_overruns_seen());
  $display("tb_top: acquisition ran %0d captures and %0d searches during the traffic", mix_captures,
           mix_searches);
  if (mix_full_refusals == 0) fail("the command queue never filled");
  if (mix_captures == 0) fail("no acquisition job ran during the traffic");

  acq_checks_end();
  channel_test_end();
  loop_report();
endtask

// Core reset in the middle of the traffic, with commands queued and a
// dump-ring burst under way. Commands without a status by then never get
// one. Firmware then sets the block up again for a fresh run.
task automatic mix_core_reset();
  int unsigned hold = 2 + $urandom_range(20);
  int candidates[$];
  logic [1:0] resp;

  mix_background_stop();
  mix_running_list(candidates);
  foreach (candidates[k]) begin
    mix_push(candidates[k], OPCODE_CARRIER_RATE, 0, longint'(epoch_bound(candidates[k])) + 6,
             {32'd0, $urandom}, MIX_FAR, resp);
  end
  drain_paused = 1'b1;
  acq_drain_hold = 1'b1;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  // The outer fork keeps the disable away from the drain processes.
  fork
    begin
      fork
        wait (m_axi_awvalid && m_axi_awready);
        wait_core(100_000);
      join_any
      disable fork;
    end
  join
  @(posedge core_clk);
  dump_ring_watch = 1'b0;
  feed_running = 1'b0;
  core_rst_n <= 1'b0;
  repeat (hold) @(posedge core_clk);
  while (u_memory.writes_outstanding != 0 || u_memory.reads_outstanding != 0) begin
    @(posedge core_clk);
  end
  $display("tb_top: core reset of at least %0d cycles in mixed traffic, %0d bursts abandoned",
           hold, u_memory.abandoned_bursts);
  core_rst_n <= 1'b1;
  first_cycle_access("core reset in mixed traffic");

  // Nothing survives the reset
  u_axil.read_expect(REG_ACTIVE_CHANNELS, 32'h0, 32'hFF);
  u_axil.read_expect(REG_CMD_LEVEL, 32'h0);
  u_axil.read_expect(REG_CMD_REFUSED, 32'h0);
  u_axil.read_expect(REG_OVERRUN_COUNT, 32'h0);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), 32'h0);
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    if (mix_started[channel] || mix_next_tag[channel] != 0) mix_close_run(channel, 1'b1);
  end
  mix_accepted = 0;
  mix_refused = 0;
  mix_refused_cleared = 0;
  mix_overruns_cleared_low = 0;
  mix_overruns_cleared_high = 0;
  mix_archived_statuses = 0;
  mix_overruns_earlier += mix_archived_overruns;
  mix_archived_overruns = 0;
  foreach (mix_overrun_tally[channel]) mix_overrun_tally[channel] = 0;
  mix_resets++;

  // Set-up again, as after power-up. The model is reset, so tags can
  // start again.
  scoreboard_reset();
  foreach (mix_next_tag[channel]) mix_next_tag[channel] = 0;
  kgl_reset();
  loop_monitor_clear();
  foreach (loop_watch[channel]) loop_watch[channel] = 1'b0;
  configure_sample_path();
  fw_ring_setup();
  dump_ring_watch = 1'b1;
  kgm_acq_reset(FFT_MAX_POINTS);
  acq_rings_setup();
  acq_drain_hold = 1'b0;
  fw_load_random_code(CODE_WORDS_RANDOM);
  mix_bandwidth_table();
  channel_open_timebase();
  drain_paused = 1'b0;
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_random_mix(input bit with_reset);
  int channels = MIX_CHANNELS_MIN + $urandom_range(MIX_CHANNELS_MAX - MIX_CHANNELS_MIN);
  bit ok;

  build_sky();
  choose_sample_settings();
  kgl_reset();
  loop_monitor_clear();
  foreach (loop_watch[channel]) loop_watch[channel] = 1'b0;
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    mix_run[channel] = 0;
    mix_next_tag[channel] = 0;
    mix_prev_epoch[channel] = 0;
    mix_waiting_tag[channel] = -1;
    mix_started[channel] = 1'b0;
    mix_stop_pushed[channel] = 1'b0;
  end
  acq_test_start();
  if (mix_tics) mix_time_setup();
  fw_load_random_code(CODE_WORDS_RANDOM);
  mix_bandwidth_table();
  while (mix_used.size() < channels) begin
    int channel = $urandom_range(NUM_CHANNELS - 1);

    if (!mix_is_used(channel)) mix_used.push_back(channel);
  end

  mix_run_start();
  if (with_reset) begin
    mix_traffic(mix_traffic_cycles / 2);
    mix_core_reset();
    mix_run_start();
    mix_traffic(mix_traffic_cycles / 2);
  end else begin
    mix_traffic(mix_traffic_cycles);
  end
  if (mix_stale_starts) mix_stale_retry();
  mix_background_stop();
  if (mix_early_stops) $display("tb_top: %0d STOPs for the start epoch", mix_early_stop_count);
  if (mix_tics && time_periodic) time_tic_ctrl(1'b0);
  mix_stop_all(ok);
  if (!ok) return;
  mix_final_checks();
  acq_checks_end();
  channel_test_end();
  loop_report();
endtask
