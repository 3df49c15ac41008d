// ============================================================================
// top_channel_restart_start.svh : a restart right after a START's push
// ============================================================================

localparam int RESTART_START_CHANNEL = 5;
localparam int RESTART_DELAY_MAX = 150;
localparam int RESTART_DELAY_STEP = 2;
localparam int RESTART_LEAD_MIN = 300;
localparam int RESTART_LEAD_MAX = 1500;
localparam int RESTART_STOP_CYCLES = 30000;

typedef enum int {
  START_SHORT_CODE,
  START_LONG_STEPPING,
  START_LONG_EPOCH,
  START_KINDS
} restart_start_kind_e;

// Short code, a long code whose start chip takes about 1,000 cycles of
// code generator stepping, or a long code with a long first epoch
function automatic void restart_start_words(input restart_start_kind_e kind,
                                            output channel_words_t words);
  int length = (kind == START_SHORT_CODE) ? 600 : (kind == START_LONG_STEPPING) ? 16383 : 16000;
  int chip = (kind == START_LONG_STEPPING) ? length - 1 - $urandom_range(200) : $urandom_range(63);

  l5_channel_words(length, fast_code_rate(L5_BAND), words);
  words[CH_SECONDARY] = {4'd0, 12'd0, 8'd1, 8'd1};
  words[CH_START_CHIP] = {8'd0, 1'b0, 7'd0, 2'd0, 14'(chip)};
endfunction

task automatic read_channel_state(input int channel, output logic [31:0] state);
  u_axil.write(REG_CH_SELECT, 32'(channel));
  u_axil.write(REG_CH_WORD, 32'(CH_STATE));
  u_axil.read(REG_CH_DATA, state);
endtask

// Restart with ENABLE cleared and set at once, and the models fed again
task automatic restart_now();
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  feed_running = 1'b0;
  fw_open_timebase(timebase_count, 1'b0);
  feed_from(timebase_count);
  while (!feed_have[L5_BAND]) wait_core(16);
endtask

// Records of one START cut by a restart: a TIMEBASE stop naming e0 and n0,
// and the START's status, APPLIED before the stop or STOPPED after it
task automatic check_restarted_start(input int channel, input logic [7:0] tag,
                                     input logic [31:0] epoch, input longint unsigned start,
                                     input string what, output bit ok);
  int stop_place = -1;
  int status_place = -1;
  int stops = 0;
  int statuses = 0;
  int status = -1;
  record_t stop;
  logic [31:0] state;

  ok = 1'b1;
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    case (record_kind(r))
      KIND_STOP: begin
        stops++;
        stop_place = k;
        stop = r;
      end
      KIND_STATUS: begin
        if (record_tag(r) == tag && record_opcode(r) == OPCODE_START) begin
          statuses++;
          status_place = k;
          status = record_code(r);
        end else begin
          fail($sformatf("channel %0d, %s: unexpected %s", channel, what, record_text(r)));
          ok = 1'b0;
        end
      end
      default: begin
        fail($sformatf("channel %0d, %s: %s before its start sample", channel, what, record_text(r)
             ));
        ok = 1'b0;
      end
    endcase
  end

  if (stops != 1 || statuses != 1) begin
    fail($sformatf("channel %0d, %s: %0d stop records and %0d START status records, one each expected",
                   channel, what, stops, statuses));
    ok = 1'b0;
    return;
  end
  if (record_code(stop) != STOP_TIMEBASE || record_epoch(stop) != longint'(epoch) ||
      stop_next_sample(stop) != start) begin
    fail($sformatf("channel %0d, %s: %s, TIMEBASE at epoch %0d and sample %0d expected", channel,
                   what, record_text(stop), epoch, start));
    ok = 1'b0;
  end
  if (!(status == STATUS_APPLIED && status_place < stop_place) &&
      !(status == STATUS_STOPPED && status_place > stop_place)) begin
    fail($sformatf("channel %0d, %s: START status %0d %s the stop record", channel, what, status,
                   status_place < stop_place ? "before" : "after"));
    ok = 1'b0;
  end

  read_channel_state(channel, state);
  if (state[0] || state[3:1] != 3'(STOP_TIMEBASE)) begin
    fail($sformatf("channel %0d, %s: CH_STATE 0x%08h after the restart", channel, what, state));
    ok = 1'b0;
  end
endtask

// The START is pushed with n0 300 to 1,500 samples ahead, and the restart
// follows its write response after a swept delay. Each START of the sweep
// also checks that the restart left the channel idle.
task automatic test_channel_restart_start();
  int channel = RESTART_START_CHANNEL;
  int outcome[2] = '{0, 0};
  int iteration = 0;
  int channel_list[$];
  channel_words_t words;
  logic [31:0] state;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  compare_model = 1'b0;
  fw_load_random_code(CODE_WORDS_RANDOM);
  wait_core(2000);

  for (int delay = 0; delay <= RESTART_DELAY_MAX; delay += RESTART_DELAY_STEP) begin
    for (int kind = 0; kind < START_KINDS; kind++) begin
      logic [7:0] tag = 8'(iteration);
      logic [31:0] epoch = $urandom;
      longint unsigned start;
      string what = $sformatf("restart %0d cycles after the START (code kind %0d)", delay, kind);

      restart_start_words(restart_start_kind_e'(kind), words);
      fw_configure(channel, words);
      start = feed_newest[L5_BAND] + longint'($urandom_range(RESTART_LEAD_MAX, RESTART_LEAD_MIN));
      // The ring service is paused so that no access of its own delays the restart
      drain_paused = 1'b1;
      wait_core(40);
      u_axil.valid_delay_max = 0;
      fw_start(channel, L5_BAND, start, epoch, tag, BAND_MIN_CHIPS[L5_BAND],
               BAND_MAX_CODE_RATE[L5_BAND]);
      wait_core(delay);
      restart_now();
      u_axil.valid_delay_max = 2;
      drain_paused = 1'b0;

      wait_stop(channel, RESTART_STOP_CYCLES, ok);
      if (!ok) begin
        read_channel_state(channel, state);
        fail($sformatf("channel %0d, %s: CH_STATE 0x%08h, newest sample %0d, n0 %0d", channel,
                       what, state, feed_newest[L5_BAND], start));
        return;
      end
      wait_status(channel, tag, RESTART_STOP_CYCLES, status, ok);
      if (!ok) return;
      wait_core(DRAIN_INTERVAL_CYCLES + 100);
      check_restarted_start(channel, tag, epoch, start, what, ok);
      if (!ok) return;
      outcome[status == STATUS_STOPPED]++;
      iteration++;
    end
  end
  $display("tb_top: %0d STARTs cut by a restart: %0d APPLIED before the stop, %0d STOPPED after it",
           iteration, outcome[0], outcome[1]);

  // ==========================================================================
  // The channel starts and stops again in the new timebase
  // ==========================================================================

  restart_start_words(START_SHORT_CODE, words);
  fw_configure(channel, words);
  fw_start(channel, L5_BAND, future_start(L5_BAND, 2, $urandom_range(7)), 32'd7, 8'(iteration),
           BAND_MIN_CHIPS[L5_BAND], BAND_MAX_CODE_RATE[L5_BAND]);
  wait_status(channel, iteration, band_cycles(L5_BAND, 0), status, ok);
  if (!ok) return;
  if (status != STATUS_APPLIED) fail($sformatf("START after the sweep: status %0d", status));
  wait_dumps(channel, 2, band_cycles(L5_BAND, 6 * BLOCK_SAMPLES), ok);
  if (!ok) return;
  channel_list.push_back(channel);
  stop_channels(channel_list, 8'(iteration + 1), ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  check_dump_sequence(channel, 1'b1);
  channel_test_end();
  compare_model = 1'b1;
endtask
