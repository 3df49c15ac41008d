// ============================================================================
// top_time_tic_refused_start.svh : refused STARTs on a new band at a TIC
// ============================================================================

localparam int REFUSED_VICTIMS = 5;
localparam int REFUSED_FIRST_VICTIM = 8;
localparam int REFUSED_OTHER_CHANNEL = 40;
localparam int REFUSED_OTHER_COMMANDS = 8;
localparam logic [3:0] REFUSED_UNKNOWN_OPCODE = 4'd12;
localparam longint unsigned REFUSED_TIC_LEAD = 6000;
localparam int REFUSED_ARM_LEAD = 64;
localparam int REFUSED_ROUNDS = 8;
localparam int REFUSED_LEADS[REFUSED_ROUNDS] = '{120, 300, 0, 0, 0, 0, 0, 0};
localparam int REFUSED_QUICK_LEADS[REFUSED_ROUNDS] = '{0, 0, 100, 130, 170, 210, 250, 290};
localparam int REFUSED_ROUND_BLOCKERS[REFUSED_ROUNDS] = '{4, 0, 8, 8, 8, 8, 8, 8};
localparam int REFUSED_BLOCKERS = 8;
localparam int REFUSED_BLOCKER_AGE = 12;
localparam int REFUSED_LENGTH = 16383;
localparam int REFUSED_PROBE_WORD = 25;
localparam int REFUSED_MARGIN = 64 + 16;
localparam longint unsigned REFUSED_WAIT_CYCLES = 40000;
localparam longint unsigned REFUSED_SPACING = 8192;

typedef enum int {
  REFUSE_LENGTH,
  REFUSE_MODULATION,
  REFUSE_RATE,
  REFUSE_SHORT_EPOCH,
  REFUSE_CHIP
} refusal_e;

typedef struct {
  int       previous_band;
  int       band;
  longint   offset;
  refusal_e refusal;
  bit       pending;
  string    what;
} refused_case_t;

// Start sample offsets are from the TIC sample of the START's own band. A
// channel is pending when its START is active at the TIC and its start
// sample is at or before that TIC sample.
function automatic void refused_cases(output refused_case_t cases[REFUSED_VICTIMS]);
  cases[0] = '{2, 1, 50, REFUSE_LENGTH, 1'b0, "L5/E5a then G1, after its G1 TIC sample"};
  cases[1] = '{1, 2, -50, REFUSE_MODULATION, 1'b1, "G1 then L5/E5a, before its L5/E5a TIC sample"};
  cases[2] = '{0, 2, -3000, REFUSE_RATE, 1'b1, "L1/E1 then L5/E5a, well before its TIC sample"};
  cases[3] = '{1, 0, -8, REFUSE_CHIP, 1'b1, "G1 then L1/E1, 8 samples before its TIC sample"};
  cases[4] = '{
      2,
      0,
      40,
      REFUSE_SHORT_EPOCH,
      1'b0,
      "L5/E5a then L1/E1, 40 samples after its TIC sample"
  };
endfunction

// Valid words of `band`, then the field that the START's checks refuse
function automatic channel_words_t refused_words(input int band, input refusal_e refusal);
  channel_words_t words;
  int length = BAND_MIN_CHIPS[band] + $urandom_range(100);

  random_channel_words(band, length, 1, BAND_MAX_CODE_RATE[band] - 32'($urandom_range(1 << 20)),
                       TIME_CODE_WORDS, words);
  case (refusal)
    REFUSE_LENGTH: words[CH_CODE][13:0] = 14'd0;
    REFUSE_MODULATION: words[CH_CTRL][6:5] = 2'd3;
    REFUSE_RATE: words[CH_START_CODE_RATE] = BAND_MAX_CODE_RATE[band] + 32'd1;
    REFUSE_SHORT_EPOCH: words[CH_CODE][13:0] = 14'(BAND_MIN_CHIPS[band] - 1);
    default: words[CH_START_CHIP][13:0] = 14'(length);
  endcase
  return words;
endfunction

// First cycle at which the receiver count reached each count of the round
longint unsigned refused_reach[longint unsigned];
bit refused_logging = 1'b0;

task automatic refused_log_counts();
  longint unsigned next = u_monitor.count + 1;

  refused_reach.delete();
  refused_logging = 1'b1;
  while (refused_logging) begin
    @(posedge core_clk);
    while (next <= u_monitor.count) begin
      refused_reach[next] = u_watchdog.cycles;
      next++;
    end
  end
endtask

typedef struct {
  longint unsigned pushed;
  longint unsigned set_low;
  longint unsigned set_high;
  longint unsigned all_active;
  longint unsigned all_idle;
} refused_times_t;

// A window write of the channel's own value to a word it does not use
// returns SLVERR while the channel is active and changes nothing.
task automatic refused_probe(input int channel, output bit active);
  u_axil.write(REG_CH_SELECT, 32'(channel));
  u_axil.write(REG_CH_WORD, 32'(REFUSED_PROBE_WORD));
  u_axil.check_bresp = 1'b0;
  u_axil.write(REG_CH_DATA, 32'h0);
  u_axil.check_bresp = 1'b1;
  active = u_axil.last_bresp == RESP_SLVERR;
endtask

// Pushes `unknown` commands that fail their entry checks, the blockers and
// the refused STARTs, from `lead` counts before the armed TIC is set. With
// `lead` at 0 the TIC is armed just after the pushes instead, at a count
// `quick_lead` ahead of the newest before them, and the pushes wait until
// that count keeps the spacing from the previous TIC `previous`. The STARTs
// are then probed through the channel window until they have left and
// TIC_STATUS shows TIC `number` set.
task automatic refused_round(input refused_case_t cases[REFUSED_VICTIMS], input int number,
                             inout longint unsigned tic_count, input longint unsigned previous,
                             input int lead, input int quick_lead, input int blockers,
                             input int unknown, output refused_times_t times);
  logic [31:0] active;
  logic [31:0] status;
  int unsigned probed = 0;
  bit seen = 1'b0;
  longint unsigned seen_count = 0;
  longint unsigned settled = 0;

  times = '{default: 0};
  fork
    refused_log_counts();
  join_none
  if (lead != 0) time_wait_count(tic_count - REFUSED_ARM_LEAD - lead);
  else if (previous != 0) time_wait_count(previous + REFUSED_SPACING - quick_lead);
  for (int k = 0; k < unknown; k++) begin
    fw_push_okay(REFUSED_OTHER_CHANNEL, REFUSED_UNKNOWN_OPCODE, 8'(100 + k), 0, 64'd0);
  end
  for (int k = 0; k < blockers; k++) begin
    time_start(k, 2, (feed_newest[2] & ~longint'(7)) - REFUSED_BLOCKER_AGE * BLOCK_SAMPLES + k, 0,
               8'd1, BAND_MIN_CHIPS[2], BAND_MAX_CODE_RATE[2]);
  end
  if (lead == 0) tic_count = (latest_high() + quick_lead + 7) & ~longint'(7);
  foreach (cases[k]) begin
    int channel = REFUSED_FIRST_VICTIM + k;
    int band = cases[k].band;
    longint unsigned start;

    start = longint'(tic_count / BAND_DECIMATION[band]) + cases[k].offset;
    time_start(channel, band, start, 20, 8'd3, BAND_MIN_CHIPS[band], BAND_MAX_CODE_RATE[band]);
  end
  times.pushed = u_watchdog.cycles;
  if (lead == 0) time_tic_arm(tic_count);

  // Channels whose START was accepted and that a later probe finds active
  // were active at the read of ACTIVE_CHANNELS as well.
  u_axil.read(REG_ACTIVE_CHANNELS, active);
  foreach (cases[k]) begin
    bit probe;

    refused_probe(REFUSED_FIRST_VICTIM + k, probe);
    probed += probe;
  end
  $display("tb_top: ACTIVE_CHANNELS %0d after the pushes, then %0d refused STARTs still active",
           active[7:0], probed);
  if (active[7:0] < 8'(probed)) begin
    fail($sformatf(
         "ACTIVE_CHANNELS read %0d with %0d refused STARTs accepted and active", active[7:0], probed
         ));
  end

  // Once NUMBER shows the TIC, T - 64 lies at most 7 counts above the
  // receiver count read then. The sweeps run on until the margin around
  // the latest moment that allows for the TIC's setting has passed.
  do begin
    longint unsigned sweep = u_watchdog.cycles;
    int unsigned count = 0;

    foreach (cases[k]) begin
      bit probe;

      refused_probe(REFUSED_FIRST_VICTIM + k, probe);
      count += probe;
    end
    if (count == REFUSED_VICTIMS) times.all_active = sweep;
    if (count == 0 && times.all_idle == 0) times.all_idle = u_watchdog.cycles;
    if (!seen) begin
      u_axil.read(REG_TIC_STATUS, status);
      seen = int'(status[15:8]) == number;
      seen_count = u_monitor.count + 7 + LATEST_TRAIL;
    end
    if (seen && settled == 0 && refused_reach.exists(seen_count)) begin
      settled = refused_reach[seen_count] + TIC_NOW_CYCLES + REFUSED_MARGIN;
    end
  end while ((times.all_idle == 0 || settled == 0 || u_watchdog.cycles < settled) &&
             u_watchdog.cycles < times.pushed + REFUSED_WAIT_CYCLES);
  $display("tb_top: refused STARTs pushed by cycle %0d, every one active at cycle %0d, none by %0d",
           times.pushed, times.all_active, times.all_idle);
  if (!seen) fail($sformatf("TIC_STATUS never showed TIC %0d set", number));
endtask

// Count T of the completion of TIC `number`, from the records already
// taken from the measurement ring
task automatic refused_tic_count(input int number, output longint unsigned tic, output bit found);
  int unsigned size = 1 << MEASURE_RING_LOG2;
  int unsigned offset = time_ring_read_pointer;
  int unsigned words[16];

  found = 1'b0;
  tic   = 0;
  for (int k = 0; k < size / RECORD_BYTES && !found; k++) begin
    offset = (offset + size - RECORD_BYTES) % size;
    time_read_record(offset, words);
    if (words[0][3:0] == KIND_TIC_DONE && int'(words[0][23:16]) == number) begin
      tic   = {32'(words[2]), 32'(words[1])};
      found = 1'b1;
    end
  end
endtask

// Cycles between which TIC `number` was set, from its count T. The TIC
// sits at the later of its armed count and the spacing after `previous`
// unless L had already passed 64 counts before that, in which case T is
// ceil8(L + 64) and L lay up to 7 counts below T - 64.
task automatic refused_set_window(input int number, input longint unsigned tic_count,
                                  input longint unsigned previous, inout refused_times_t times,
                                  output longint unsigned tic, output bit ok);
  longint unsigned due = tic_count;
  longint unsigned low;
  longint unsigned high;

  refused_tic_count(number, tic, ok);
  if (!ok) begin
    fail($sformatf("TIC %0d: no completion record in the measurement ring", number));
    return;
  end
  if (previous != 0 && previous + REFUSED_SPACING > due) due = previous + REFUSED_SPACING;
  $display("tb_top: TIC %0d armed at count %0d, due at %0d, set at %0d", number, tic_count, due,
           tic);
  if (tic < due || tic % 8 != 0) begin
    fail($sformatf(
         "TIC %0d set at count %0d, armed at %0d with the previous at %0d",
         number,
         tic,
         tic_count,
         previous
         ));
    ok = 1'b0;
    return;
  end

  low  = (tic == due) ? tic - REFUSED_ARM_LEAD : tic - REFUSED_ARM_LEAD - 7;
  high = tic - REFUSED_ARM_LEAD + LATEST_TRAIL;
  if (!refused_reach.exists(low) || !refused_reach.exists(high)) begin
    fail($sformatf("TIC %0d: counts %0d to %0d not logged in the round", number, low, high));
    ok = 1'b0;
    return;
  end
  times.set_low  = refused_reach[low];
  times.set_high = refused_reach[high] + TIC_NOW_CYCLES;
  $display("tb_top: TIC %0d set between cycles %0d and %0d", number, times.set_low, times.set_high);
endtask

// Status and stop records of the refused STARTs, then what each wrote for
// TIC `number`. A START that left 64 cycles before the TIC was set writes
// nothing. One that was active from 64 cycles before to 64 after is pending
// when its start sample is at or before the TIC sample of its own band, and
// writes a 'not latched' record. Between the two it may write one, but only
// with its start sample at or before that TIC sample.
typedef enum int {
  REFUSED_IDLE,
  REFUSED_FREE,
  REFUSED_ACTIVE
} refused_regime_e;

function automatic refused_regime_e refused_regime(input refused_times_t times);
  if (times.all_idle != 0 && times.all_idle + REFUSED_MARGIN <= times.set_low) return REFUSED_IDLE;
  if (times.pushed + REFUSED_MARGIN <= times.set_low &&
      times.all_active >= times.set_high + REFUSED_MARGIN) begin
    return REFUSED_ACTIVE;
  end
  return REFUSED_FREE;
endfunction

task automatic refused_check(input refused_case_t cases[REFUSED_VICTIMS], input int number,
                             input longint unsigned tic_count, input longint unsigned previous,
                             inout refused_times_t times, output refused_regime_e regime,
                             output longint unsigned tic, output bit ok);
  int status;

  regime = REFUSED_FREE;
  tic = 0;

  for (int k = 0; k < REFUSED_VICTIMS; k++) begin
    int channel = REFUSED_FIRST_VICTIM + k;

    wait_status(channel, 3, 40000, status, ok);
    if (!ok) return;
    wait_stop(channel, 20000, ok);
    if (!ok) return;
    if (status != STATUS_BAD_FIELD || stop_reason[channel] != STOP_CONFIG) begin
      fail($sformatf(
           "channel %0d: START status %0d, stop reason %0d, BAD_FIELD and CONFIG expected",
           channel,
           status,
           stop_reason[channel]
           ));
    end
  end
  time_wait_done(number, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  wait_core(2 * TIME_DRAIN_CYCLES);
  time_drain_once();

  refused_set_window(number, tic_count, previous, times, tic, ok);
  refused_logging = 1'b0;
  if (!ok) return;
  regime = refused_regime(times);
  $display("tb_top: TIC %0d: refused STARTs %s at the TIC", number, regime.name());

  foreach (cases[k]) begin
    int channel = REFUSED_FIRST_VICTIM + k;
    int state = kgt_tic_channel(number, channel);
    bit written = state[2];
    bit unlatched = state[3];

    $display("tb_top: TIC %0d, channel %0d (%s): record %0b, not latched %0b, %s", number, channel,
             cases[k].what, written, unlatched, regime.name());
    if (regime == REFUSED_ACTIVE && cases[k].pending && !(written && unlatched)) begin
      fail($sformatf(
           "TIC %0d: channel %0d (%s) wrote no 'not latched' record", number, channel, cases[k].what
           ));
    end
    if ((regime == REFUSED_IDLE || !cases[k].pending) && written) begin
      fail($sformatf(
           "TIC %0d: channel %0d (%s) wrote a latch record, not being pending",
           number,
           channel,
           cases[k].what
           ));
    end
    if (written && !unlatched) begin
      fail($sformatf("TIC %0d: channel %0d latched, although refused", number, channel));
    end
  end
endtask

task automatic test_time_tic_refused_start();
  refused_case_t cases[REFUSED_VICTIMS];
  refused_times_t times;
  channel_words_t words;
  longint unsigned tic_count;
  longint unsigned tic = 0;
  int previous[$];
  int pending_rounds = 0;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);
  refused_cases(cases);

  // ==========================================================================
  // Previous runs, each on another band than the refused START
  // ==========================================================================

  foreach (cases[k]) begin
    int channel = REFUSED_FIRST_VICTIM + k;
    int band = cases[k].previous_band;
    logic [31:0] rate = fast_code_rate(band);

    random_channel_words(band, BAND_MIN_CHIPS[band] + $urandom_range(100), 1, rate, TIME_CODE_WORDS,
                         words);
    fw_configure(channel, words);
    time_start(channel, band, future_start(band, 2, $urandom_range(7)), 7, 8'd1,
               BAND_MIN_CHIPS[band], rate);
    previous.push_back(channel);
  end
  time_wait_started(previous, ok);
  if (!ok) return;
  stop_channels(previous, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (previous[k]) check_dump_sequence(previous[k], 1'b1);
  foreach (cases[k]) begin
    fw_configure(REFUSED_FIRST_VICTIM + k, refused_words(cases[k].band, cases[k].refusal));
  end

  // Blockers start far into long LFSR codes, at a sample older than the
  // ring's intact window, so each stops with OVERRUN once dispatched.
  for (int k = 0; k < REFUSED_BLOCKERS; k++) begin
    random_channel_words(2, REFUSED_LENGTH, 1, BAND_MAX_CODE_RATE[2] - 32'($urandom_range(1 << 20)),
                         TIME_CODE_WORDS, words);
    words[CH_CTRL][3:2]  = 2'b00;
    words[CH_START_CHIP] = {8'd0, 1'b0, 7'd0, 2'd0, 14'(REFUSED_LENGTH - 1 - $urandom_range(200))};
    words[CH_SECONDARY]  = {4'd0, 12'd0, 8'd1, 8'd1};
    fw_configure(k, words);
  end

  // ==========================================================================
  // TICs set long after the refusals, soon after them, and with them
  // ==========================================================================

  // The first round is the first refusal of each channel since its run on
  // another band, with the STARTs pushed behind four blockers shortly
  // before the armed TIC is set. The second refuses them long before its
  // TIC. From the third on, the STARTs wait behind eight blockers, whose
  // starts far into long codes take the sequencer a while, and the TIC is
  // armed after the pushes to be set at a later moment in each round. Each
  // TIC is armed no closer than the spacing after the previous one, so it
  // is set at its armed count. What each round expects follows from the
  // probed activity of the STARTs around the moment that its count T, read
  // back from its completion, says it was set.
  for (int round = 0; round < REFUSED_ROUNDS; round++) begin
    refused_regime_e regime;
    int blockers = REFUSED_ROUND_BLOCKERS[round];
    longint unsigned previous_tic = tic;

    if (REFUSED_LEADS[round] != 0) begin
      tic_count = (latest_high() + REFUSED_TIC_LEAD) & ~longint'(7);
      if (previous_tic != 0 && tic_count < previous_tic + REFUSED_SPACING)
        tic_count = previous_tic + REFUSED_SPACING;
      time_tic_arm(tic_count);
    end
    refused_round(cases, round + 1, tic_count, previous_tic, REFUSED_LEADS[round],
                  REFUSED_QUICK_LEADS[round], blockers, (round == 2) ? REFUSED_OTHER_COMMANDS : 0,
                  times);
    refused_check(cases, round + 1, tic_count, previous_tic, times, regime, tic, ok);
    if (!ok) return;
    if (regime == REFUSED_ACTIVE) pending_rounds++;
    for (int k = 0; k < blockers; k++) begin
      wait_stop(k, 40000, ok);
      if (!ok) return;
      if (stop_reason[k] != STOP_OVERRUN)
        fail($sformatf("blocker %0d: stop reason %0d, OVERRUN expected", k, stop_reason[k]));
    end
  end

  // The pending case needs a START that waits, which the specification
  // does not ask for, so it is reported when no round reached it.
  if (pending_rounds == 0) $display("tb_top: no refused START was active across its TIC");
  channel_test_end();
  time_test_end("top_time_tic_refused_start");
endtask
