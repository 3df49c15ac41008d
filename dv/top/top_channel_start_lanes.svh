// ============================================================================
// top_channel_start_lanes.svh : starts on every lane of a group, and stops
// ============================================================================

localparam int LANES = 8;
localparam int LANE_CHANNELS = 2 * LANES;
localparam int CODE_WORDS_RANDOM = 256;

// Code rate up to a tenth below the sub-band largest, so epochs end on any lane
function automatic logic [31:0] fast_code_rate(input int band);
  logic [31:0] largest = BAND_MAX_CODE_RATE[band];

  return largest - 32'($urandom_range(largest / 10));
endfunction

task automatic test_channel_start_lanes();
  channel_words_t words;
  int channel_list[$];
  int lane_ends[LANES];
  int status;
  bit ok;
  int at_start = LANE_CHANNELS;
  int after_first = LANE_CHANNELS + 1;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Starts on lanes 0 to 7 of L5/E5a (channels 0 to 7) and L1/E1 (8 to 15)
  // ==========================================================================

  for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
    int band = (channel < LANES) ? 2 : 0;
    int length = 512 + $urandom_range(200);
    logic [31:0] rate = fast_code_rate(band);
    longint unsigned start = future_start(band, 3, channel % LANES);

    random_channel_words(band, length, 1, rate, CODE_WORDS_RANDOM, words);
    fw_configure(channel, words);
    fw_start(channel, band, start, 32'(channel * 1000), 8'd1, length, rate);
    channel_list.push_back(channel);
  end

  // A STOP that names the start epoch, and one that names the next epoch
  for (int channel = at_start; channel <= after_first; channel++) begin
    logic [31:0] rate = fast_code_rate(2);
    longint unsigned start = future_start(2, 3, 3 + channel % 4);

    random_channel_words(2, 600, 1, rate, CODE_WORDS_RANDOM, words);
    fw_configure(channel, words);
    fw_start(channel, 2, start, 7, 8'd1, 600, rate);
    fw_push_okay(channel, OPCODE_STOP, 8'd2, (channel == at_start) ? 7 : 8, 64'd0);
  end

  for (int channel = 0; channel <= after_first; channel++) begin
    wait_status(channel, 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("START of channel %0d: status %0d", channel, status));
  end

  // ==========================================================================
  // Epochs
  // ==========================================================================

  foreach (channel_list[k]) begin
    int channel = channel_list[k];
    longint unsigned samples = epoch_samples(plans[channel].min_chips, plans[channel].max_rate);

    wait_dumps(channel, 6, band_cycles(plans[channel].band, 8 * samples), ok);
    if (!ok) return;
  end
  for (int channel = at_start; channel <= after_first; channel++) begin
    wait_stop(channel, band_cycles(2, 4096), ok);
    if (!ok) return;
  end
  stop_channels(channel_list, 8'd3, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Checks
  // ==========================================================================

  foreach (lane_ends[lane]) lane_ends[lane] = 0;
  foreach (channel_list[k]) begin
    int channel = channel_list[k];

    check_dump_sequence(channel, 1'b1);
    for (int r = 0; r < received[channel].size(); r++) begin
      if (record_kind(received[channel][r]) == KIND_DUMP) begin
        lane_ends[dump_last_sample(received[channel][r])%LANES]++;
      end
    end
  end
  $display("tb_top: epochs ended on lanes 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d", lane_ends[0],
           lane_ends[1], lane_ends[2], lane_ends[3], lane_ends[4], lane_ends[5], lane_ends[6],
           lane_ends[7]);
  foreach (lane_ends[lane]) begin
    if (lane_ends[lane] == 0) fail($sformatf("no epoch ended on lane %0d", lane));
  end

  // Stopped at the start sample: no dump. Stopped after the first epoch:
  // one dump with FIRST and FINAL, then the stop record at its end.
  if (dumps_received[at_start] != 0) begin
    fail($sformatf(
         "channel %0d wrote %0d dumps with a STOP for its start epoch",
         at_start,
         dumps_received[at_start]
         ));
  end
  for (int r = 0; r < received[at_start].size(); r++) begin
    longint unsigned next = stop_next_sample(received[at_start][r]);

    if (record_kind(received[at_start][r]) == KIND_STOP && next != plans[at_start].start) begin
      fail($sformatf(
           "channel %0d stopped at sample %0d, start sample %0d",
           at_start,
           next,
           plans[at_start].start
           ));
    end
  end
  if (dumps_received[after_first] != 1) begin
    fail($sformatf(
         "channel %0d wrote %0d dumps with a STOP for its second epoch",
         after_first,
         dumps_received[after_first]
         ));
  end
  check_dump_sequence(after_first, 1'b1);
  channel_test_end();
endtask
