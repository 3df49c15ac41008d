// ============================================================================
// top_start_first_block.svh : STARTs active as a sub-band's first block completes
// ============================================================================

// Push delays, in core cycles before the ADC edge that samples the last
// sample of the sub-band's first complete block, at the centre of the
// sweep. A START pushed 148 or 149 cycles ahead on L1/E1, 139 or 140 on G1,
// or 157 or 158 on L5/E5a becomes active as that block completes, on the
// default and the layout build alike.
localparam int FIRST_BLOCK_CENTRE[BANDS] = '{149, 140, 158};
localparam int FIRST_BLOCK_SPAN = 12;
localparam int FIRST_BLOCK_LEAD_MAX = 255;
localparam int FIRST_BLOCK_EPOCH_SAMPLES = 1024;
localparam int FIRST_BLOCK_DUMPS = 2;
localparam int FIRST_BLOCK_QUIET_CYCLES = 400;
localparam int FIRST_BLOCK_SETTLE_CYCLES = 100;
localparam int FIRST_BLOCK_STATUS_CYCLES = 8000;
localparam int FIRST_BLOCK_RESTART_STOP_CYCLES = 40000;
localparam int FIRST_BLOCK_CH_EPOCH = 33;

typedef struct {
  int              channel;
  int              delay;
  longint unsigned block;
  longint unsigned edge_cycle;
  longint unsigned start;
  longint unsigned newest_at_push;
  logic [31:0]     epoch;
  logic [7:0]      tag;
  bit              lost;
} first_block_trial_t;

// ============================================================================
// Timing
// ============================================================================

// First block whose first sample came at or after the restart count
function automatic longint unsigned first_complete_block(input int band,
                                                         input longint unsigned restart_count);
  longint unsigned first_sample = (restart_count + BAND_DECIMATION[band] - 1) /
      BAND_DECIMATION[band];

  return (first_sample + BLOCK_SAMPLES - 1) / BLOCK_SAMPLES;
endfunction

// Number of the first core rising edge at or after the ADC rising edge that
// samples receiver count `count`. Both clocks run free, so each edge time
// follows from one edge seen of each.
task automatic adc_edge_cycle(input longint unsigned count, output longint unsigned cycle);
  longint unsigned adc_count;
  longint unsigned adc_time;
  longint unsigned core_cycle;
  longint unsigned core_time;
  longint unsigned edge_time;

  @(negedge adc_clk);
  adc_count = u_monitor.count - 1;
  adc_time  = $time - ADC_HIGH_PS;
  @(negedge core_clk);
  core_cycle = u_watchdog.cycles;
  core_time  = $time - CORE_HIGH_PS;
  edge_time  = adc_time + (count - adc_count) * ADC_PERIOD_PS;
  cycle      = core_cycle + (edge_time - core_time + CORE_PERIOD_PS - 1) / CORE_PERIOD_PS;
endtask

// Returns just after core rising edge `cycle`, or at once if it has passed
task automatic wait_until_cycle(input longint unsigned cycle);
  @(negedge core_clk);
  if (u_watchdog.cycles < cycle) repeat (cycle - u_watchdog.cycles) @(posedge core_clk);
endtask

// ============================================================================
// Firmware
// ============================================================================

// One period of the sub-band's shortest primary code an epoch, at the
// largest code rate from chip 0 and fraction 0, so every epoch is 1,024
// samples. The pilot comes from the code memory.
function automatic void first_block_words(input int band, output channel_words_t words);
  random_channel_words(band, BAND_MIN_CHIPS[band], 1, BAND_MAX_CODE_RATE[band], CODE_WORDS_RANDOM,
                       words);
  words[CH_CTRL][3:2] = 2'b01;
  words[CH_START_CHIP][31:24] = 8'd0;
  words[CH_START_CHIP][13:0] = 14'd0;
  words[CH_START_FRACTION] = 32'h0;
endfunction

// START whose CMD_WORD3 write is issued just after core edge `push_cycle`.
// The ring service and the bus delays are held off around it, so the push
// lands at the same cycle in every trial.
task automatic first_block_push(input int band, inout first_block_trial_t trial,
                                input longint unsigned push_cycle, output bit on_time);
  int unsigned valid_delay = u_axil.valid_delay_max;
  int unsigned ready_delay = u_axil.ready_delay_max;
  int channel = trial.channel;
  channel_plan_t plan;

  plan.band = band;
  plan.start = trial.start;
  plan.first_epoch = trial.epoch;
  plan.min_chips = BAND_MIN_CHIPS[band];
  plan.max_rate = BAND_MAX_CODE_RATE[band];
  plan.longest_epoch_samples = FIRST_BLOCK_EPOCH_SAMPLES;
  plans[channel] = plan;
  dumps_received[channel] = 0;
  last_dump_epoch[channel] = -1;
  stop_reason[channel] = 0;
  status_of[channel].delete();
  received[channel].delete();

  wait_until_cycle(push_cycle - FIRST_BLOCK_QUIET_CYCLES);
  drain_paused = 1'b1;
  u_axil.valid_delay_max = 0;
  u_axil.ready_delay_max = 0;
  wait_core(FIRST_BLOCK_SETTLE_CYCLES);

  hold_matching[channel] = 1'b1;
  u_axil.write(REG_CMD_WORD0, {trial.tag, 9'd0, 7'(channel), 4'd0, OPCODE_START});
  u_axil.write(REG_CMD_WORD0 + 16'h4, trial.epoch);
  u_axil.write(REG_CMD_WORD0 + 16'h8, trial.start[31:0]);
  @(negedge core_clk);
  on_time = u_watchdog.cycles < push_cycle;
  wait_until_cycle(push_cycle);
  trial.newest_at_push = feed_newest[band];
  u_axil.check_bresp = 1'b0;
  u_axil.write(REG_CMD_WORD3, trial.start[63:32]);
  u_axil.check_bresp = 1'b1;

  if (u_axil.last_bresp == RESP_OKAY) begin
    pushes_accepted++;
    void'(kgm_chan_push(channel, int'(OPCODE_START), 0, int'(trial.tag), trial.epoch,
                        trial.start[31:0], trial.start[63:32]));
  end else begin
    pushes_refused++;
    fail($sformatf("channel %0d: START push refused with response %0d", channel,
                   u_axil.last_bresp));
  end
  hold_matching[channel] = 1'b0;

  u_axil.valid_delay_max = valid_delay;
  u_axil.ready_delay_max = ready_delay;
  drain_paused = 1'b0;
endtask

// Restart by ENABLE. A channel that never reached its STOP is stopped by
// the restart, and the models take the new timebase once its record is in.
task automatic first_block_restart(input int active[$], output bit ok);
  ok = 1'b1;
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  feed_running = 1'b0;
  fw_open_timebase(timebase_count, 1'b0);
  foreach (active[k]) begin
    bit stopped;

    wait_stop(active[k], FIRST_BLOCK_RESTART_STOP_CYCLES, stopped);
    if (!stopped) ok = 1'b0;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  kgm_chan_timebase();
  feed_from(timebase_count);
endtask

// ============================================================================
// Checks
// ============================================================================

// Dumps of e0 and e0 + 1, 1,024 samples each from n0, then the STOP's
// record at e0 + 2, and the channel idle with the reason COMMAND
task automatic check_first_block_channel(input int band, input first_block_trial_t trial,
                                         input string what);
  int channel = trial.channel;
  int dumps = 0;
  int stops = 0;
  logic [31:0] state;
  logic [31:0] epoch;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];
    longint unsigned last = trial.start + longint'((dumps + 1) * FIRST_BLOCK_EPOCH_SAMPLES) - 1;

    case (record_kind(r))
      KIND_DUMP: begin
        if (stops != 0 || record_epoch(r) != longint'(32'(trial.epoch + 32'(dumps))) ||
            dump_count(r) != FIRST_BLOCK_EPOCH_SAMPLES || dump_last_sample(r) != last) begin
          fail($sformatf("channel %0d, %s: %s, dump of epoch %0d to sample %0d expected", channel,
                         what, record_text(r), 32'(trial.epoch + 32'(dumps)), last));
        end
        dumps++;
      end
      KIND_STOP: begin
        if (record_code(r) != STOP_COMMAND ||
            record_epoch(r) != longint'(32'(trial.epoch + 32'(FIRST_BLOCK_DUMPS))) ||
            stop_next_sample(r) != trial.start + 2 * FIRST_BLOCK_EPOCH_SAMPLES) begin
          fail($sformatf("channel %0d, %s: %s, COMMAND stop at epoch %0d and sample %0d expected",
                         channel, what, record_text(r),
                         32'(trial.epoch + 32'(FIRST_BLOCK_DUMPS)),
                         trial.start + 2 * FIRST_BLOCK_EPOCH_SAMPLES));
        end
        stops++;
      end
      default: begin
        if (record_code(r) != STATUS_APPLIED) begin
          fail($sformatf("channel %0d, %s: %s", channel, what, record_text(r)));
        end
      end
    endcase
  end
  if (dumps != FIRST_BLOCK_DUMPS || stops != 1) begin
    fail($sformatf("channel %0d, %s: %0d dumps and %0d stop records, %0d and 1 expected", channel,
                   what, dumps, stops, FIRST_BLOCK_DUMPS));
  end
  check_dump_sequence(channel, 1'b1);

  fw_read_channel_word(channel, CH_STATE, state);
  fw_read_channel_word(channel, FIRST_BLOCK_CH_EPOCH, epoch);
  if (state[0] || state[3:1] != 3'(STOP_COMMAND)) begin
    fail($sformatf("channel %0d, %s: CH_STATE 0x%08h after the stop record", channel, what, state));
  end
  if (epoch != trial.epoch + 32'(FIRST_BLOCK_DUMPS - 1)) begin
    fail($sformatf("channel %0d, %s: CH_EPOCH %0d, %0d expected", channel, what, epoch,
                   trial.epoch + 32'(FIRST_BLOCK_DUMPS - 1)));
  end
endtask

// ============================================================================
// Test
// ============================================================================

// Each trial restarts the timebase and pushes one START per sub-band a
// swept number of core cycles before the ADC edge of the last sample of
// that sub-band's first complete block, with n0 in the next block, then a
// STOP for e0 + 2 once the START is applied. The delay steps one cycle per
// trial across the point where the START becomes active in the cycle the
// block completes.
task automatic test_start_first_block();
  int centre[BANDS] = FIRST_BLOCK_CENTRE;
  int span = FIRST_BLOCK_SPAN;
  int step = 1;
  int band_mask = 7;
  int bands[$];
  int channel_of[BANDS];
  int lost_delays[BANDS][$];
  int trials;
  int active[$];
  channel_words_t words;
  bit ok;

  void'($value$plusargs("delay_centre_l1=%d", centre[0]));
  void'($value$plusargs("delay_centre_g1=%d", centre[1]));
  void'($value$plusargs("delay_centre_l5=%d", centre[2]));
  void'($value$plusargs("delay_span=%d", span));
  void'($value$plusargs("delay_step=%d", step));
  void'($value$plusargs("bands=%d", band_mask));
  trials = 2 * span / step + 1;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // One channel per sub-band
  // ==========================================================================

  for (int band = 0; band < BANDS; band++) begin
    if (!band_mask[band]) continue;
    do begin
      channel_of[band] = $urandom_range(NUM_CHANNELS - 1);
    end while (bands.size() != 0 && (channel_of[band] == channel_of[bands[0]] ||
                                     channel_of[band] == channel_of[bands[$]]));
    bands.push_back(band);
    first_block_words(band, words);
    fw_configure(channel_of[band], words);
    $display("tb_top: %s on channel %0d, push delays %0d to %0d", BAND_NAME[band],
             channel_of[band], centre[band] - span, centre[band] - span + (trials - 1) * step);
  end

  // ==========================================================================
  // Trials
  // ==========================================================================

  for (int index = 0; index < trials; index++) begin
    first_block_trial_t trial[BANDS];
    int order[$];

    first_block_restart(active, ok);
    if (!ok) return;
    active.delete();

    // First complete block of each sub-band and the core edge of its end
    foreach (bands[k]) begin
      int band = bands[k];
      longint unsigned last_sample;

      trial[band].channel = channel_of[band];
      trial[band].delay = centre[band] - span + index * step;
      trial[band].block = first_complete_block(band, timebase_count);
      last_sample = trial[band].block * BLOCK_SAMPLES + BLOCK_SAMPLES - 1;
      adc_edge_cycle(last_sample * BAND_DECIMATION[band], trial[band].edge_cycle);
      trial[band].start = last_sample + 1 + $urandom_range(FIRST_BLOCK_LEAD_MAX);
      trial[band].epoch = $urandom;
      trial[band].tag = 8'(2 * (index % 128));
      trial[band].lost = 1'b0;
      order.push_back(band);
    end
    for (int i = 1; i < order.size(); i++) begin
      for (int j = i; j > 0 && trial[order[j]].edge_cycle < trial[order[j-1]].edge_cycle; j--) begin
        int swap = order[j];

        order[j]   = order[j-1];
        order[j-1] = swap;
      end
    end

    // START at its delay, then the STOP once the START is applied
    foreach (order[k]) begin
      int band = order[k];
      int channel = trial[band].channel;
      int status;
      bit on_time;

      first_block_push(band, trial[band], trial[band].edge_cycle - trial[band].delay, on_time);
      if (!on_time) begin
        fail($sformatf("trial %0d: %s START could not be pushed %0d cycles before the block end",
                       index, BAND_NAME[band], trial[band].delay));
      end
      wait_status(channel, trial[band].tag, FIRST_BLOCK_STATUS_CYCLES, status, ok);
      if (!ok) return;
      if (status != STATUS_APPLIED) begin
        fail($sformatf("channel %0d: START came back with status %0d", channel, status));
      end
      fw_push_okay(channel, OPCODE_STOP, trial[band].tag + 8'd1,
                   trial[band].epoch + 32'(FIRST_BLOCK_DUMPS), 64'd0);
    end

    // Dumps and stop record of each channel within the cycle bound
    foreach (order[k]) begin
      int band = order[k];
      int channel = trial[band].channel;
      longint unsigned due = trial[band].start + FIRST_BLOCK_DUMPS * FIRST_BLOCK_EPOCH_SAMPLES;
      longint unsigned newest = feed_newest[band];
      string what = $sformatf("trial %0d, %s START %0d cycles before the end of block %0d",
                              index, BAND_NAME[band], trial[band].delay, trial[band].block);
      bit stopped;

      wait_stop(channel, band_cycles(band, (due > newest) ? due - newest : 0), stopped);
      if (!stopped) begin
        logic [31:0] state;
        logic [31:0] epoch;

        trial[band].lost = 1'b1;
        lost_delays[band].push_back(trial[band].delay);
        active.push_back(channel);
        fw_read_channel_word(channel, CH_STATE, state);
        fw_read_channel_word(channel, FIRST_BLOCK_CH_EPOCH, epoch);
        fail($sformatf("channel %0d, %s: %0d dumps and no stop record, CH_STATE 0x%08h, CH_EPOCH 0x%08h, e0 0x%08h, n0 %0d, newest sample %0d",
                       channel, what, dumps_received[channel], state, epoch, trial[band].epoch,
                       trial[band].start, feed_newest[band]));
      end
    end
    wait_core(2 * DRAIN_INTERVAL_CYCLES);

    foreach (order[k]) begin
      int band = order[k];
      string what = $sformatf("trial %0d, %s START %0d cycles before the end of block %0d",
                              index, BAND_NAME[band], trial[band].delay, trial[band].block);

      match_channel(trial[band].channel);
      if (!trial[band].lost) check_first_block_channel(band, trial[band], what);
      $display("tb_top: %s, newest sample %0d at the push, n0 %0d: %s", what,
               trial[band].newest_at_push, trial[band].start,
               trial[band].lost ? "channel lost" : "dumps and stop record");
    end
  end

  // ==========================================================================
  // Summary
  // ==========================================================================

  first_block_restart(active, ok);
  if (!ok) return;
  foreach (bands[k]) begin
    int band = bands[k];
    string list = "";

    for (int j = 0; j < lost_delays[band].size(); j++) begin
      list = {list, $sformatf(" %0d", lost_delays[band][j])};
    end
    $display("tb_top: %s channel %0d lost in %0d of %0d trials, push delays:%s", BAND_NAME[band],
             channel_of[band], lost_delays[band].size(), trials,
             (list == "") ? " none" : list);
  end
  $display("tb_top: %0d trials in %0d core cycles", trials, u_watchdog.cycles);
  channel_test_end();
endtask
