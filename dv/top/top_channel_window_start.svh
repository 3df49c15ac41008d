// ============================================================================
// top_channel_window_start.svh : channel window closed from the START push
// ============================================================================

localparam int WINDOW_CHANNELS = 8;
localparam int WINDOW_RUN_DUMPS = 3;

// Window write whose response is checked by the caller
task automatic fw_window_write(input int word, input logic [31:0] value, output logic [1:0] resp);
  u_axil.write(REG_CH_WORD, 32'(word));
  u_axil.check_bresp = 1'b0;
  u_axil.write(REG_CH_DATA, value);
  u_axil.check_bresp = 1'b1;
  resp = u_axil.last_bresp;
endtask

// Every configuration word reads back as written before the START
task automatic check_window_words(input int channel, input channel_words_t words);
  logic [31:0] data;

  u_axil.write(REG_CH_SELECT, 32'(channel));
  for (int word = 0; word < CH_CONFIG_WORDS; word++) begin
    u_axil.write(REG_CH_WORD, 32'(word));
    u_axil.read(REG_CH_DATA, data);
    if (data !== words[word]) begin
      fail($sformatf(
           "channel %0d: window word %0d reads 0x%08h, 0x%08h was written before the START",
           channel,
           word,
           data,
           words[word]
           ));
    end
  end
endtask

task automatic test_channel_window_start();
  channel_words_t words[WINDOW_CHANNELS];
  int stopped_list[$];
  int running[$];
  logic [1:0] resp;
  int accepted = 0;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Window writes at once after the START push
  // ==========================================================================

  // Half of the channels stop at their start sample, half run a few epochs.
  // Each start sample lies blocks ahead, so every write below comes before
  // the channel's first block.
  u_axil.valid_delay_max = 0;
  u_axil.ready_delay_max = 0;
  for (int channel = 0; channel < WINDOW_CHANNELS; channel++) begin
    logic [31:0] rate = fast_code_rate(L5_BAND);
    longint unsigned start = future_start(L5_BAND, 4 + channel % 3, channel);
    bit stop_at_start = channel % 2 == 0;

    random_channel_words(L5_BAND, 600, 1, rate, CODE_WORDS_RANDOM, words[channel]);
    words[channel][CH_CTRL][3:2] = 2'b00;
    fw_configure(channel, words[channel]);
    u_axil.write(REG_CH_WORD, 32'(CH_START_CODE_RATE));
    fw_start(channel, L5_BAND, start, 32'(100 * channel), 8'd1, BAND_MIN_CHIPS[L5_BAND], rate);

    // The data write follows the push with no other access between
    u_axil.check_bresp = 1'b0;
    u_axil.write(REG_CH_DATA, rate ^ 32'h0001_0000);
    u_axil.check_bresp = 1'b1;
    resp = u_axil.last_bresp;
    if (resp != RESP_SLVERR) begin
      accepted++;
      fail($sformatf(
           "channel %0d: window write at once after the START push got response %0d, SLVERR expected",
           channel,
           resp
           ));
    end
    fw_window_write(CH_CTRL, words[channel][CH_CTRL] ^ 32'h0000_0001, resp);
    if (resp != RESP_SLVERR) begin
      accepted++;
      fail($sformatf(
           "channel %0d: CH_CTRL write after the START push got response %0d, SLVERR expected",
           channel,
           resp
           ));
    end
    if (stop_at_start) begin
      fw_push_okay(channel, OPCODE_STOP, 8'd2, 32'(100 * channel), 64'd0);
      stopped_list.push_back(channel);
    end else begin
      running.push_back(channel);
    end
  end
  u_axil.valid_delay_max = 2;
  u_axil.ready_delay_max = 2;

  // ==========================================================================
  // Channels stopped at their start sample
  // ==========================================================================

  foreach (stopped_list[k]) begin
    int channel = stopped_list[k];

    wait_status(channel, 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("START of channel %0d: status %0d", channel, status));
    wait_stop(channel, band_cycles(L5_BAND, 8 * BLOCK_SAMPLES), ok);
    if (!ok) return;
    if (dumps_received[channel] != 0) begin
      fail($sformatf("channel %0d wrote %0d dumps", channel, dumps_received[channel]));
    end
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (stopped_list[k]) check_window_words(stopped_list[k], words[stopped_list[k]]);

  // An idle channel takes window writes again
  foreach (stopped_list[k]) begin
    u_axil.write(REG_CH_SELECT, 32'(stopped_list[k]));
    fw_window_write(CH_TAPS_EARLY, words[stopped_list[k]][CH_TAPS_EARLY], resp);
    if (resp != RESP_OKAY) begin
      fail($sformatf("channel %0d: window write after the stop got response %0d", stopped_list[k],
                     resp));
    end
    kgm_chan_config(stopped_list[k], CH_TAPS_EARLY, words[stopped_list[k]][CH_TAPS_EARLY]);
  end

  // ==========================================================================
  // Channels that ran with the settings of their START
  // ==========================================================================

  foreach (running[k]) begin
    wait_dumps(running[k], WINDOW_RUN_DUMPS, band_cycles(
               L5_BAND, (WINDOW_RUN_DUMPS + 8) * epoch_samples(600, plans[running[k]].max_rate)), ok);
    if (!ok) return;
  end

  // A write while the channel runs is refused as well
  u_axil.write(REG_CH_SELECT, 32'(running[0]));
  fw_window_write(CH_START_CARRIER, 32'h1234_5678, resp);
  if (resp != RESP_SLVERR) begin
    fail($sformatf("channel %0d: window write while running got response %0d", running[0], resp));
  end

  stop_channels(running, 8'd3, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (running[k]) begin
    check_dump_sequence(running[k], 1'b1);
    check_window_words(running[k], words[running[k]]);
  end
  $display("tb_top: %0d of %0d window writes after a START push were accepted", accepted,
           2 * WINDOW_CHANNELS);
  channel_test_end();
endtask
