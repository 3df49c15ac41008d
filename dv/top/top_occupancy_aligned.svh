// ============================================================================
// top_occupancy_aligned.svh : engine occupancy with block-aligned epochs
// ============================================================================

localparam int ALIGNED_CHIPS = 512;
localparam logic [31:0] ALIGNED_RATE = 32'h8000_0000;
localparam int ALIGNED_EPOCH_SAMPLES = 1024;
localparam int ALIGNED_LEAD_BLOCKS = 4;
localparam int ALIGNED_WINDOW_BLOCKS = 3;
localparam int ALIGNED_MID_BLOCK = 512;
localparam int ALIGNED_CLEAR_TRIES = 4;
localparam int ALIGNED_IDLE_GAP_CYCLES = 48;
localparam longint unsigned ALIGNED_BLOCK_CYCLES =
    longint'(BLOCK_SAMPLES) * BAND_DECIMATION[2] * ADC_PERIOD_PS / CORE_PERIOD_PS;

// Counters are cleared and read this long after a block completes, when
// the jobs of that block have normally ended. The idle check tells.
localparam longint unsigned ALIGNED_LATE_CYCLES = ALIGNED_BLOCK_CYCLES * 93 / 100;

typedef struct {
  string           name;
  longint unsigned start;
  logic [31:0]     cleared_block;
  longint unsigned busy[NUM_ENGINES];
  longint unsigned total[NUM_ENGINES];
  longint unsigned epoch_ends;
  bit              idle_at_clear;
  bit              idle_at_read;
} aligned_run_t;

logic [31:0] aligned_first_epoch[NUM_CHANNELS];
bit aligned_acq = 1'b0;
bit aligned_acq_stop = 1'b0;
bit aligned_acq_done = 1'b0;
bit aligned_acq_capturing = 1'b0;
int unsigned aligned_acq_captures_begun = 0;
int unsigned aligned_acq_captures = 0;
int unsigned aligned_acq_searches = 0;

// ============================================================================
// Channels
// ============================================================================

function automatic bit aligned_dumps_on(input int channel);
  return channel % 2 == 0;
endfunction

// LFSR codes of one 512-chip period an epoch, from chip 0 at fraction 0,
// so every epoch is 1,024 samples
function automatic void aligned_words(input int channel, output channel_words_t words);
  l5_channel_words(ALIGNED_CHIPS, ALIGNED_RATE, words);
  words[CH_CTRL][9] = aligned_dumps_on(channel);
  words[CH_START_CHIP][13:0] = 14'd0;
  words[CH_START_CHIP][31:24] = 8'd0;
  words[CH_START_FRACTION] = 32'h0;
endfunction

// Epoch ends of one channel from `start` that fall on samples `from` to `to`
function automatic longint unsigned aligned_ends_between(
    input longint unsigned start, input longint unsigned from, input longint unsigned to);
  longint unsigned ends = 0;

  for (
      longint unsigned last = start + ALIGNED_EPOCH_SAMPLES - 1;
      last <= to;
      last += ALIGNED_EPOCH_SAMPLES
  ) begin
    if (last >= from) ends++;
  end
  return ends;
endfunction

// Last sample of the newest epoch that ends at or before `to`
function automatic longint unsigned aligned_last_end(input longint unsigned start,
                                                     input longint unsigned to);
  return start + ((to + 1 - start) / ALIGNED_EPOCH_SAMPLES) * ALIGNED_EPOCH_SAMPLES - 1;
endfunction

task automatic aligned_start_all(input longint unsigned start, input logic [7:0] tag,
                                 output bit ok);
  logic [31:0] active;
  int status;

  ok = 1'b1;
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    aligned_first_epoch[channel] = $urandom;
    fw_start(channel, L5_BAND, start, aligned_first_epoch[channel], tag, BAND_MIN_CHIPS[L5_BAND],
             ALIGNED_RATE);
  end
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    wait_status(channel, int'(tag), 40000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("START of channel %0d: status %0d", channel, status));
  end
  u_axil.read(REG_ACTIVE_CHANNELS, active);
  if (active[7:0] != 8'(NUM_CHANNELS))
    fail($sformatf("ACTIVE_CHANNELS reads %0d with %0d started", active[7:0], NUM_CHANNELS));
endtask

// ============================================================================
// Engine counters
// ============================================================================

// A busy count that moves over a short gap shows a job in an engine.
task automatic aligned_engines_idle(output bit idle);
  longint unsigned earlier[NUM_ENGINES];
  longint unsigned busy;
  longint unsigned total;

  idle = 1'b1;
  for (int engine = 0; engine < NUM_ENGINES; engine++)
    fw_read_engine(engine, earlier[engine], total);
  wait_core(ALIGNED_IDLE_GAP_CYCLES);
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    fw_read_engine(engine, busy, total);
    if (busy != earlier[engine]) idle = 1'b0;
  end
endtask

// Waits for block `block` to complete, then for the late point of the block
// period that follows. The first register read that shows the block marks
// its completion, so the caller must begin polling before it.
task automatic aligned_late_after(input logic [31:0] block, output bit ok);
  logic [31:0] newest;

  fw_ring_newest(L5_BAND, newest);
  ok = $signed(newest - block) < 0;
  if (!ok) begin
    fail($sformatf(
         "block %0d had completed before the poll for it began (newest %0d)", block, newest));
    return;
  end
  while ($signed(newest - block) < 0) fw_ring_newest(L5_BAND, newest);
  if (newest != block) begin
    fail($sformatf("RING_NEWEST went from before block %0d to %0d", block, newest));
    ok = 1'b0;
  end
  wait_core(ALIGNED_LATE_CYCLES);
endtask

// ENG_CLEAR late in a block with no job running, and every counter read at
// the same point three blocks later
task automatic aligned_measure(inout aligned_run_t run, output bit ok);
  logic [31:0] newest;
  logic [31:0] overruns;
  logic [31:0] interrupts;
  bit idle;

  fw_ring_newest(L5_BAND, newest);
  for (int attempt = 0; attempt < ALIGNED_CLEAR_TRIES; attempt++) begin
    newest++;
    aligned_late_after(newest, ok);
    if (!ok) return;
    aligned_engines_idle(idle);
    if (idle) break;
  end
  run.idle_at_clear = idle;
  u_axil.write(REG_ENG_CLEAR, 32'h1);
  run.cleared_block = newest;

  aligned_late_after(newest + ALIGNED_WINDOW_BLOCKS, ok);
  if (!ok) return;
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    fw_read_engine(engine, run.busy[engine], run.total[engine]);
  end
  aligned_engines_idle(run.idle_at_read);

  u_axil.read(REG_OVERRUN_COUNT, overruns);
  u_axil.read(REG_INT_STATUS, interrupts);
  $display("tb_top: %s: OVERRUN_COUNT %0d, INT_STATUS.OVERRUN %0b", run.name, overruns,
           interrupts[INT_OVERRUN]);
  if (overruns != 0) fail($sformatf("%s: OVERRUN_COUNT %0d", run.name, overruns));
  if (interrupts[INT_OVERRUN]) fail($sformatf("%s: INT_STATUS.OVERRUN raised", run.name));
endtask

// ============================================================================
// Acquisition on the L5/E5a ring
// ============================================================================

task automatic aligned_acq_setup();
  acq_outcome_t outcome;
  logic [31:0] code[8];
  logic [31:0] words[$];
  int points = 1 << OCCUPANCY_SEARCH_LOG2;

  kgm_acq_reset(FFT_MAX_POINTS);
  acq_rings_setup();
  acq_code_words(acq_ca_code(), code);
  acq_code(code);
  acq_settings(OCCUPANCY_SEARCH_LOG2, 4, OCCUPANCY_SEARCH_BINS, 32'h0, 32'h0,
               OCCUPANCY_CAPTURE_SAMPLES, 0, 4);
  acq_run(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), "spectrum build", 20 * points + 20000,
          outcome);
  for (int d = 0; d < OCCUPANCY_SEARCH_BINS; d++) words.push_back($urandom);
  acq_doppler_list(words);
endtask

// Captures of the L5/E5a ring, each followed by a search, until told to stop
task automatic aligned_acq_background();
  acq_outcome_t outcome;

  while (!aligned_acq_stop) begin
    aligned_acq_captures_begun++;
    aligned_acq_capturing = 1'b1;
    acq_run(acq_ctrl(KGA_JOB_CAPTURE, 2, 1'b0, 1'b0), "L5/E5a capture", 1_000_000, outcome);
    aligned_acq_capturing = 1'b0;
    if (!outcome.ok) break;
    aligned_acq_captures++;
    acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), "search", 200_000, outcome);
    if (!outcome.ok) break;
    aligned_acq_searches++;
  end
  aligned_acq_done = 1'b1;
endtask

// ============================================================================
// One run
// ============================================================================

// Every channel from the same n0, `offset` samples into a block, measured
// once every channel has dumped, then stopped by a timebase restart
task automatic aligned_run(input string name, input int offset, input logic [7:0] tag,
                           output aligned_run_t run, output bit ok);
  longint unsigned window_first;
  longint unsigned window_last;
  longint unsigned latest_end;
  int channel_list[$];
  int unsigned begun;

  run.name = name;
  run.start = (feed_newest[L5_BAND] / BLOCK_SAMPLES + ALIGNED_LEAD_BLOCKS) * BLOCK_SAMPLES +
      longint'(offset);
  aligned_start_all(run.start, tag, ok);
  if (!ok) return;

  // Every dumping channel past its first epoch
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    if (!aligned_dumps_on(channel)) continue;
    wait_dumps(channel, 1, band_cycles(L5_BAND, (ALIGNED_LEAD_BLOCKS + 3) * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // Measurement inside one capture
  if (aligned_acq) begin
    aligned_acq_stop = 1'b0;
    aligned_acq_done = 1'b0;
    fork
      aligned_acq_background();
    join_none
    begun = aligned_acq_captures_begun;
    while (aligned_acq_captures_begun == begun && !aligned_acq_done) wait_core(64);
  end
  aligned_measure(run, ok);
  if (aligned_acq) begin
    if (!aligned_acq_capturing || aligned_acq_captures_begun != begun + 1)
      fail($sformatf("%s: the measurement was not inside one L5/E5a capture", name));
    aligned_acq_stop = 1'b1;
    wait (aligned_acq_done);
  end
  if (!ok) return;

  window_first = longint'(run.cleared_block + 1) * BLOCK_SAMPLES;
  window_last = longint'(run.cleared_block + 1 + ALIGNED_WINDOW_BLOCKS) * BLOCK_SAMPLES - 1;
  run.epoch_ends = NUM_CHANNELS * aligned_ends_between(run.start, window_first, window_last);
  latest_end = aligned_last_end(run.start, window_last);

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    if (stop_reason[channel] != 0)
      fail($sformatf("%s: channel %0d stopped with reason %0d", name, channel, stop_reason[channel]
           ));
    channel_list.push_back(channel);
  end

  // Restart, then every channel's records
  channel_restart_timebase(channel_list, ok);
  if (!ok) return;
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    aligned_check_channel(run, channel, window_last, latest_end);
  end
endtask

// Dumps of 1,024 samples on the grid from n0, in epoch order, through the
// epoch that ended last in the window. A channel without dumps shows its
// progress in the next sample of its TIMEBASE stop.
function automatic void aligned_check_channel(input aligned_run_t run, input int channel,
                                              input longint unsigned window_last,
                                              input longint unsigned latest_end);
  longint unsigned newest_last = 0;
  int dumps = 0;
  int stops = 0;

  match_channel(channel);
  if (hw_pending[channel].size() != 0) begin
    fail($sformatf(
         "%s: channel %0d: %0d records not matched with the model, first %s",
         run.name,
         channel,
         hw_pending[channel].size(),
         record_text(
             hw_pending[channel][0]
         )
         ));
  end
  check_dump_sequence(channel, 1'b1);

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];
    logic [31:0] index;
    longint unsigned last;

    if (record_kind(r) == KIND_STOP) begin
      stops++;
      if (stop_next_sample(r) <= window_last) begin
        fail($sformatf(
             "%s: channel %0d: %s, before the end of the window at sample %0d",
             run.name,
             channel,
             record_text(
                 r
             ),
             window_last
             ));
      end
    end
    if (record_kind(r) != KIND_DUMP) continue;
    dumps++;
    index = 32'(record_epoch(r)) - aligned_first_epoch[channel];
    last  = run.start + (longint'(index) + 1) * ALIGNED_EPOCH_SAMPLES - 1;
    if (dump_count(r) != ALIGNED_EPOCH_SAMPLES || dump_last_sample(r) != last) begin
      fail($sformatf(
           "%s: channel %0d: %s, %0d samples to %0d expected",
           run.name,
           channel,
           record_text(
               r
           ),
           ALIGNED_EPOCH_SAMPLES,
           last
           ));
    end
    newest_last = dump_last_sample(r);
  end
  if (stops != 1) fail($sformatf("%s: channel %0d: %0d stop records", run.name, channel, stops));

  if (!aligned_dumps_on(channel)) begin
    if (dumps != 0)
      fail($sformatf(
           "%s: channel %0d wrote %0d dumps with DUMP_ENABLE clear", run.name, channel, dumps));
  end else if (newest_last < latest_end) begin
    fail($sformatf(
         "%s: channel %0d: newest dump ends at sample %0d, the window at %0d",
         run.name,
         channel,
         newest_last,
         latest_end
         ));
  end
endfunction

// ============================================================================
// Test
// ============================================================================

// Run A starts every channel in the middle of a block, so epochs end
// mid-block. Run B starts them on a block's first sample, so every epoch
// ends on a block's last sample. The epoch split costs at most one engine
// cycle per epoch end, so run B may take that much more than run A.
task automatic test_occupancy_aligned(input bit with_acquisition);
  channel_words_t words;
  aligned_run_t runs[2];
  longint unsigned expected_total = ALIGNED_WINDOW_BLOCKS * ALIGNED_BLOCK_CYCLES;
  longint unsigned allowance;
  longint unsigned busy_sum[2] = '{0, 0};
  longint margin;
  real occupancy;
  string row = with_acquisition ? "top_occupancy_aligned_acq" : "top_occupancy_aligned";
  bit ok;

  aligned_acq = with_acquisition;
  if (aligned_acq) acq_feed = 1'b1;
  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  if (aligned_acq) aligned_acq_setup();
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    aligned_words(channel, words);
    fw_configure(channel, words);
  end

  // ==========================================================================
  // Runs
  // ==========================================================================

  aligned_run("run A, n0 mid-block", ALIGNED_MID_BLOCK, 8'd1, runs[0], ok);
  if (!ok) return;
  aligned_run("run B, n0 on a block start", 0, 8'd2, runs[1], ok);
  if (!ok) return;

  // ==========================================================================
  // Figures
  // ==========================================================================

  $display(
      "tb_top: %0d channels on L5/E5a, 1,024-sample epochs, %0d of them dumping, %0d-block windows of %0d cycles, make test, %s",
      NUM_CHANNELS, (NUM_CHANNELS + 1) / 2, ALIGNED_WINDOW_BLOCKS, expected_total, row);
  foreach (runs[r]) begin
    $display(
        "tb_top: %s: n0 %0d, cleared after block %0d, engines idle at the clear %0b and at the read %0b, %0d epoch ends in the window",
        runs[r].name, runs[r].start, runs[r].cleared_block, runs[r].idle_at_clear,
        runs[r].idle_at_read, runs[r].epoch_ends);
    if (!runs[r].idle_at_clear) begin
      $display(
          "tb_top: %s: no moment without a job was found %0d cycles after %0d block completions, so the clear came with a job running",
          runs[r].name, ALIGNED_LATE_CYCLES, ALIGNED_CLEAR_TRIES);
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      longint unsigned total = runs[r].total[engine];

      busy_sum[r] += runs[r].busy[engine];
      if (total == 0) begin
        fail($sformatf("%s: engine %0d counted no cycles", runs[r].name, engine));
        continue;
      end
      occupancy = 100.0 * real'(runs[r].busy[engine]) / real'(total);
      $display("tb_top: %s: engine %0d occupancy %0.1f%% (%0d busy of %0d cycles), make test, %s",
               runs[r].name, engine, occupancy, runs[r].busy[engine], total, row);
      if (occupancy > real'(OCCUPANCY_LIMIT_PERCENT)) begin
        fail($sformatf(
             "%s: engine %0d occupancy %0.1f%% above %0d%%",
             runs[r].name,
             engine,
             occupancy,
             OCCUPANCY_LIMIT_PERCENT
             ));
      end
      if (total + expected_total / 100 < expected_total ||
          total > expected_total + expected_total / 100) begin
        fail($sformatf(
             "%s: engine %0d counted %0d cycles over %0d blocks of %0d",
             runs[r].name,
             engine,
             total,
             ALIGNED_WINDOW_BLOCKS,
             ALIGNED_BLOCK_CYCLES
             ));
      end
    end
  end

  // Run B against run A, each engine with an even share of the epoch ends
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    allowance = runs[1].epoch_ends / NUM_ENGINES;
    margin = longint'(runs[0].busy[engine] + allowance) - longint'(runs[1].busy[engine]);
    $display(
        "tb_top: engine %0d: run B %0d busy cycles, run A %0d plus %0d for its share of epoch ends, margin %0d (%0.2f cycles more per epoch end)",
        engine, runs[1].busy[engine], runs[0].busy[engine], allowance, margin,
        real'(longint'(runs[1].busy[engine]) - longint'(runs[0].busy[engine])) / real'((allowance == 0) ? 1 : allowance));
    if (margin < 0) begin
      fail($sformatf(
           "engine %0d: run B took %0d busy cycles, over run A's %0d plus %0d epoch ends",
           engine,
           runs[1].busy[engine],
           runs[0].busy[engine],
           allowance
           ));
    end
  end
  margin = longint'(busy_sum[0] + runs[1].epoch_ends) - longint'(busy_sum[1]);
  $display(
      "tb_top: all engines: run B %0d busy cycles, run A %0d plus %0d epoch ends, margin %0d (%0.2f cycles more per epoch end)",
      busy_sum[1], busy_sum[0], runs[1].epoch_ends, margin,
      real'(longint'(busy_sum[1]) - longint'(busy_sum[0])) / real'(runs[1].epoch_ends));
  if (margin < 0) fail("run B took more busy cycles than run A plus one per epoch end");

  if (aligned_acq) begin
    acq_checks_end();
    $display("tb_top: acquisition ran %0d L5/E5a captures of %0d samples and %0d searches",
             aligned_acq_captures, OCCUPANCY_CAPTURE_SAMPLES, aligned_acq_searches);
  end
  channel_test_end();
endtask
