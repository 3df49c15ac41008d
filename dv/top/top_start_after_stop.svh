// ============================================================================
// top_start_after_stop.svh : commands pushed once a stop record is read
// ============================================================================

localparam longint unsigned AFTER_STOP_LEAD_SAMPLES = 3_000_000;
localparam int AFTER_STOP_LENGTH = 1023;
localparam int AFTER_STOP_QUEUED_MIN = 2;
localparam int AFTER_STOP_QUEUED_MAX = 5;
localparam int AFTER_STOP_QUEUED_TOTAL = 192;
localparam int AFTER_STOP_OTHER_PERCENT = 30;
localparam int AFTER_STOP_READ_CYCLES = 40;
localparam int AFTER_STOP_POLL_CYCLES = 4;
localparam int AFTER_STOP_LATE_CYCLES = 200;
localparam longint unsigned AFTER_STOP_CYCLES = 150_000;
localparam int AFTER_STOP_STATUS_CYCLES = 100_000;
localparam int TAG_AFTER_FIRST = 1;
localparam int TAG_AFTER_QUEUED = 10;
localparam int TAG_AFTER_NEW = 20;

typedef enum int {
  AFTER_WAIT_STOP,
  AFTER_PUSHED,
  AFTER_DONE
} after_stop_state_e;

// Records of a waiting channel stopped by the restart: one TIMEBASE stop
// naming e0 and n0, and each queued command STOPPED after it, in push order
function automatic void check_after_stop_records(input int channel, input logic [31:0] epoch,
                                                 input longint unsigned start, input int queued);
  int stop_place = -1;
  int next_tag = TAG_AFTER_QUEUED;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STATUS && record_opcode(r) == OPCODE_START && stop_place < 0 &&
        record_tag(r) == TAG_AFTER_FIRST && record_code(r) == STATUS_APPLIED) begin
      continue;
    end
    if (record_kind(r) == KIND_STOP && stop_place < 0) begin
      stop_place = k;
      if (record_code(r) != STOP_TIMEBASE || record_epoch(r) != longint'(epoch) ||
          stop_next_sample(r) != start) begin
        fail($sformatf("channel %0d: %s, TIMEBASE at epoch %0d and sample %0d expected", channel,
                       record_text(r), epoch, start));
      end
    end else if (record_kind(r) == KIND_STATUS && stop_place >= 0 && record_tag(r) == next_tag &&
                 record_code(r) == STATUS_STOPPED) begin
      next_tag++;
    end else begin
      fail($sformatf("channel %0d: %s where the stop record and %0d STOPPED records were due",
                     channel, record_text(r), queued));
    end
  end
  if (stop_place < 0 || next_tag != TAG_AFTER_QUEUED + queued) begin
    fail($sformatf("channel %0d: %0d stop records and %0d of %0d STOPPED records", channel,
                   (stop_place < 0) ? 0 : 1, next_tag - TAG_AFTER_QUEUED, queued));
  end
endfunction

// New start phase and rates through the window of an idle channel, read
// back. Period and secondary index go to zero because the secondary
// lengths in the window are left as they were.
task automatic after_stop_window(input int channel);
  channel_words_t words;
  logic [31:0] data;

  l5_channel_words(AFTER_STOP_LENGTH, fast_code_rate(L5_BAND), words);
  words[CH_START_CHIP][31:16] = 16'd0;
  u_axil.write(REG_CH_SELECT, 32'(channel));
  u_axil.write(REG_CH_WORD, 32'(CH_START_FRACTION));
  u_axil.check_bresp = 1'b0;
  for (int word = CH_START_FRACTION; word <= CH_START_CARRIER_RATE; word++) begin
    u_axil.write(REG_CH_DATA, words[word]);
    if (u_axil.last_bresp != RESP_OKAY) begin
      fail($sformatf("channel %0d: window word %0d refused after the stop record", channel, word));
    end
  end
  u_axil.check_bresp = 1'b1;
  u_axil.write(REG_CH_WORD, 32'(CH_START_FRACTION));
  for (int word = CH_START_FRACTION; word <= CH_START_CARRIER_RATE; word++) begin
    u_axil.read(REG_CH_DATA, data);
    if (data != words[word]) begin
      fail($sformatf("channel %0d: window word %0d reads 0x%08h, 0x%08h written", channel, word,
                     data, words[word]));
    end
  end
endtask

function automatic bit after_stop_ready(input int channel, input int queued);
  if (stop_reason[channel] == 0) return 1'b0;
  for (int q = 0; q < queued; q++) begin
    if (!status_of[channel].exists(TAG_AFTER_QUEUED + q)) return 1'b0;
  end
  return 1'b1;
endfunction

// Every channel waits for a start sample far ahead, and about half queue
// rate commands for later epochs. After a restart the ring is read every
// 40 cycles. Once a channel's stop record and the STOPPED records of its
// queued commands have been read, it gets a new START, half of them after
// new window words, or for some channels another command, which an idle
// channel refuses as out of order.
task automatic test_start_after_stop();
  logic [31:0] first_epoch[NUM_CHANNELS];
  longint unsigned first_start[NUM_CHANNELS];
  logic [31:0] new_epoch[NUM_CHANNELS];
  longint unsigned new_start[NUM_CHANNELS];
  int queued[NUM_CHANNELS];
  bit start_again[NUM_CHANNELS];
  longint unsigned read_cycle[NUM_CHANNELS];
  longint unsigned push_cycle[NUM_CHANNELS];
  after_stop_state_e state[NUM_CHANNELS];
  logic [3:0] other_opcode[NUM_CHANNELS];
  int queued_total = 0;
  int done = 0;
  int applied = 0;
  int refused = 0;
  int late_pushes = 0;
  int restarted[$];
  longint unsigned limit;
  channel_words_t words;
  logic [1:0] resp;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  compare_model = 1'b0;
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Waiting channels and queued commands
  // ==========================================================================

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    l5_channel_words(AFTER_STOP_LENGTH, fast_code_rate(L5_BAND), words);
    words[CH_START_CHIP][13:0] = 14'($urandom_range(63));
    fw_configure(channel, words);
    first_epoch[channel] = $urandom;
    first_start[channel] = feed_newest[L5_BAND] + AFTER_STOP_LEAD_SAMPLES + $urandom_range(1000);
    fw_start(channel, L5_BAND, first_start[channel], first_epoch[channel], 8'(TAG_AFTER_FIRST),
             BAND_MIN_CHIPS[L5_BAND], words[CH_START_CODE_RATE]);
  end
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    wait_status(channel, TAG_AFTER_FIRST, AFTER_STOP_STATUS_CYCLES, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) begin
      fail($sformatf("channel %0d: first START came back with status %0d", channel, status));
    end
  end

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    queued[channel] = 0;
    if ($urandom_range(1) == 1 && queued_total + AFTER_STOP_QUEUED_MAX <= AFTER_STOP_QUEUED_TOTAL)
    begin
      queued[channel] = $urandom_range(AFTER_STOP_QUEUED_MAX, AFTER_STOP_QUEUED_MIN);
    end
    for (int q = 0; q < queued[channel]; q++) begin
      fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'(TAG_AFTER_QUEUED + q),
                   first_epoch[channel] + 32'(1 + q), {32'd0, $urandom});
    end
    queued_total += queued[channel];
    start_again[channel] = $urandom_range(99) >= AFTER_STOP_OTHER_PERCENT;
    read_cycle[channel] = 0;
    state[channel] = AFTER_WAIT_STOP;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Restart, ring read every 40 cycles
  // ==========================================================================

  drain_interval = AFTER_STOP_READ_CYCLES;
  wait_core(DRAIN_INTERVAL_CYCLES);
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  feed_running = 1'b0;
  fw_open_timebase(timebase_count, 1'b0);
  feed_from(timebase_count);

  limit = u_watchdog.cycles + AFTER_STOP_CYCLES;
  while (done < NUM_CHANNELS && u_watchdog.cycles < limit) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      case (state[channel])
        AFTER_WAIT_STOP: begin
          if (stop_reason[channel] != 0 && read_cycle[channel] == 0) begin
            read_cycle[channel] = u_watchdog.cycles;
          end
          if (after_stop_ready(channel, queued[channel])) begin
            check_after_stop_records(channel, first_epoch[channel], first_start[channel],
                                     queued[channel]);
            if (start_again[channel] && $urandom_range(1) == 1) begin
              after_stop_window(channel);
            end
            if (start_again[channel]) begin
              new_epoch[channel] = $urandom;
              new_start[channel] = timebase_count / BAND_DECIMATION[L5_BAND] +
                  AFTER_STOP_LEAD_SAMPLES + $urandom_range(1000);
              fw_start(channel, L5_BAND, new_start[channel], new_epoch[channel],
                       8'(TAG_AFTER_NEW), BAND_MIN_CHIPS[L5_BAND], BAND_MAX_CODE_RATE[L5_BAND]);
            end else begin
              other_opcode[channel] = push_after_other_opcode();
              fw_push(channel, other_opcode[channel],
                      (other_opcode[channel] == OPCODE_LOOP_MODE) ? $urandom_range(3) : 0,
                      8'(TAG_AFTER_NEW), first_epoch[channel] + 32'd8,
                      push_after_payload(other_opcode[channel]), resp);
              if (resp != RESP_OKAY) fail($sformatf("channel %0d: push of opcode %0d refused",
                                                    channel, other_opcode[channel]));
            end
            push_cycle[channel] = u_watchdog.cycles;
            state[channel] = AFTER_PUSHED;
          end
        end
        AFTER_PUSHED: begin
          if (status_of[channel].exists(TAG_AFTER_NEW)) begin
            int code = status_of[channel][TAG_AFTER_NEW];
            int want = start_again[channel] ? STATUS_APPLIED : STATUS_OUT_OF_ORDER;
            string command = start_again[channel] ? "START" :
                $sformatf("opcode %0d", other_opcode[channel]);

            if (code != want) begin
              fail($sformatf(
                   "channel %0d: %s answered on the bus %0d cycles after its stop record was read (%0d commands had been queued) came back with status %0d, %0d expected",
                   channel,
                   command,
                   push_cycle[channel] - read_cycle[channel],
                   queued[channel],
                   code,
                   want
                   ));
            end
            if (code == STATUS_APPLIED) begin
              applied++;
              restarted.push_back(channel);
            end
            if (code == STATUS_OUT_OF_ORDER) refused++;
            if (push_cycle[channel] - read_cycle[channel] > AFTER_STOP_LATE_CYCLES) late_pushes++;
            state[channel] = AFTER_DONE;
            done++;
          end
        end
        default: ;
      endcase
    end
    wait_core(AFTER_STOP_POLL_CYCLES);
  end
  drain_interval = DRAIN_INTERVAL_CYCLES;
  $display("tb_top: %0d channels answered: %0d STARTs APPLIED, %0d other pushes OUT_OF_ORDER, %0d commands were queued at the restart",
           done, applied, refused, queued_total);
  if (late_pushes != 0) begin
    $display("tb_top: %0d pushes were answered more than %0d cycles after their stop record was read",
             late_pushes, AFTER_STOP_LATE_CYCLES);
  end
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    if (state[channel] != AFTER_DONE) begin
      fail($sformatf("channel %0d: %s after %0d cycles", channel,
                     state[channel] == AFTER_WAIT_STOP ? "stop records not all read" :
                     "no status for the command pushed after the stop", AFTER_STOP_CYCLES));
    end
  end

  // ==========================================================================
  // Restarted channels stop at the next restart
  // ==========================================================================

  for (int k = 0; k < restarted.size(); k++) received[restarted[k]].delete();
  channel_restart_timebase(restarted, ok);
  if (!ok) return;
  foreach (restarted[k]) begin
    int channel = restarted[k];
    record_t stop = received[channel][0];

    if (received[channel].size() != 1 || record_kind(stop) != KIND_STOP ||
        record_epoch(stop) != longint'(new_epoch[channel]) ||
        stop_next_sample(stop) != new_start[channel]) begin
      fail($sformatf("channel %0d: %0d records, first %s, one TIMEBASE stop at epoch %0d and sample %0d expected",
                     channel, received[channel].size(), record_text(stop), new_epoch[channel],
                     new_start[channel]));
    end
  end
  $display("tb_top: %0d core cycles", u_watchdog.cycles);
  channel_test_end();
  compare_model = 1'b1;
endtask
