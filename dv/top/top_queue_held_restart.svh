// ============================================================================
// top_queue_held_restart.svh : a restart cuts a START behind held records
// ============================================================================

localparam int HELD_RESTART_CHANNEL = 5;
localparam int HELD_RESTART_OTHER = 6;
localparam int HELD_RESTART_FAILURES = 64;
localparam int HELD_RESTART_LEAD_BLOCKS = 3;
localparam int HELD_RESTART_HOLD_CYCLES = 4000;
localparam int HELD_RESTART_STOP_CYCLES = 40000;
localparam int HELD_RESTART_DELAYS[6] = '{0, 60, 250, 700, 1200, 2500};

// Records of a START cut by a restart, with two commands queued behind it
// for e0 and e0 + 1: one TIMEBASE stop naming e0 and n0, the START's status
// APPLIED before it or STOPPED after it, and both commands STOPPED after
// it in push order
task automatic check_held_restart(input int channel, input logic [7:0] tag,
                                  input logic [7:0] queued_tags[2], input logic [31:0] epoch,
                                  input longint unsigned start, input string what,
                                  output bit ok);
  int stop_place = -1;
  int status_place = -1;
  int queued_place[2] = '{-1, -1};
  int stops = 0;
  int statuses = 0;
  int status = -1;
  record_t stop;

  ok = 1'b1;
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];
    bit known = 1'b0;

    if (record_kind(r) == KIND_STOP) begin
      stops++;
      stop_place = k;
      stop = r;
      continue;
    end
    if (record_kind(r) == KIND_STATUS && record_tag(r) == tag &&
        record_opcode(r) == OPCODE_START) begin
      statuses++;
      status_place = k;
      status = record_code(r);
      continue;
    end
    foreach (queued_tags[q]) begin
      if (record_kind(r) == KIND_STATUS && record_tag(r) == queued_tags[q] &&
          queued_place[q] < 0) begin
        queued_place[q] = k;
        known = 1'b1;
        if (record_code(r) != STATUS_STOPPED) begin
          fail($sformatf("channel %0d, %s: %s, STOPPED expected", channel, what, record_text(r)));
          ok = 1'b0;
        end
      end
    end
    if (!known) begin
      fail($sformatf("channel %0d, %s: unexpected %s", channel, what, record_text(r)));
      ok = 1'b0;
    end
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
  if (queued_place[0] < 0 || queued_place[1] < 0 || queued_place[0] < stop_place ||
      queued_place[1] < queued_place[0] || queued_place[0] < status_place) begin
    fail($sformatf("channel %0d, %s: queued commands at records %0d and %0d, stop at %0d, START status at %0d",
                   channel, what, queued_place[0], queued_place[1], stop_place, status_place));
    ok = 1'b0;
  end
endtask

// Entry failures of another channel fill the status FIFO while the dump
// ring is disabled. A START for the channel follows, a restart comes while
// it is positioned or soon after it became active, and the ring is
// enabled again only after the stop could have been written.
task automatic test_queue_held_restart();
  int channel = HELD_RESTART_CHANNEL;
  int outcome[2] = '{0, 0};
  int iteration = 0;
  channel_words_t words;
  logic [1:0] resp;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  compare_model = 1'b0;
  fw_load_random_code(CODE_WORDS_RANDOM);
  l5_channel_words(600, fast_code_rate(L5_BAND), words);
  fw_configure(HELD_RESTART_OTHER, words);
  wait_core(2000);

  foreach (HELD_RESTART_DELAYS[d]) begin
    for (int kind = START_SHORT_CODE; kind <= START_LONG_STEPPING; kind++) begin
      int delay = HELD_RESTART_DELAYS[d];
      logic [7:0] tag = 8'(iteration);
      logic [31:0] epoch = $urandom;
      longint unsigned start;
      string what = $sformatf("restart %0d cycles after a held START (code kind %0d)", delay, kind);
      logic [7:0] queued_tags[2] = '{8'(100 + 2 * iteration), 8'(101 + 2 * iteration)};

      restart_start_words(restart_start_kind_e'(kind), words);
      fw_configure(channel, words);
      held_hold_ring(1'b1);
      u_axil.valid_delay_max = 0;
      for (int k = 0; k < HELD_RESTART_FAILURES; k++) begin
        fw_push(HELD_RESTART_OTHER, 4'($urandom_range(15, 9)), 0, 8'(k), 32'(k), 64'd0, resp);
      end
      start = future_start(L5_BAND, HELD_RESTART_LEAD_BLOCKS, $urandom_range(7));
      fw_start(channel, L5_BAND, start, epoch, tag, BAND_MIN_CHIPS[L5_BAND],
               BAND_MAX_CODE_RATE[L5_BAND]);
      foreach (queued_tags[q]) begin
        fw_push_okay(channel, OPCODE_CARRIER_RATE, queued_tags[q], epoch + 32'(q), 64'($urandom));
      end
      wait_core(delay);
      restart_now();
      u_axil.valid_delay_max = 2;
      wait_core(HELD_RESTART_HOLD_CYCLES);
      held_release_ring(1'b1);

      wait_stop(channel, HELD_RESTART_STOP_CYCLES, ok);
      if (!ok) return;
      wait_status(channel, tag, HELD_RESTART_STOP_CYCLES, status, ok);
      if (!ok) return;
      wait_core(2 * DRAIN_INTERVAL_CYCLES + 100);
      check_held_restart(channel, tag, queued_tags, epoch, start, what, ok);
      if (!ok) return;
      outcome[status == STATUS_STOPPED]++;
      received[HELD_RESTART_OTHER].delete();
      status_of[HELD_RESTART_OTHER].delete();
      iteration++;
    end
  end
  $display("tb_top: %0d held STARTs cut by a restart: %0d APPLIED before the stop, %0d STOPPED after it",
           iteration, outcome[0], outcome[1]);
  channel_test_end();
  compare_model = 1'b1;
endtask
