// ============================================================================
// top_loop_stage_merge.svh : commands against loop updates, bypass
// ============================================================================

localparam int MERGE_LENGTH = 1023;
localparam real MERGE_SAMPLES = 4092.0;
localparam real MERGE_CN0_DBHZ = 60.0;
localparam int MERGE_ENTRY = 7;
localparam int MERGE_RING_LOG2 = 8;
localparam int MERGE_MEETINGS = 6;
localparam int MERGE_BYPASS_COMMANDS = 4;
localparam int MERGE_TRACKING_DUMPS = 8;
localparam int MERGE_PAUSE_MAX = 40000;
localparam int MERGE_READY_PERCENT = 40;

typedef struct {
  int          channel;
  int unsigned epoch;
  bit          carrier;
  bit          code;
} merge_meeting_t;

bit merge_pressure = 1'b0;

// Firmware stops reading the ring for random spells, so the four-slot ring
// fills and the loop engine waits on it. A spell is at most three blocks of
// samples, short of the ring's intact window.
task automatic merge_backpressure();
  while (merge_pressure) begin
    wait_core($urandom_range(MERGE_PAUSE_MAX));
    drain_paused = 1'b1;
    wait_core(500 + $urandom_range(MERGE_PAUSE_MAX));
    drain_paused = 1'b0;
  end
endtask

// Newest dump of the channel in the model, at or after the ring's newest
function automatic int merge_model_rates(input int channel, output logic [31:0] carrier,
                                         output logic [31:0] code);
  for (longint e = last_dump_epoch[channel] + 8; e >= 0 && e >= last_dump_epoch[channel]; e--) begin
    int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
    longint prompt;
    int unsigned code_rate;

    if (kgl_dump_figures(channel, 32'(e), mode, phase, dll, prompt, rates, carrier_rate, code_rate,
                         slew_valid, slew) != 0 && rates != 0) begin
      carrier = 32'(carrier_rate);
      code = code_rate;
      return 1;
    end
  end
  return 0;
endfunction

task automatic test_stage_merge();
  channel_words_t words;
  loop_gains_t gains;
  int channel_list[$] = '{0, 1, 2};
  merge_meeting_t meetings[$];
  int unsigned bypass_epoch[3];
  int unsigned tracking_epoch[3];
  longint unsigned start;
  logic [7:0] tag = 8'd2;
  int sat;
  int status;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(LOOP_CHIP_HZ, MERGE_LENGTH, 0.0, MERGE_CN0_DBHZ, KGM_MOD_BPSK, 0);
  choose_sample_settings();
  dump_ring_log2 = MERGE_RING_LOG2;
  loop_test_start();
  gains = loop_plain_design(0.0624, 0.0, 0.05);
  fw_bw_entry(MERGE_ENTRY, loop_entry(gains, MERGE_SAMPLES));

  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  foreach (channel_list[k]) begin
    words = loop_channel_words(sat, start, MERGE_LENGTH, MOD_BPSK, LOOP_TRACKING, MERGE_ENTRY,
                               1'b1, LOOP_CHIP_HZ);
    loop_start(k, words, start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end
  u_memory.ready_percent = MERGE_READY_PERCENT;
  merge_pressure = 1'b1;
  fork
    merge_backpressure();
  join_none

  // ==========================================================================
  // Rate commands naming epochs that the loop also updates
  // ==========================================================================

  for (int m = 0; m < MERGE_MEETINGS; m++) begin
    merge_meeting_t meeting;
    logic [31:0] carrier;
    logic [31:0] code;
    int choice = $urandom_range(2);

    meeting.channel = m % 2;
    loop_wait_dumps('{meeting.channel}, dumps_received[meeting.channel] + 2, 6 * 4200 + 16384, ok);
    if (!ok) return;
    if (merge_model_rates(meeting.channel, carrier, code) == 0) begin
      fail($sformatf("channel %0d: no loop rates in the model", meeting.channel));
      return;
    end
    meeting.epoch = loop_safe_epoch(meeting.channel);
    meeting.carrier = (choice != 1);
    meeting.code = (choice != 0);

    // Carrier 5 Hz off the loop and code 2 ppm off it, so the dumps tell
    // which won
    if (meeting.carrier) begin
      loop_push(meeting.channel, OPCODE_CARRIER_RATE, 0, tag, meeting.epoch,
                {32'd0, carrier + 32'(longint'(5.0 / LOOP_BAND_HZ * 4294967296.0))});
      tag++;
    end
    if (meeting.code) begin
      loop_push(meeting.channel, OPCODE_CODE_RATE, 0, tag, meeting.epoch,
                {32'd0, code + (code >> 19)});
      tag++;
    end
    meetings.push_back(meeting);
  end

  // ==========================================================================
  // Bypass with firmware rates, then tracking again from them
  // ==========================================================================

  foreach (channel_list[k]) begin
    bypass_epoch[k] = loop_safe_epoch(k);
    loop_push(k, OPCODE_LOOP_MODE, LOOP_BYPASS, tag, bypass_epoch[k], 64'd0);
    tag++;
  end
  for (int c = 0; c < MERGE_BYPASS_COMMANDS; c++) begin
    foreach (channel_list[k]) begin
      logic [31:0] carrier;
      logic [31:0] code;
      int unsigned epoch;

      loop_wait_dumps('{k}, dumps_received[k] + 2, 6 * 4200 + 16384, ok);
      if (!ok) return;
      epoch = loop_safe_epoch(k);
      if (epoch < bypass_epoch[k]) epoch = bypass_epoch[k];
      loop_true_rates(sat, last_dump_sample[k], carrier, code);
      loop_push(k, OPCODE_CARRIER_RATE, 0, tag, epoch, {32'd0, carrier});
      loop_push(k, OPCODE_CODE_RATE, 0, tag + 8'd1, epoch, {32'd0, code});
      tag += 2;
    end
  end
  foreach (channel_list[k]) begin
    tracking_epoch[k] = loop_safe_epoch(k);
    loop_push(k, OPCODE_LOOP_MODE, LOOP_TRACKING, tag, tracking_epoch[k], 64'd0);
    tag++;
  end
  foreach (channel_list[k]) begin
    loop_wait_dumps('{k}, 0, 0, ok);
    while (last_dump_epoch[k] < longint'(tracking_epoch[k]) + MERGE_TRACKING_DUMPS &&
           stop_reason[k] == 0)
      wait_core(1000);
  end
  merge_pressure = 1'b0;
  wait (!drain_paused);
  u_memory.ready_percent = 70;
  foreach (channel_list[k]) loop_check_state(k, "after bypass");
  stop_channels(channel_list, tag, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Flags of the epochs where commands and the loop met, and of the modes
  // ==========================================================================

  begin
    int met = 0;
    int flag_errors = 0;
    int bypass_dumps = 0;

    foreach (meetings[m]) begin
      int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
      longint prompt;
      int unsigned code_rate;
      record_t r = dump_of(meetings[m].channel, meetings[m].epoch);

      if (kgl_dump_figures(meetings[m].channel, meetings[m].epoch - 2, mode, phase, dll, prompt,
                           rates, carrier_rate, code_rate, slew_valid, slew) != 0 && rates != 0)
        met++;
      if (record_kind(r) != KIND_DUMP) begin
        fail($sformatf("channel %0d: no dump of epoch %0d", meetings[m].channel, meetings[m].epoch));
        continue;
      end
      // A bypass command naming the same epoch keeps the loop's fields out
      if (!dump_flags(r).rate || dump_flags(r).loop != (!(meetings[m].carrier && meetings[m].code) &&
                                                         meetings[m].epoch < bypass_epoch[meetings[m].channel])) begin
        flag_errors++;
        fail($sformatf("channel %0d: %s with carrier %0b and code %0b commanded",
                       meetings[m].channel, record_text(r), meetings[m].carrier, meetings[m].code));
      end
    end
    foreach (channel_list[k]) begin
      record_t dumps[$];

      check_dump_sequence(k, 1'b1);
      loop_dumps(k, dumps);
      loop_trace(k, sat, dumps);
      foreach (dumps[d]) begin
        longint epoch = longint'(record_epoch(dumps[d]));

        if (epoch >= bypass_epoch[k] && epoch < tracking_epoch[k] + 2) begin
          bypass_dumps++;
          if (dump_flags(dumps[d]).loop)
            fail($sformatf("channel %0d: %s has a loop rate in bypass", k, record_text(dumps[d])));
        end else if (epoch >= tracking_epoch[k] + 2 && !dump_flags(dumps[d]).loop) begin
          fail($sformatf("channel %0d: %s lacks a loop rate in tracking", k, record_text(dumps[d])));
        end
      end
    end
    $display(
        "tb_top: %0d of %0d commands met a loop update of their epoch under random dump-ring backpressure, %0d bypass dumps, ring peak %0d of %0d records",
        met, meetings.size(), bypass_dumps, ring_peak_records, (1 << MERGE_RING_LOG2) / RECORD_BYTES - 1);
    if (met != meetings.size()) fail("a command epoch had no loop update");
    if (ring_peak_records < (1 << MERGE_RING_LOG2) / RECORD_BYTES - 1) fail("the dump ring never filled");
  end
  channel_test_end();
  loop_report();
endtask
