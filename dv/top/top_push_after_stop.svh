// ============================================================================
// top_push_after_stop.svh : pushes and window writes meeting a stop record
// ============================================================================

localparam int PUSH_AFTER_CHANNELS = 32;
localparam int PUSH_AFTER_LENGTH = 512;
localparam int PUSH_AFTER_READ_CYCLES = 40;
localparam int PUSH_AFTER_POLL_CYCLES = 4;
localparam int PUSH_AFTER_LATE_QUEUED = 3;
localparam int PUSH_AFTER_HOLD_BLOCKS = 10;
localparam int PUSH_AFTER_FAR_EPOCHS = 20;
localparam longint unsigned PUSH_AFTER_ROUND_CYCLES = 600_000;
localparam int TAG_PUSH_FIRST = 1;
localparam int TAG_PUSH_ROUND = 32;
localparam int TAG_PUSH_START = 16;
localparam int TAG_PUSH_SECOND = 17;
localparam int TAG_PUSH_OTHER = 18;
localparam int TAG_PUSH_FINAL = 100;

typedef enum int {
  PUSH_AFTER_START,
  PUSH_AFTER_OTHER,
  PUSH_AFTER_WINDOW
} push_after_action_e;

typedef enum int {
  PUSH_AFTER_RUNNING,
  PUSH_AFTER_REFUSED_WAIT,
  PUSH_AFTER_START_WAIT,
  PUSH_AFTER_DONE
} push_after_state_e;

// Per-channel bookkeeping of one round
push_after_state_e  push_after_state   [NUM_CHANNELS];
push_after_action_e push_after_action  [NUM_CHANNELS];
int                 push_after_queued  [NUM_CHANNELS] [$];
int                 push_after_reason  [NUM_CHANNELS];
longint unsigned    push_after_read    [NUM_CHANNELS];
longint unsigned    push_after_pushed  [NUM_CHANNELS];
logic [3:0]         push_after_opcode  [NUM_CHANNELS];
int                 push_after_round_tag;
int                 push_after_delay_max;
int                 push_after_pending;

function automatic int push_after_tag(input int offset);
  return push_after_round_tag + offset;
endfunction

// Any non-START command with legal fields
function automatic logic [3:0] push_after_other_opcode();
  logic [3:0] opcodes[7] = '{
      OPCODE_STOP,
      OPCODE_CODE_RATE,
      OPCODE_CARRIER_RATE,
      OPCODE_SLEW,
      OPCODE_TAP_OFFSETS,
      OPCODE_LOOP_MODE,
      OPCODE_BANDWIDTH
  };

  return opcodes[$urandom_range(6)];
endfunction

function automatic logic [63:0] push_after_payload(input logic [3:0] opcode);
  case (opcode)
    OPCODE_CODE_RATE:    return {32'd0, fast_code_rate(L5_BAND)};
    OPCODE_CARRIER_RATE: return {32'd0, $urandom};
    OPCODE_SLEW:         return {32'd0, 32'($signed(32'($urandom_range(4096))) - 2048)};
    OPCODE_TAP_OFFSETS:  return {16'(512), 16'(64), 16'(-64), 16'(-512)};
    OPCODE_BANDWIDTH:    return {32'd0, 32'($urandom_range(15))};
    default:             return 64'd0;
  endcase
endfunction

// START that keeps the records of the last run, which the order check
// still needs, and makes the channel's plan and counters new
task automatic push_after_start(input int channel, input int tag, input logic [31:0] rate,
                                output logic [1:0] resp);
  channel_plan_t plan;
  logic [31:0] epoch = $urandom;

  plan.band = L5_BAND;
  plan.start = future_start(L5_BAND, 2, $urandom_range(7));
  plan.first_epoch = epoch;
  plan.min_chips = BAND_MIN_CHIPS[L5_BAND];
  plan.max_rate = rate;
  plan.longest_epoch_samples = 0;
  plans[channel] = plan;
  dumps_received[channel] = 0;
  last_dump_epoch[channel] = -1;
  stop_reason[channel] = 0;
  fw_push(channel, OPCODE_START, 0, 8'(tag), epoch, plan.start, resp);
endtask

// One stop record, the STOP's APPLIED status before it, and the STOPPED
// records after it in queue order. Every queued command has its status
// before the START of the reaction, and refused pushes of the reaction can
// fall anywhere after the stop record. Records up to the START's status
// are then dropped, leaving the new run's.
function automatic void check_push_after_order(input int channel, input int start_tag);
  int queued[$] = push_after_queued[channel];
  bit settled[$];
  int stops = 0;
  int last_stopped = -1;
  int start_place = -1;
  string what = $sformatf("channel %0d, %s stop", channel,
                          push_after_reason[channel] == STOP_OVERRUN ? "OVERRUN" : "COMMAND");

  foreach (queued[q]) settled.push_back(1'b0);
  for (int k = 0; k < received[channel].size() && start_place < 0; k++) begin
    record_t r = received[channel][k];
    int tag = record_tag(r);
    int place[$];

    if (record_kind(r) == KIND_STOP) begin
      stops++;
      if (record_code(r) != push_after_reason[channel]) begin
        fail($sformatf("%s: %s", what, record_text(r)));
      end
      continue;
    end
    if (record_kind(r) == KIND_DUMP) begin
      if (stops != 0) fail($sformatf("%s: %s after the stop record", what, record_text(r)));
      continue;
    end

    place = queued.find_first_index(x) with (x == tag);
    if (place.size() != 0) begin
      int p = place[0];

      if (settled[p]) begin
        fail($sformatf("%s: second status for tag %0d, %s", what, tag, record_text(r)));
      end
      settled[p] = 1'b1;
      if (record_code(r) == STATUS_STOPPED) begin
        if (stops == 0) fail($sformatf("%s: %s before the stop record", what, record_text(r)));
        if (p < last_stopped) fail($sformatf("%s: %s out of queue order", what, record_text(r)));
        last_stopped = p;
      end else if (stops != 0 && record_opcode(r) == OPCODE_STOP) begin
        fail($sformatf("%s: %s after the stop record", what, record_text(r)));
      end
    end else if (tag == start_tag && stops != 0) begin
      start_place = k;
      foreach (settled[q]) begin
        if (!settled[q]) begin
          fail($sformatf("%s: %s before any status of tag %0d", what, record_text(r), queued[q]));
        end
      end
    end else if (stops != 0 && tag != push_after_tag(TAG_PUSH_SECOND) &&
                 tag != push_after_tag(TAG_PUSH_OTHER)) begin
      fail($sformatf("%s: %s after the stop record", what, record_text(r)));
    end
  end
  if (stops != 1) begin
    fail($sformatf("%s: %0d stop records before the new START's status", what, stops));
  end
  for (int k = 0; k <= start_place; k++) void'(received[channel].pop_front());
endfunction

// Reaction to a stop record that has just been read
task automatic push_after_react(input int channel, input longint unsigned cycles);
  logic [31:0] rate = fast_code_rate(L5_BAND);
  logic [31:0] state;
  logic [31:0] data;
  logic [31:0] value;
  logic [1:0] resp;

  push_after_read[channel] = cycles;
  push_after_reason[channel] = stop_reason[channel];
  push_after_action[channel] = push_after_action_e'($urandom_range(2));
  foreach (push_after_queued[channel][q]) begin
    if (!status_of[channel].exists(push_after_queued[channel][q])) begin
      push_after_pending++;
      break;
    end
  end

  case (push_after_action[channel])
    PUSH_AFTER_START: begin
      push_after_start(channel, push_after_tag(TAG_PUSH_START), BAND_MAX_CODE_RATE[L5_BAND], resp);
      push_after_pushed[channel] = u_watchdog.cycles;
      if (resp != RESP_OKAY) fail($sformatf("channel %0d: START push refused", channel));

      // Second START and a window write meet the first
      fw_push(channel, OPCODE_START, 0, 8'(push_after_tag(TAG_PUSH_SECOND)), $urandom,
              future_start(L5_BAND, 2, 0), resp);
      if (resp != RESP_OKAY) fail($sformatf("channel %0d: second START push refused", channel));
      u_axil.write(REG_CH_SELECT, 32'(channel));
      u_axil.write(REG_CH_WORD, 32'(CH_START_CARRIER_RATE));
      u_axil.read(REG_CH_DATA, value);
      fw_window_write(CH_START_CARRIER_RATE, ~value, resp);
      u_axil.write(REG_CH_WORD, 32'(CH_START_CARRIER_RATE));
      u_axil.read(REG_CH_DATA, data);
      if (resp != RESP_SLVERR || data != value) begin
        fail($sformatf(
             "channel %0d: window write after its START got response %0d and left 0x%08h, SLVERR and 0x%08h expected",
             channel,
             resp,
             data,
             value
             ));
      end
      push_after_state[channel] = PUSH_AFTER_START_WAIT;
    end

    PUSH_AFTER_OTHER: begin
      push_after_opcode[channel] = push_after_other_opcode();
      fw_push(channel, push_after_opcode[channel],
              (push_after_opcode[channel] == OPCODE_LOOP_MODE) ? $urandom_range(3) : 0,
              8'(push_after_tag(TAG_PUSH_OTHER)), $urandom,
              push_after_payload(push_after_opcode[channel]), resp);
      push_after_pushed[channel] = u_watchdog.cycles;
      if (resp != RESP_OKAY) begin
        fail($sformatf("channel %0d: push of opcode %0d refused", channel,
                       push_after_opcode[channel]));
      end
      fw_read_channel_word(channel, CH_STATE, state);
      if (state[0] != 1'b0 || int'(state[3:1]) != push_after_reason[channel]) begin
        fail($sformatf("channel %0d: CH_STATE 0x%08h after its stop record, reason %0d", channel,
                       state, push_after_reason[channel]));
      end
      push_after_state[channel] = PUSH_AFTER_REFUSED_WAIT;
    end

    default: begin
      channel_words_t words;

      // New start phase and rates through the window, read back, START.
      // Period and secondary index go to zero because the secondary
      // lengths in the window are left as they were.
      l5_channel_words(PUSH_AFTER_LENGTH, rate, words);
      words[CH_START_CHIP][31:16] = 16'd0;
      u_axil.write(REG_CH_SELECT, 32'(channel));
      u_axil.write(REG_CH_WORD, 32'(CH_START_FRACTION));
      u_axil.check_bresp = 1'b0;
      for (int word = CH_START_FRACTION; word <= CH_START_CARRIER_RATE; word++) begin
        u_axil.write(REG_CH_DATA, words[word]);
        if (u_axil.last_bresp != RESP_OKAY) begin
          fail($sformatf("channel %0d: window word %0d refused after the stop record", channel,
                         word));
        end
        kgm_chan_config(channel, word, words[word]);
      end
      u_axil.check_bresp = 1'b1;
      push_after_pushed[channel] = u_watchdog.cycles;
      fw_read_channel_word(channel, CH_STATE, state);
      if (state[0] != 1'b0 || int'(state[3:1]) != push_after_reason[channel]) begin
        fail($sformatf("channel %0d: CH_STATE 0x%08h after its stop record, reason %0d", channel,
                       state, push_after_reason[channel]));
      end
      u_axil.write(REG_CH_WORD, 32'(CH_START_FRACTION));
      for (int word = CH_START_FRACTION; word <= CH_START_CARRIER_RATE; word++) begin
        u_axil.read(REG_CH_DATA, data);
        if (data != words[word]) begin
          fail($sformatf("channel %0d: window word %0d reads 0x%08h, 0x%08h written", channel,
                         word, data, words[word]));
        end
      end
      push_after_start(channel, push_after_tag(TAG_PUSH_START), rate, resp);
      if (resp != RESP_OKAY) fail($sformatf("channel %0d: START push refused", channel));
      push_after_state[channel] = PUSH_AFTER_START_WAIT;
    end
  endcase
  if (int'(push_after_pushed[channel] - cycles) > push_after_delay_max) begin
    push_after_delay_max = int'(push_after_pushed[channel] - cycles);
  end
endtask

// Every channel of the list stops once and is started again
task automatic push_after_round(input int channel_list[$], input string what, output bit ok);
  longint unsigned limit = u_watchdog.cycles + PUSH_AFTER_ROUND_CYCLES;
  int done = 0;
  int counts[3] = '{0, 0, 0};
  int overruns = 0;
  int overrun_starts = 0;

  push_after_delay_max = 0;
  push_after_pending = 0;
  drain_interval = PUSH_AFTER_READ_CYCLES;
  while (done < channel_list.size() && u_watchdog.cycles < limit) begin
    foreach (channel_list[k]) begin
      int channel = channel_list[k];
      int start_tag = push_after_tag(TAG_PUSH_START);
      int second_tag = push_after_tag(TAG_PUSH_SECOND);
      int other_tag = push_after_tag(TAG_PUSH_OTHER);

      case (push_after_state[channel])
        PUSH_AFTER_RUNNING: begin
          if (stop_reason[channel] != 0) begin
            push_after_react(channel, u_watchdog.cycles);
            counts[push_after_action[channel]]++;
            if (push_after_reason[channel] == STOP_OVERRUN) begin
              overruns++;
              if (push_after_action[channel] == PUSH_AFTER_START) overrun_starts++;
            end
          end
        end

        // Refused command, then a START once its status is read
        PUSH_AFTER_REFUSED_WAIT: begin
          if (status_of[channel].exists(other_tag)) begin
            logic [1:0] resp;

            if (status_of[channel][other_tag] != STATUS_OUT_OF_ORDER) begin
              fail($sformatf(
                   "channel %0d: opcode %0d pushed %0d cycles after its stop record was read came back with status %0d, OUT_OF_ORDER expected",
                   channel,
                   push_after_opcode[channel],
                   push_after_pushed[channel] - push_after_read[channel],
                   status_of[channel][other_tag]
                   ));
            end
            push_after_start(channel, start_tag, BAND_MAX_CODE_RATE[L5_BAND], resp);
            if (resp != RESP_OKAY) fail($sformatf("channel %0d: START push refused", channel));
            push_after_state[channel] = PUSH_AFTER_START_WAIT;
          end
        end

        PUSH_AFTER_START_WAIT: begin
          if (status_of[channel].exists(start_tag) &&
              (push_after_action[channel] != PUSH_AFTER_START ||
               status_of[channel].exists(second_tag))) begin
            if (status_of[channel][start_tag] != STATUS_APPLIED) begin
              fail($sformatf(
                   "channel %0d: START pushed %0d cycles after its %s stop record was read came back with status %0d, APPLIED expected",
                   channel,
                   push_after_pushed[channel] - push_after_read[channel],
                   push_after_reason[channel] == STOP_OVERRUN ? "OVERRUN" : "COMMAND",
                   status_of[channel][start_tag]
                   ));
            end
            if (push_after_action[channel] == PUSH_AFTER_START &&
                status_of[channel][second_tag] != STATUS_NOT_IDLE) begin
              fail($sformatf(
                   "channel %0d: second START came back with status %0d, NOT_IDLE expected",
                   channel,
                   status_of[channel][second_tag]
                   ));
            end
            check_push_after_order(channel, start_tag);
            push_after_state[channel] = PUSH_AFTER_DONE;
            done++;
          end
        end
        default: ;
      endcase
    end
    wait_core(PUSH_AFTER_POLL_CYCLES);
  end
  drain_interval = DRAIN_INTERVAL_CYCLES;

  $display("tb_top: %s: %0d of %0d channels started again, %0d after OVERRUN (%0d with a START at once); %0d STARTs at once, %0d refused commands first, %0d window writes first; %0d reactions before every STOPPED record was read; longest reaction %0d cycles",
           what, done, channel_list.size(), overruns, overrun_starts, counts[PUSH_AFTER_START],
           counts[PUSH_AFTER_OTHER], counts[PUSH_AFTER_WINDOW], push_after_pending,
           push_after_delay_max);
  ok = done == channel_list.size();
  if (!ok) begin
    foreach (channel_list[k]) begin
      if (push_after_state[channel_list[k]] != PUSH_AFTER_DONE) begin
        fail($sformatf("channel %0d, %s: stuck in step %s after %0d cycles", channel_list[k], what,
                       push_after_state[channel_list[k]].name(), PUSH_AFTER_ROUND_CYCLES));
      end
    end
  end
endtask

// Every channel runs short epochs and is stopped twice, first by a STOP
// and then by an overrun behind a dump ring disabled for ten blocks (or by
// a far STOP if it keeps running). As soon as the stop record is read, the
// channel gets a START followed by a second START and a window write, a
// non-START command, or new window words and a START. Commands queued
// behind each stop must come back STOPPED.
task automatic test_push_after_stop();
  int count = (NUM_CHANNELS < PUSH_AFTER_CHANNELS) ? NUM_CHANNELS : PUSH_AFTER_CHANNELS;
  int channel_list[$];
  channel_words_t words;
  logic [31:0] held_from;
  logic [31:0] newest;
  int overrun_starts = 0;
  longint unsigned block_cycles = longint'(BLOCK_SAMPLES * BAND_DECIMATION[L5_BAND]) *
      ADC_PERIOD_PS / CORE_PERIOD_PS;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int channel = 0; channel < count; channel++) begin
    l5_channel_words(PUSH_AFTER_LENGTH, fast_code_rate(L5_BAND), words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 2, $urandom_range(7)), $urandom,
             8'(TAG_PUSH_FIRST), BAND_MIN_CHIPS[L5_BAND], BAND_MAX_CODE_RATE[L5_BAND]);
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_dumps(channel_list[k], 2, band_cycles(L5_BAND, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // STOP with commands at and behind its epoch
  // ==========================================================================

  push_after_round_tag = TAG_PUSH_ROUND;
  foreach (channel_list[k]) begin
    int channel = channel_list[k];
    logic [31:0] stop_epoch = 32'(epoch_bound(channel) + 2);
    int tag = push_after_tag(0);

    push_after_queued[channel].delete();
    fw_push_okay(channel, OPCODE_STOP, 8'(tag), stop_epoch, 64'd0);
    push_after_queued[channel].push_back(tag++);
    if ($urandom_range(1) == 1) begin
      fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'(tag), stop_epoch, {32'd0, $urandom});
      push_after_queued[channel].push_back(tag++);
    end
    for (int q = $urandom_range(PUSH_AFTER_LATE_QUEUED); q > 0; q--) begin
      fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'(tag), stop_epoch + 32'(q), {32'd0, $urandom});
      push_after_queued[channel].push_back(tag++);
    end
    push_after_state[channel] = PUSH_AFTER_RUNNING;
  end
  push_after_round(channel_list, "after COMMAND stops", ok);
  if (!ok) return;

  // ==========================================================================
  // Overrun behind a disabled dump ring, or a far STOP
  // ==========================================================================

  push_after_round_tag = 2 * TAG_PUSH_ROUND;
  foreach (channel_list[k]) begin
    int channel = channel_list[k];
    logic [31:0] far_epoch = 32'(epoch_bound(channel) + PUSH_AFTER_FAR_EPOCHS);
    int tag = push_after_tag(0);

    push_after_queued[channel].delete();
    for (int q = $urandom_range(PUSH_AFTER_LATE_QUEUED); q > 0; q--) begin
      fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'(tag), far_epoch, {32'd0, $urandom});
      push_after_queued[channel].push_back(tag++);
      far_epoch++;
    end
    fw_push_okay(channel, OPCODE_STOP, 8'(tag), far_epoch, 64'd0);
    push_after_queued[channel].push_back(tag);
    push_after_state[channel] = PUSH_AFTER_RUNNING;
  end

  fw_ring_newest(L5_BAND, held_from);
  newest = held_from;
  while (newest == held_from) fw_ring_newest(L5_BAND, newest);
  wait_core($urandom_range(block_cycles - 1000));
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);
  fw_ring_newest(L5_BAND, held_from);
  newest = held_from;
  while (newest - held_from < PUSH_AFTER_HOLD_BLOCKS) fw_ring_newest(L5_BAND, newest);
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  $display("tb_top: dump ring disabled from block %0d to block %0d", held_from, newest);
  push_after_round(channel_list, "after OVERRUN and far COMMAND stops", ok);
  if (!ok) return;
  foreach (channel_list[k]) begin
    int channel = channel_list[k];

    if (push_after_reason[channel] == STOP_OVERRUN &&
        push_after_action[channel] == PUSH_AFTER_START) begin
      overrun_starts++;
    end
  end
  if (overrun_starts == 0) begin
    fail("no START followed an OVERRUN stop at once, so the case was not exercised");
  end

  // ==========================================================================
  // Final stop
  // ==========================================================================

  stop_channels(channel_list, 8'(TAG_PUSH_FINAL), ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) check_dump_sequence(channel_list[k], 1'b1);
  $display("tb_top: %0d core cycles", u_watchdog.cycles);
  channel_test_end();
endtask
