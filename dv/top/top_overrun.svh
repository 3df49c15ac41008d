// ============================================================================
// top_overrun.svh : overcommitted L5/E5a channels forcing overrun
// ============================================================================

localparam int OVERRUN_CHANNELS = 96;
localparam int OVERRUN_CODE_CHIPS = 1023;
localparam int unsigned OVERRUN_FAR_EPOCH = 1_000_000;
localparam longint unsigned OVERRUN_RUN_SAMPLES = 81_840;
localparam int TAG_START = 1;
localparam int TAG_FAR_CARRIER = 2;
localparam int TAG_FAR_CODE = 3;

// Reads a channel status word through the window
task automatic fw_read_channel_word(input int channel, input int word, output logic [31:0] data);
  u_axil.write(REG_CH_SELECT, 32'(channel));
  u_axil.write(REG_CH_WORD, 32'(word));
  u_axil.read(REG_CH_DATA, data);
endtask

task automatic test_overrun();
  int channels = (NUM_CHANNELS < OVERRUN_CHANNELS) ? NUM_CHANNELS : OVERRUN_CHANNELS;
  channel_words_t words;
  longint unsigned latest_start = 0;
  int unsigned stop_records = 0;
  int unsigned survivors = 0;
  logic [31:0] overruns;
  logic [31:0] interrupts;
  logic [31:0] active;
  logic [31:0] state;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // More channels than the engines can serve
  // ==========================================================================

  // Each channel also queues two commands for an epoch it never reaches, so
  // a stop has commands to retire.
  for (int channel = 0; channel < channels; channel++) begin
    logic [31:0] rate = fast_code_rate(L5_BAND);
    longint unsigned start = future_start(L5_BAND, START_LEAD_BLOCKS, channel % 8);

    l5_channel_words(OVERRUN_CODE_CHIPS, rate, words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, start, 0, 8'(TAG_START), BAND_MIN_CHIPS[L5_BAND], rate);
    fw_push_okay(channel, OPCODE_CARRIER_RATE, 8'(TAG_FAR_CARRIER), OVERRUN_FAR_EPOCH, {
                 32'd0, $urandom});
    fw_push_okay(channel, OPCODE_CODE_RATE, 8'(TAG_FAR_CODE), OVERRUN_FAR_EPOCH + 1, {32'd0, rate});
    if (start > latest_start) latest_start = start;
  end
  for (int channel = 0; channel < channels; channel++) begin
    wait_status(channel, TAG_START, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("START of channel %0d: status %0d", channel, status));
  end

  while (feed_newest[L5_BAND] < latest_start + OVERRUN_RUN_SAMPLES) wait_core(64);
  wait_core(4 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Stopped channels
  // ==========================================================================

  for (int channel = 0; channel < channels; channel++) begin
    int stop_index = -1;
    int carrier_index = -1;
    int code_index = -1;
    record_t stop;

    for (int k = 0; k < received[channel].size(); k++) begin
      record_t r = received[channel][k];

      case (record_kind(
          r
      ))
        KIND_STOP: begin
          if (stop_index >= 0) fail($sformatf("channel %0d: second channel-stop record", channel));
          stop_index = k;
          stop = r;
        end
        KIND_DUMP: begin
          if (stop_index >= 0) begin
            fail($sformatf("channel %0d: %s after its stop record", channel, record_text(r)));
          end
        end
        KIND_STATUS: begin
          if (record_tag(r) == TAG_FAR_CARRIER) carrier_index = k;
          if (record_tag(r) == TAG_FAR_CODE) code_index = k;
        end
        default: ;
      endcase
    end

    fw_read_channel_word(channel, CH_STATE, state);
    if (stop_index < 0) begin
      survivors++;
      if (carrier_index >= 0 || code_index >= 0) begin
        fail($sformatf("channel %0d: a far command was retired while the channel runs", channel));
      end
      if (!state[0] || state[15:8] != 8'd0) begin
        fail($sformatf("channel %0d runs with CH_STATE 0x%08h", channel, state));
      end
      continue;
    end

    if (record_code(stop) != STOP_OVERRUN) begin
      fail($sformatf("channel %0d: %s, OVERRUN expected", channel, record_text(stop)));
      continue;
    end
    stop_records++;
    if (record_epoch(stop) != longint'(last_dump_epoch[channel] + 1) && !(dumps_received[channel] == 0 &&
        record_epoch(stop) == longint'(plans[channel].first_epoch))) begin
      fail($sformatf(
           "channel %0d: %s after %0d dumps, the newest of epoch %0d",
           channel,
           record_text(
               stop
           ),
           dumps_received[channel],
           last_dump_epoch[channel]
           ));
    end
    if (stop_next_sample(
            stop
        ) < ((dumps_received[channel] != 0) ? last_dump_sample[channel] + 1 :
             plans[channel].start)) begin
      fail($sformatf("channel %0d: %s, before the end of its dumps", channel, record_text(stop)));
    end

    // Queued commands retire after the stop record, in queue order
    if (carrier_index < 0 || code_index < 0) begin
      fail($sformatf("channel %0d: queued commands not retired after the overrun", channel));
    end else begin
      if (status_of[channel][TAG_FAR_CARRIER] != STATUS_STOPPED ||
          status_of[channel][TAG_FAR_CODE] != STATUS_STOPPED) begin
        fail($sformatf(
             "channel %0d: queued commands retired with %0d and %0d, STOPPED expected",
             channel,
             status_of[channel][TAG_FAR_CARRIER],
             status_of[channel][TAG_FAR_CODE]
             ));
      end
      if (!(stop_index < carrier_index && carrier_index < code_index)) begin
        fail($sformatf(
             "channel %0d: stop record, tag %0d and tag %0d at places %0d, %0d and %0d",
             channel,
             TAG_FAR_CARRIER,
             TAG_FAR_CODE,
             stop_index,
             carrier_index,
             code_index
             ));
      end
    end
    if (state[0] || state[3:1] != 3'(STOP_OVERRUN) || state[15:8] != 8'd1) begin
      fail($sformatf("channel %0d stopped by overrun with CH_STATE 0x%08h", channel, state));
    end
  end

  // ==========================================================================
  // Counters and the channels that kept running
  // ==========================================================================

  u_axil.read(REG_OVERRUN_COUNT, overruns);
  u_axil.read(REG_INT_STATUS, interrupts);
  u_axil.read(REG_ACTIVE_CHANNELS, active);
  $display("tb_top: %0d of %0d channels stopped by overrun, OVERRUN_COUNT %0d, %0d kept running",
           stop_records, channels, overruns, survivors);
  if (stop_records == 0) fail("no channel overran, so the overrun path was not exercised");
  if (overruns != stop_records) begin
    fail($sformatf("OVERRUN_COUNT %0d with %0d OVERRUN stop records", overruns, stop_records));
  end
  if (!interrupts[INT_OVERRUN]) fail("INT_STATUS.OVERRUN not raised");
  if (active[7:0] != 8'(survivors)) begin
    fail($sformatf("ACTIVE_CHANNELS reads %0d with %0d channels running", active[7:0], survivors));
  end
  if (survivors == 0) fail("every channel overran");

  for (int channel = 0; channel < channels; channel++) begin
    longint allowed;
    longint unsigned samples;

    if (stop_reason[channel] != 0) begin
      check_dump_sequence(channel, 1'b1);
      continue;
    end
    samples = epoch_samples(OVERRUN_CODE_CHIPS, plans[channel].max_rate);
    allowed = longint'(samples) * ((dumps_received[channel] == 0) ? 2 : 1) + 8 * BLOCK_SAMPLES;
    if (channel_lag(channel) > allowed) begin
      fail($sformatf(
           "channel %0d still runs %0d samples behind the ring after %0d dumps",
           channel,
           channel_lag(
               channel
           ),
           dumps_received[channel]
           ));
    end
    check_dump_sequence(channel, 1'b0);
  end
  channel_test_end();
endtask
