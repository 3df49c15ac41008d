// ============================================================================
// top_channel_retire_refused.svh : commands queued behind a refused START
// ============================================================================

localparam int REFUSED_RETIRE_BLOCKERS = 8;
localparam int REFUSED_RETIRE_VICTIMS = 5;
localparam int REFUSED_RETIRE_FIRST = 8;
localparam int REFUSED_RETIRE_CODE = 16383;
localparam int REFUSED_RETIRE_EPOCH = 10;
localparam int REFUSED_QUEUED = 3;
localparam int REFUSED_RETIRE_PROBE = 25;

// Exactly one status record of `tag`, returned with its place in the
// channel's records, or -1
function automatic int single_status(input int channel, input int tag, output int code);
  int place = -1;
  int count = 0;

  code = -1;
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STATUS && record_tag(r) == tag) begin
      count++;
      place = k;
      code  = record_code(r);
    end
  end
  if (count != 1) begin
    fail($sformatf("channel %0d: %0d status records for tag %0d", channel, count, tag));
    return -1;
  end
  return place;
endfunction

// Refused STARTs wait behind STARTs far into long codes. Commands pushed
// for the channel while its START is still accepted and not refused are
// queued, and the CONFIG stop must retire each with STOPPED after the stop
// record, in queue order. The channel model applies a START at once and
// cannot follow this, so the records are checked here alone.
task automatic test_channel_retire_refused();
  channel_words_t words;
  longint unsigned start[REFUSED_RETIRE_VICTIMS];
  bit active_after[REFUSED_RETIRE_VICTIMS];
  int victims[$];
  int code;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  compare_model = 1'b0;
  fw_load_random_code(CODE_WORDS_RANDOM);

  for (int k = 0; k < REFUSED_RETIRE_BLOCKERS; k++) begin
    random_channel_words(L5_BAND, REFUSED_RETIRE_CODE, 1, fast_code_rate(L5_BAND),
                         CODE_WORDS_RANDOM, words);
    words[CH_CTRL][3:2] = 2'b00;
    words[CH_START_CHIP] = {
      8'd0, 1'b0, 7'd0, 2'd0, 14'(REFUSED_RETIRE_CODE - 1 - $urandom_range(200))
    };
    words[CH_SECONDARY] = {4'd0, 12'd0, 8'd1, 8'd1};
    fw_configure(k, words);
  end
  for (int k = 0; k < REFUSED_RETIRE_VICTIMS; k++) begin
    random_channel_words(L5_BAND, 600, 1, BAND_MAX_CODE_RATE[L5_BAND] + 32'd1, CODE_WORDS_RANDOM,
                         words);
    fw_configure(REFUSED_RETIRE_FIRST + k, words);
    victims.push_back(REFUSED_RETIRE_FIRST + k);
  end

  // ==========================================================================
  // Commands behind refused STARTs
  // ==========================================================================

  for (int k = 0; k < REFUSED_RETIRE_BLOCKERS; k++) begin
    fw_start(k, L5_BAND, future_start(L5_BAND, 6, k), 0, 8'd1, BAND_MIN_CHIPS[L5_BAND],
             BAND_MAX_CODE_RATE[L5_BAND]);
  end
  foreach (victims[k]) begin
    int channel = victims[k];

    start[k] = future_start(L5_BAND, 2, k);
    fw_start(channel, L5_BAND, start[k], REFUSED_RETIRE_EPOCH, 8'd1, BAND_MIN_CHIPS[L5_BAND],
             BAND_MAX_CODE_RATE[L5_BAND]);
    fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'd2, REFUSED_RETIRE_EPOCH + 1, {32'd0, $urandom});
    fw_push_okay(channel, OPCODE_TAP_OFFSETS, 8'd3, REFUSED_RETIRE_EPOCH + 2, {
                 16'(200), 16'(60), 16'(-60), 16'(-200)});
    fw_push_okay(channel, OPCODE_SLEW, 8'd4, REFUSED_RETIRE_EPOCH + 2, {32'd0, 32'(-300)});

    // Still active once the commands are in means they were queued
    u_axil.write(REG_CH_SELECT, 32'(channel));
    u_axil.write(REG_CH_WORD, 32'(REFUSED_RETIRE_PROBE));
    u_axil.check_bresp = 1'b0;
    u_axil.write(REG_CH_DATA, 32'h0);
    u_axil.check_bresp = 1'b1;
    active_after[k] = u_axil.last_bresp == RESP_SLVERR;
  end
  foreach (victims[k]) begin
    wait_stop(victims[k], 40000, ok);
    if (!ok) return;
    wait_status(victims[k], 1 + REFUSED_QUEUED, 20000, status, ok);
    if (!ok) return;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  foreach (victims[k]) begin
    int channel = victims[k];
    int stop_place = -1;
    int previous = -1;
    record_t stop;

    for (int r = 0; r < received[channel].size(); r++) begin
      if (record_kind(received[channel][r]) == KIND_STOP && stop_place < 0) begin
        stop_place = r;
        stop = received[channel][r];
      end
    end
    $display("tb_top: channel %0d: %s, %s once its commands were pushed", channel, record_text(stop
             ), active_after[k] ? "active" : "idle");
    if (record_code(
            stop
        ) != STOP_CONFIG || record_epoch(
            stop
        ) != REFUSED_RETIRE_EPOCH || stop_next_sample(
            stop
        ) != start[k]) begin
      fail($sformatf(
           "channel %0d: %s, CONFIG at epoch %0d and sample %0d expected",
           channel,
           record_text(
               stop
           ),
           REFUSED_RETIRE_EPOCH,
           start[k]
           ));
    end
    if (single_status(channel, 1, code) >= 0 && code != STATUS_BAD_FIELD) begin
      fail($sformatf("channel %0d: refused START with status %0d", channel, code));
    end
    for (int tag = 2; tag < 2 + REFUSED_QUEUED; tag++) begin
      int place = single_status(channel, tag, code);

      if (place < 0) continue;
      if (active_after[k] && code != STATUS_STOPPED) begin
        fail($sformatf(
             "channel %0d: tag %0d queued behind the refused START ended %0d, STOPPED expected",
             channel,
             tag,
             code
             ));
      end
      if (code != STATUS_STOPPED && code != STATUS_OUT_OF_ORDER) begin
        fail($sformatf("channel %0d: tag %0d ended with status %0d", channel, tag, code));
      end
      if (code == STATUS_STOPPED && (place < stop_place || place < previous)) begin
        fail($sformatf(
             "channel %0d: tag %0d retired before the stop record or out of queue order",
             channel,
             tag
             ));
      end
      if (code == STATUS_STOPPED) previous = place;
    end
  end

  // ==========================================================================
  // A START with a lower epoch after the refusal
  // ==========================================================================

  foreach (victims[k]) begin
    int channel = victims[k];
    logic [31:0] rate = fast_code_rate(L5_BAND);

    l5_channel_words(600, rate, words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 3, k), 3, 8'd5, BAND_MIN_CHIPS[L5_BAND], rate);
    fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'd6, 2, {32'd0, $urandom});
    fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'd7, 5, {32'd0, $urandom});
  end
  foreach (victims[k]) begin
    wait_status(victims[k], 7, band_cycles(L5_BAND, 3 * BLOCK_SAMPLES + 6 * 1300), status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("channel %0d: tag 7 status %0d", victims[k], status));
    if (single_status(victims[k], 5, code) >= 0 && code != STATUS_APPLIED)
      fail($sformatf("channel %0d: START after the refusal: status %0d", victims[k], code));
    if (single_status(victims[k], 6, code) >= 0 && code != STATUS_OUT_OF_ORDER)
      fail($sformatf(
           "channel %0d: command below the new START's epoch: status %0d", victims[k], code));
  end
  stop_channels(victims, 8'd8, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (victims[k]) check_dump_sequence(victims[k], 1'b1);
  channel_test_end();
  compare_model = 1'b1;
endtask
