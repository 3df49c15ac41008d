// ============================================================================
// top_channel_rate_split.svh : rate commands on an epoch ending mid-group
// ============================================================================

localparam int SPLIT_CHANNELS = 7;
localparam int SPLIT_DRAWS_MAX = 1000;

// Code position of the start words in 2^-32 chip, counted from the start
// of the epoch the channel starts in
function automatic longint unsigned start_position(input channel_words_t words);
  longint unsigned length = words[CH_CODE][13:0];

  return ((longint'(words[CH_START_CHIP][31:24]) * length + longint'(words[CH_START_CHIP][13:0]))
          << 32) + longint'(words[CH_START_FRACTION]);
endfunction

// First sample at or past a position
function automatic longint unsigned crossing(
    input longint unsigned from, input longint unsigned position, input longint unsigned target,
    input logic [31:0] rate);
  return from + (target - position + longint'(rate) - 1) / longint'(rate);
endfunction

task automatic test_channel_rate_split();
  int bands[SPLIT_CHANNELS] = '{2, 2, 2, 0, 0, 1, 2};
  longint unsigned boundary[SPLIT_CHANNELS];
  longint unsigned next_boundary[SPLIT_CHANNELS];
  int unsigned target[SPLIT_CHANNELS];
  int channel_list[$];
  channel_words_t words;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Channels whose epoch `target` begins on lane 1 to 7
  // ==========================================================================

  for (int channel = 0; channel < SPLIT_CHANNELS; channel++) begin
    int band = bands[channel];
    int periods = 1 + channel % 2;
    int length = BAND_MIN_CHIPS[band] / periods + $urandom_range(100);
    longint unsigned epoch_chips = longint'(length * periods);
    int lane = 1 + channel;
    longint unsigned start = future_start(band, 3, $urandom_range(7));
    logic [31:0] rate;
    logic [31:0] new_rate = fast_code_rate(band);
    logic [31:0] later_rate = fast_code_rate(band);
    logic [31:0] carrier_rate = $urandom;
    longint unsigned position;
    longint unsigned epochs_before;
    int draws = 0;

    target[channel] = 32'(100 * channel + 3 + channel % 3);
    epochs_before   = target[channel] - 100 * channel;
    do begin
      rate = fast_code_rate(band);
      random_channel_words(band, length, periods, rate, CODE_WORDS_RANDOM, words);
      position = start_position(words);
      if (epoch_chips - position / (longint'(1) << 32) < BAND_MIN_CHIPS[band]) begin
        boundary[channel] =
            crossing(start, position, (epochs_before + 1) * (epoch_chips << 32), rate);
      end else begin
        boundary[channel] = crossing(start, position, epochs_before * (epoch_chips << 32), rate);
      end
      draws++;
    end while (boundary[channel] % LANES != lane && draws < SPLIT_DRAWS_MAX);
    if (boundary[channel] % LANES != lane) fail("no code rate puts the boundary on the lane");

    // The new code rate moves the position from the boundary sample on.
    position += (boundary[channel] - start) * longint'(rate);
    next_boundary[channel] = crossing(
        boundary[channel],
        position,
        (position / (epoch_chips << 32) + 1) * (epoch_chips << 32),
        new_rate
    );
    $display("tb_top: channel %0d: epoch %0d begins at sample %0d (lane %0d), the next at %0d",
             channel, target[channel], boundary[channel], boundary[channel] % LANES,
             next_boundary[channel]);

    fw_configure(channel, words);
    fw_start(channel, band, start, 100 * channel, 8'd1, BAND_MIN_CHIPS[band],
             (rate > new_rate) ? ((rate > later_rate) ? rate : later_rate) :
             ((new_rate > later_rate) ? new_rate : later_rate));
    fw_push_okay(channel, OPCODE_CODE_RATE, 8'd2, target[channel], {32'd0, new_rate});
    fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'd3, target[channel], {32'd0, carrier_rate});
    fw_push_okay(channel, OPCODE_CODE_RATE, 8'd4, target[channel] + 2, {32'd0, later_rate});
    fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'd5, target[channel] + 3, {32'd0, ~carrier_rate});
    channel_list.push_back(channel);
  end

  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Epochs
  // ==========================================================================

  foreach (channel_list[k]) begin
    wait_dumps(k, target[k] - 100 * k + 6, band_cycles(
               bands[k], 12 * epoch_samples(plans[k].min_chips * 2, plans[k].max_rate)), ok);
    if (!ok) return;
  end
  stop_channels(channel_list, 8'd6, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Checks
  // ==========================================================================

  foreach (channel_list[k]) begin
    record_t previous_dump = dump_of(k, target[k] - 1);
    record_t named = dump_of(k, target[k]);
    longint unsigned began = dump_last_sample(previous_dump) + 1;
    longint unsigned ended = dump_last_sample(named);

    check_dump_sequence(k, 1'b1);
    for (int tag = 2; tag <= 5; tag++) begin
      if (!status_of[k].exists(tag) || status_of[k][tag] != STATUS_APPLIED) begin
        fail($sformatf("channel %0d: rate command of tag %0d not APPLIED", k, tag));
      end
    end
    if (record_kind(previous_dump) != KIND_DUMP || record_kind(named) != KIND_DUMP) begin
      fail($sformatf("channel %0d: dumps around epoch %0d missing", k, target[k]));
      continue;
    end
    if (began != boundary[k]) begin
      fail($sformatf(
           "channel %0d: epoch %0d began at sample %0d, expected %0d",
           k,
           target[k],
           began,
           boundary[k]
           ));
    end
    if (ended + 1 != next_boundary[k]) begin
      fail($sformatf(
           "channel %0d: epoch %0d under the new rate ended at sample %0d, expected %0d",
           k,
           target[k],
           ended,
           next_boundary[k] - 1
           ));
    end
    if (dump_flags(previous_dump).rate || !dump_flags(named).rate) begin
      fail($sformatf(
           "channel %0d: RATE flags %0b and %0b on the epochs before and at %0d",
           k,
           dump_flags(previous_dump).rate,
           dump_flags(named).rate,
           target[k]
           ));
    end
    for (int later = 1; later <= 3; later++) begin
      record_t r = dump_of(k, target[k] + later);

      if (record_kind(r) == KIND_DUMP && dump_flags(r).rate != (later != 1)) begin
        fail($sformatf(
             "channel %0d: RATE flag %0b on epoch %0d", k, dump_flags(r).rate, target[k] + later));
      end
    end
  end
  channel_test_end();
endtask
