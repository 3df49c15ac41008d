// ============================================================================
// top_loop_rate_command.svh : rate commands on tracking channels, next epoch
// ============================================================================

localparam int RATE_COMMAND_LENGTH = 1023;
localparam real RATE_COMMAND_SAMPLES = 4092.0;
localparam real RATE_COMMAND_CN0_DBHZ = 60.0;
localparam int RATE_COMMAND_ENTRY = 5;
localparam int RATE_COMMAND_ROUNDS = 3;

// Channel 0 takes CARRIER_RATE commands, channel 1 CODE_RATE and channel 2
// both on one epoch. The rates are a little off the loop's, so the dumps
// tell which rate ran.
task automatic test_loop_rate_command();
  channel_words_t words;
  loop_gains_t gains;
  int channel_list[$] = '{0, 1, 2};
  merge_meeting_t meetings[$];
  logic [7:0] tag[3] = '{8'd2, 8'd2, 8'd2};
  longint unsigned start;
  int unsigned last_epoch[3] = '{0, 0, 0};
  int sat;
  int status;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  sat = loop_satellite(LOOP_CHIP_HZ, RATE_COMMAND_LENGTH, 0.0, RATE_COMMAND_CN0_DBHZ, KGM_MOD_BPSK,
                       0);
  choose_sample_settings();
  loop_test_start();
  gains = loop_plain_design(0.0624, 0.0, 0.05);
  fw_bw_entry(RATE_COMMAND_ENTRY, loop_entry(gains, RATE_COMMAND_SAMPLES));

  start = future_start(LOOP_BAND, 3, $urandom_range(7));
  foreach (channel_list[k]) begin
    words = loop_channel_words(
        sat,
        start,
        RATE_COMMAND_LENGTH,
        MOD_BPSK,
        LOOP_TRACKING,
        RATE_COMMAND_ENTRY,
        1'b1,
        LOOP_CHIP_HZ
    );
    loop_start(k, words, start, 0, BAND_MIN_CHIPS[LOOP_BAND]);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  for (int round = 0; round < RATE_COMMAND_ROUNDS; round++) begin
    foreach (channel_list[k]) begin
      merge_meeting_t meeting;
      logic [31:0] carrier;
      logic [31:0] code;

      meeting.channel = k;
      meeting.carrier = (k != 1);
      meeting.code = (k != 0);
      loop_wait_dumps('{k}, dumps_received[k] + 3, 8 * 4200 + 16384, ok);
      if (!ok) return;
      if (merge_model_rates(k, carrier, code) == 0) begin
        fail($sformatf("channel %0d: no loop rates in the model", k));
        return;
      end
      meeting.epoch = loop_safe_epoch(k);
      if (meeting.carrier) begin
        loop_push(k, OPCODE_CARRIER_RATE, 0, tag[k], meeting.epoch, {
                  32'd0, carrier + 32'(longint'(5.0 / LOOP_BAND_HZ * 4294967296.0))});
        tag[k]++;
      end
      if (meeting.code) begin
        loop_push(k, OPCODE_CODE_RATE, 0, tag[k], meeting.epoch, {32'd0, code + (code >> 19)});
        tag[k]++;
      end
      last_epoch[k] = meeting.epoch;
      meetings.push_back(meeting);
    end
  end

  foreach (channel_list[k]) begin
    while (last_dump_epoch[k] < longint'(last_epoch[k]) + 3 && stop_reason[k] == 0) wait_core(1000);
    loop_check_state(k, "after the commands");
  end
  stop_channels(channel_list, 8'd200, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Flags of x, x + 1 and x + 2
  // ==========================================================================

  foreach (meetings[m]) begin
    int channel = meetings[m].channel;
    int unsigned x = meetings[m].epoch;
    bit both = meetings[m].carrier && meetings[m].code;
    bit want_rate[3] = '{1'b1, !both, 1'b1};
    bit want_loop[3] = '{!both, !both, 1'b1};
    string kind = both ? "both rates" : (meetings[m].carrier ? "carrier rate" : "code rate");

    // The loop update for x + 1 comes from the dump of x - 1 and must have
    // rates, or the case is not exercised.
    for (int back = 2; back >= 1; back--) begin
      int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
      longint prompt;
      int unsigned code_rate;

      if (kgl_dump_figures(
              channel,
              x - back,
              mode,
              phase,
              dll,
              prompt,
              rates,
              carrier_rate,
              code_rate,
              slew_valid,
              slew
          ) == 0 || rates == 0) begin
        fail($sformatf("channel %0d: no loop update from the dump of epoch %0d", channel, x - back
             ));
      end
    end
    for (int after = 0; after < 3; after++) begin
      record_t r = dump_of(channel, x + after);

      if (record_kind(r) != KIND_DUMP) begin
        fail($sformatf("channel %0d: no dump of epoch %0d", channel, x + after));
        continue;
      end
      if (dump_flags(r).rate != want_rate[after] || dump_flags(r).loop != want_loop[after]) begin
        fail($sformatf(
             "channel %0d: %s, after a %s command at epoch %0d, RATE and LOOP %0b%0b expected",
             channel,
             record_text(
                 r
             ),
             kind,
             x,
             want_rate[after],
             want_loop[after]
             ));
      end
    end
    $display(
        "tb_top: channel %0d: %s command at epoch %0d, dumps %0d to %0d flags 0x%02h 0x%02h 0x%02h",
        channel, kind, x, x, x + 2, dump_flags(dump_of(channel, x)), dump_flags(
        dump_of(channel, x + 1)), dump_flags(dump_of(channel, x + 2)));
  end
  foreach (channel_list[k]) begin
    check_dump_sequence(k, 1'b1);
    for (logic [7:0] t = 8'd2; t < tag[k]; t++) begin
      if (!status_of[k].exists(t) || status_of[k][t] != STATUS_APPLIED)
        fail($sformatf("channel %0d: rate command of tag %0d not APPLIED", k, t));
    end
  end
  channel_test_end();
  loop_report();
endtask
