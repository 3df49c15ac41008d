// ============================================================================
// top_channel_slew_wrap.svh : slews across primary and secondary wraps
// ============================================================================

localparam int SLEW_CHANNELS = 4;
localparam int SLEW_EPOCHS = 14;

typedef struct {
  int          band;
  int          length;
  int          periods;
  int          pilot_length;
  int          data_length;
  logic [31:0] rate;
  int          slew_epoch[$];
  int          slew[$];
} slew_plan_t;

function automatic longint floor_div64(input longint a, input longint b);
  longint q = a / b;

  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
endfunction

function automatic longint floor_mod64(input longint a, input longint b);
  return a - b * floor_div64(a, b);
endfunction

// First sample of each epoch after the start epoch, from the slew rules
// applied to a plain code position. A slew resets the position within the
// epoch to (s mod M L) chips plus the sub-chip part and lengthens the epoch
// when fewer than the minimum chips remain.
function automatic void predict_boundaries(input slew_plan_t plan, input channel_words_t words,
                                           input longint unsigned start, input int epochs,
                                           output longint unsigned first_sample[$]);
  longint epoch_chips = longint'(plan.length * plan.periods);
  longint minimum = BAND_MIN_CHIPS[plan.band];
  longint unsigned position = start_position(words);
  longint unsigned end_chips;
  longint unsigned n = start;
  longint unsigned next;

  first_sample.delete();
  end_chips = (epoch_chips - longint'(position >> 32) < minimum) ? 2 * epoch_chips : epoch_chips;
  for (int epoch = 0; epoch <= epochs; epoch++) begin
    int which = -1;

    for (int k = 0; k < plan.slew_epoch.size(); k++) if (plan.slew_epoch[k] == epoch) which = k;
    if (which >= 0) begin
      longint slew = plan.slew[which];
      longint whole = floor_div64(slew, 256);
      longint part = slew - 256 * whole;
      longint grid = floor_mod64(longint'(position >> 32) + whole, epoch_chips);

      position  = (longint'(grid) << 32) + longint'(position[31:0]) + (part << 24);
      end_chips = (epoch_chips - grid < minimum) ? 2 * epoch_chips : epoch_chips;
    end
    if (epoch == epochs) break;

    next = crossing(n, position, end_chips << 32, plan.rate);
    position = position + (next - n) * longint'(plan.rate) - (end_chips << 32);
    n = next;
    first_sample.push_back(n);
    end_chips = epoch_chips;
  end
endfunction

task automatic test_channel_slew_wrap();
  slew_plan_t plan[SLEW_CHANNELS];
  longint unsigned boundary[SLEW_CHANNELS][$];
  channel_words_t words[SLEW_CHANNELS];
  int channel_list[$];
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Plans
  // ==========================================================================

  // L1/E1, secondary codes of 25 and 5: forward and backward past both wraps
  plan[0].band = 0;
  plan[0].length = 1023;
  plan[0].periods = 1;
  plan[0].pilot_length = 25;
  plan[0].data_length = 5;
  plan[0].rate = fast_code_rate(0);
  plan[0].slew_epoch = '{3, 6};
  plan[0].slew = '{(28 * 1023 + 100) * 256 + 37, -((27 * 1023 + 500) * 256) - 11};

  // L5/E5a, M = 20: one chip back keeps the grid, then forward slews that
  // shorten the epoch or lengthen it, then a long slew back
  plan[1].band = 2;
  plan[1].length = 26;
  plan[1].periods = 20;
  plan[1].pilot_length = 20;
  plan[1].data_length = 10;
  plan[1].rate = 32'h8000_0000;
  plan[1].slew_epoch = '{3, 6, 8, 10};
  plan[1].slew = '{-256, 5 * 256, 10 * 256, -(1567 * 256)};

  // L5/E5a, secondary codes of 128 and 64, slews of more than 128 periods
  plan[2].band = 2;
  plan[2].length = 600;
  plan[2].periods = 1;
  plan[2].pilot_length = 128;
  plan[2].data_length = 64;
  plan[2].rate = fast_code_rate(2);
  plan[2].slew_epoch = '{3, 6};
  plan[2].slew = '{(130 * 600 + 7) * 256, -((129 * 600 + 1) * 256)};

  // G1, with a slew that names the start epoch
  plan[3].band = 1;
  plan[3].length = 300;
  plan[3].periods = 1;
  plan[3].pilot_length = 7;
  plan[3].data_length = 7;
  plan[3].rate = fast_code_rate(1);
  plan[3].slew_epoch = '{0, 4};
  plan[3].slew = '{(350 * 256) + 100, -((899 * 256))};

  // ==========================================================================
  // Channels
  // ==========================================================================

  for (int channel = 0; channel < SLEW_CHANNELS; channel++) begin
    longint unsigned start = future_start(plan[channel].band, 3, $urandom_range(7));

    random_channel_words(plan[channel].band, plan[channel].length, plan[channel].periods,
                         plan[channel].rate, CODE_WORDS_RANDOM, words[channel]);
    words[channel][CH_SECONDARY][7:0] = 8'(plan[channel].pilot_length);
    words[channel][CH_SECONDARY][15:8] = 8'(plan[channel].data_length);
    words[channel][CH_START_CHIP][22:16] = 7'($urandom_range(plan[channel].pilot_length - 1));
    predict_boundaries(plan[channel], words[channel], start, SLEW_EPOCHS, boundary[channel]);

    fw_configure(channel, words[channel]);
    fw_start(channel, plan[channel].band, start, 0, 8'd1, BAND_MIN_CHIPS[plan[channel].band],
             plan[channel].rate);
    for (int k = 0; k < plan[channel].slew.size(); k++) begin
      fw_push_okay(channel, OPCODE_SLEW, 8'(2 + k), plan[channel].slew_epoch[k], {
                   32'd0, 32'(plan[channel].slew[k])});
    end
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
    wait_dumps(k, SLEW_EPOCHS, band_cycles(
               plan[k].band, boundary[k][SLEW_EPOCHS-1] - plans[k].start + 4 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  stop_channels(channel_list, 8'd10, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Checks
  // ==========================================================================

  foreach (channel_list[k]) begin
    check_dump_sequence(k, 1'b1);
    for (int s = 0; s < plan[k].slew.size(); s++) begin
      if (!status_of[k].exists(2 + s) || status_of[k][2+s] != STATUS_APPLIED) begin
        fail($sformatf("channel %0d: slew for epoch %0d not APPLIED", k, plan[k].slew_epoch[s]));
      end
    end
    for (int epoch = 0; epoch < SLEW_EPOCHS; epoch++) begin
      record_t r = dump_of(k, epoch);
      longint unsigned last = dump_last_sample(r);
      bit slewed = 1'b0;

      for (int s = 0; s < plan[k].slew_epoch.size(); s++) begin
        if (plan[k].slew_epoch[s] == epoch) slewed = 1'b1;
      end
      if (record_kind(r) != KIND_DUMP) begin
        fail($sformatf("channel %0d: no dump of epoch %0d", k, epoch));
        continue;
      end
      if (last + 1 != boundary[k][epoch]) begin
        fail($sformatf(
             "channel %0d: epoch %0d ended at sample %0d, expected %0d",
             k,
             epoch,
             last,
             boundary[k][epoch] - 1
             ));
      end
      if (dump_flags(r).slew != slewed) begin
        fail($sformatf("channel %0d: SLEW flag %0b on epoch %0d", k, dump_flags(r).slew, epoch));
      end
    end
  end

  // The slew of one chip back with M = 20 gives an epoch of 20 L + 1 chips,
  // and the next epoch has 20 L chips again.
  $display("tb_top: M = 20 channel: epochs 3 and 4 span %0d and %0d samples at 0.5 chip a sample",
           boundary[1][3] - boundary[1][2], boundary[1][4] - boundary[1][3]);
  if (boundary[1][3] - boundary[1][2] != 2 * (20 * 26 + 1) ||
      boundary[1][4] - boundary[1][3] != 2 * 20 * 26) begin
    fail("the predicted epochs around the one-chip slew are off the grid");
  end
  channel_test_end();
endtask
