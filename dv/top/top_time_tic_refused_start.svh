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

// Cycles at which the receiver count reaches `count`, and `count` plus the
// trail of the latest count, between which an armed TIC due there is set
longint unsigned refused_reach_low = 0;
longint unsigned refused_reach_high = 0;

task automatic refused_watch_count(input longint unsigned count);
  while (u_monitor.count < count) @(posedge core_clk);
  refused_reach_low = u_watchdog.cycles;
  while (u_monitor.count < count + LATEST_TRAIL) @(posedge core_clk);
  refused_reach_high = u_watchdog.cycles + TIC_NOW_CYCLES;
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
// `quick_lead` ahead of the newest before them. The STARTs are then probed
// through the channel window until they have left and the TIC has been set.
task automatic refused_round(input refused_case_t cases[REFUSED_VICTIMS],
                             inout longint unsigned tic_count, input int lead, input int quick_lead,
                             input int blockers, input int unknown, output refused_times_t times);
  logic [31:0] active;
  int unsigned probed = 0;

  times = '{default: 0};
  refused_reach_low = 0;
  refused_reach_high = 0;
  if (lead != 0) begin
    fork
      refused_watch_count(tic_count - REFUSED_ARM_LEAD);
    join_none
    time_wait_count(tic_count - REFUSED_ARM_LEAD - lead);
  end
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
  if (lead == 0) begin
    fork
      refused_watch_count(tic_count - REFUSED_ARM_LEAD);
    join_none
    time_tic_arm(tic_count);
  end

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
  end while ((times.all_idle == 0 || refused_reach_high == 0 ||
              u_watchdog.cycles < refused_reach_high + REFUSED_MARGIN) &&
             u_watchdog.cycles < times.pushed + REFUSED_WAIT_CYCLES);
  wait (refused_reach_high != 0);
  times.set_low  = refused_reach_low;
  times.set_high = refused_reach_high;
  $display("tb_top: refused STARTs pushed by cycle %0d, TIC set between cycles %0d and %0d",
           times.pushed, times.set_low, times.set_high);
  $display("tb_top: every refused START active at cycle %0d, none by cycle %0d", times.all_active,
           times.all_idle);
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
                             input refused_regime_e regime, output bit ok);
  int status;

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
  // armed after the pushes to be set at a later moment in each round. What
  // each round expects follows from the probed activity of the STARTs
  // around the moment the TIC is set.
  for (int round = 0; round < REFUSED_ROUNDS; round++) begin
    refused_regime_e regime;
    int blockers = REFUSED_ROUND_BLOCKERS[round];

    if (REFUSED_LEADS[round] != 0) begin
      tic_count = (latest_high() + REFUSED_TIC_LEAD) & ~longint'(7);
      time_tic_arm(tic_count);
    end
    refused_round(cases, tic_count, REFUSED_LEADS[round], REFUSED_QUICK_LEADS[round], blockers,
                  (round == 2) ? REFUSED_OTHER_COMMANDS : 0, times);
    $display("tb_top: TIC %0d armed at count %0d", round + 1, tic_count);
    regime = refused_regime(times);
    if (regime == REFUSED_ACTIVE) pending_rounds++;
    $display("tb_top: TIC %0d: refused STARTs %s at the TIC", round + 1, regime.name());
    refused_check(cases, round + 1, regime, ok);
    if (!ok) return;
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
