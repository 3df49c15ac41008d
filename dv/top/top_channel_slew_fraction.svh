// ============================================================================
// top_channel_slew_fraction.svh : epochs left at the minimum with a fraction
// ============================================================================

localparam int FRACTION_CHANNELS = 6;
localparam int FRACTION_EPOCHS = 11;

typedef struct {
  int          band;
  int          length;
  int          periods;
  logic [31:0] rate;
  logic [31:0] start_fraction;
  int          slew_epoch[$];
  int          slew[$];
  int          lengthened[$];
} fraction_plan_t;

// First sample of each epoch after the start epoch. An epoch is lengthened
// when fewer than the minimum chips remain after its start or slew, or
// exactly the minimum with a nonzero sub-chip part (the slew's, or at the
// start the start fraction). Epochs found lengthened are listed.
function automatic void predict_fraction_boundaries(
    input fraction_plan_t plan, input channel_words_t words, input longint unsigned start,
    output longint unsigned first_sample[$], output int lengthened[$]);
  longint epoch_chips = longint'(plan.length * plan.periods);
  longint minimum = BAND_MIN_CHIPS[plan.band];
  longint unsigned position = start_position(words);
  longint remaining = epoch_chips - longint'(position >> 32);
  longint unsigned end_chips;
  longint unsigned n = start;
  longint unsigned next;

  first_sample.delete();
  lengthened.delete();
  end_chips = (remaining < minimum || (remaining == minimum && position[31:0] != 0)) ?
      2 * epoch_chips : epoch_chips;
  for (int epoch = 0; epoch < FRACTION_EPOCHS; epoch++) begin
    for (int k = 0; k < plan.slew_epoch.size(); k++) begin
      if (plan.slew_epoch[k] == epoch) begin
        longint slew = plan.slew[k];
        longint whole = floor_div64(slew, 256);
        longint part = slew - 256 * whole;
        longint grid = floor_mod64(longint'(position >> 32) + whole, epoch_chips);
        bit fractional = part != 0 || (epoch == 0 && position[31:0] != 0);

        position = (longint'(grid) << 32) + longint'(position[31:0]) + (part << 24);
        remaining = epoch_chips - grid;
        end_chips = (remaining < minimum || (remaining == minimum && fractional)) ?
            2 * epoch_chips : epoch_chips;
      end
    end
    if (end_chips != epoch_chips) lengthened.push_back(epoch);

    next = crossing(n, position, end_chips << 32, plan.rate);
    position = position + (next - n) * longint'(plan.rate) - (end_chips << 32);
    n = next;
    first_sample.push_back(n);
    end_chips = epoch_chips;
  end
endfunction

function automatic bit same_epochs(input int a[$], input int b[$]);
  if (a.size() != b.size()) return 1'b0;
  foreach (a[k]) if (a[k] != b[k]) return 1'b0;
  return 1'b1;
endfunction

task automatic test_channel_slew_fraction();
  fraction_plan_t plan[FRACTION_CHANNELS];
  longint unsigned boundary[FRACTION_CHANNELS][$];
  int lengthened[FRACTION_CHANNELS][$];
  longint unsigned start[FRACTION_CHANNELS];
  channel_words_t words[FRACTION_CHANNELS];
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

  // L5/E5a, M L = 512 at 0.5 chip a sample, epochs at block offset 1 with
  // fraction 1/4. Both slews leave R = 512 with s_f = 224, and the second
  // carries the fraction to exactly one chip.
  plan[0].band = 2;
  plan[0].length = 512;
  plan[0].periods = 1;
  plan[0].rate = 32'h8000_0000;
  plan[0].start_fraction = 32'h4000_0000;
  plan[0].slew_epoch = '{3, 6};
  plan[0].slew = '{224, 224};
  plan[0].lengthened = '{0, 3, 6};

  // L5/E5a, L = 256 and M = 2, start at the minimum with no fraction. Then
  // a fractional slew, a whole epoch forward, and a fractional slew back by
  // one epoch.
  plan[1].band = 2;
  plan[1].length = 256;
  plan[1].periods = 2;
  plan[1].rate = 32'h8000_0000;
  plan[1].start_fraction = 32'h0;
  plan[1].slew_epoch = '{2, 5, 8};
  plan[1].slew = '{224, 512 * 256, -(512 * 256) + 100};
  plan[1].lengthened = '{2, 8};

  // L1/E1, M L = 1,024: half an epoch forward with the smallest fraction,
  // half an epoch forward whole, and back to the same grid point with a
  // fraction
  plan[2].band = 0;
  plan[2].length = 1024;
  plan[2].periods = 1;
  plan[2].rate = 32'h8000_0000;
  plan[2].start_fraction = 32'h4000_0000;
  plan[2].slew_epoch = '{2, 5, 8};
  plan[2].slew = '{512 * 256 + 1, 512 * 256, -(511 * 256) - 10};
  plan[2].lengthened = '{2, 8};

  // G1, M L = 256 at 0.25 chip a sample, epochs at block offset 1
  plan[3].band = 1;
  plan[3].length = 256;
  plan[3].periods = 1;
  plan[3].rate = 32'h4000_0000;
  plan[3].start_fraction = 32'h4000_0000;
  plan[3].slew_epoch = '{3, 6};
  plan[3].slew = '{224, 255};
  plan[3].lengthened = '{0, 3, 6};

  // L5/E5a, a whole slew on the start epoch that leaves the minimum. The
  // start fraction counts as a fraction of the slew.
  plan[4].band = 2;
  plan[4].length = 1024;
  plan[4].periods = 1;
  plan[4].rate = 32'h8000_0000;
  plan[4].start_fraction = 32'h0000_0100;
  plan[4].slew_epoch = '{0, 4};
  plan[4].slew = '{512 * 256, 512 * 256};
  plan[4].lengthened = '{0};

  // The same without a start fraction, so no epoch is lengthened
  plan[5] = plan[4];
  plan[5].start_fraction = 32'h0;
  plan[5].lengthened.delete();

  // ==========================================================================
  // Channels
  // ==========================================================================

  for (int channel = 0; channel < FRACTION_CHANNELS; channel++) begin
    int band = plan[channel].band;
    int pilot_length;

    start[channel] = (((feed_newest[band] >> 10) + 3) << 10) + 1;
    random_channel_words(band, plan[channel].length, plan[channel].periods, plan[channel].rate,
                         CODE_WORDS_RANDOM, words[channel]);
    pilot_length = int'(words[channel][CH_SECONDARY][7:0]);
    words[channel][CH_START_FRACTION] = plan[channel].start_fraction;
    words[channel][CH_START_CHIP] = {8'd0, 1'b0, 7'($urandom_range(pilot_length - 1)), 16'd0};
    predict_fraction_boundaries(plan[channel], words[channel], start[channel], boundary[channel],
                                lengthened[channel]);
    if (!same_epochs(lengthened[channel], plan[channel].lengthened)) begin
      fail($sformatf(
           "channel %0d: the slews lengthen epochs %p, the plan says %p",
           channel,
           lengthened[channel],
           plan[channel].lengthened
           ));
    end

    fw_configure(channel, words[channel]);
    fw_start(channel, band, start[channel], 0, 8'd1, BAND_MIN_CHIPS[band], plan[channel].rate);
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
    wait_dumps(k, FRACTION_EPOCHS, band_cycles(
               plan[k].band, boundary[k][FRACTION_EPOCHS-1] - start[k] + 4 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  stop_channels(channel_list, 8'd10, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  // ==========================================================================
  // Checks
  // ==========================================================================

  foreach (channel_list[k]) begin
    longint unsigned began = start[k];

    check_dump_sequence(k, 1'b1);
    for (int s = 0; s < plan[k].slew.size(); s++) begin
      if (!status_of[k].exists(2 + s) || status_of[k][2+s] != STATUS_APPLIED) begin
        fail($sformatf("channel %0d: slew for epoch %0d not APPLIED", k, plan[k].slew_epoch[s]));
      end
    end
    for (int epoch = 0; epoch < FRACTION_EPOCHS; epoch++) begin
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
      if (dump_count(r) < BLOCK_SAMPLES) begin
        fail($sformatf(
             "channel %0d: epoch %0d holds %0d samples, fewer than %0d",
             k,
             epoch,
             dump_count(
                 r
             ),
             BLOCK_SAMPLES
             ));
      end
      if (dump_flags(r).slew != slewed) begin
        fail($sformatf("channel %0d: SLEW flag %0b on epoch %0d", k, dump_flags(r).slew, epoch));
      end
      if (slewed || epoch == 0) begin
        $display("tb_top: channel %0d: epoch %0d from sample %0d (block offset %0d), %0d samples",
                 k, epoch, began, began % BLOCK_SAMPLES, last + 1 - began);
      end
      began = last + 1;
    end
  end
  channel_test_end();
endtask
