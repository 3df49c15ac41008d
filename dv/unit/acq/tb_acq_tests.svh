// ============================================================================
// tb_acq_tests.svh : directed tests of the acquisition control path
// ============================================================================

typedef logic [RECORD_BITS-1:0] record_t;
typedef logic [7:0] byte_queue_t[$];

localparam logic [7:0] STATUS_DONE = 8'd0;
localparam logic [7:0] STATUS_TIMEBASE = 8'd1;
localparam logic [7:0] STATUS_ABORTED = 8'd2;
localparam logic [7:0] STATUS_SATURATED = 8'd3;
localparam logic [7:0] STATUS_REFUSED = 8'd4;
localparam logic [7:0] STATUS_OVERRUN = 8'd5;
localparam logic [7:0] STATUS_BAD = 8'd6;
localparam logic [7:0] STATUS_LOAD_ERROR = 8'd7;

localparam int JOB_CAPTURE = 0;
localparam int JOB_SEARCH = 1;
localparam int JOB_BUILD = 2;
localparam int JOB_OUT = 3;
localparam int JOB_IN = 4;

// ============================================================================
// Observers
// ============================================================================

longint busy_count = 0;
longint busy_measured = 0;
int     done_pulses = 0;
int     expected_job = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    busy_count = 0;
  end else if (status.busy) begin
    busy_count++;
  end else if (busy_count != 0) begin
    busy_measured = busy_count;
    busy_count    = 0;
  end
  if (rst_n && job_done) done_pulses++;
end

// ============================================================================
// Driving
// ============================================================================

task automatic reset_dut();
  @(posedge clk);
  rst_n <= 1'b0;
  start <= 1'b0;
  abort_job <= 1'b0;
  repeat (6) @(posedge clk);
  rst_n <= 1'b1;
  acq_queue = {};
  snapshot_queue = {};
  expected_job = 0;
  done_pulses = 0;
  @(posedge clk);
endtask

task automatic idle(input int cycles);
  repeat (cycles) @(posedge clk);
endtask

function automatic void set_job(input int job_code, input int length = 0, input int source = 0,
                                input bit raw_l5 = 0, input int unsigned mixer = 0,
                                input int unsigned step = 0);
  cfg.job        = acq_job_e'(job_code);
  cfg.length     = 17'(length);
  cfg.source     = 2'(source);
  cfg.raw_l5     = raw_l5;
  cfg.mixer      = mixer;
  cfg.decimation = step;
endfunction

task automatic pulse_start();
  @(posedge clk);
  start <= 1'b1;
  @(posedge clk);
  start <= 1'b0;
  expected_job = (expected_job + 1) % 256;
endtask

task automatic pulse_abort();
  @(posedge clk);
  abort_job <= 1'b1;
  @(posedge clk);
  abort_job <= 1'b0;
endtask

task automatic pulse_restart();
  @(posedge clk);
  restart <= 1'b1;
  @(posedge clk);
  restart <= 1'b0;
endtask

// ============================================================================
// Records
// ============================================================================

// Collects the records of one job up to its final record and checks the
// registers once busy has cleared.
task automatic wait_final(output record_t final_record, output record_t bin_list[$],
                          input longint timeout = 4000000);
  longint limit = cycle + timeout;
  int done_before = done_pulses;
  bit found = 1'b0;
  bin_list = {};
  final_record = '0;
  while (!found) begin
    @(posedge clk);
    while (acq_queue.size() > 0 && !found) begin
      record_t item = acq_queue.pop_front();
      if (item[3:0] == 4'h8) begin
        bin_list.push_back(item);
      end else begin
        final_record = item;
        found = 1'b1;
      end
    end
    if (cycle > limit) begin
      fail("no final record before the time limit");
      return;
    end
  end
  while (status.busy) @(posedge clk);
  @(posedge clk);
  if (acq_queue.size() != 0) fail("record after the final record");
  if (done_pulses != done_before + 1) fail($sformatf("%0d done pulses", done_pulses - done_before));
  if (status.result !== final_record[23:16]) begin
    fail($sformatf("RESULT %0d, record status %0d", status.result, final_record[23:16]));
  end
  if (status.cycles !== 32'(busy_measured)) begin
    fail($sformatf("ACQ_CYCLES %0d, busy for %0d cycles", status.cycles, busy_measured));
  end
  if (final_record[31:24] !== 8'(expected_job) || status.job_number !== 8'(expected_job)) begin
    fail($sformatf(
         "job number %0d in the record, %0d in the status, expected %0d",
         final_record[31:24],
         status.job_number,
         expected_job
         ));
  end
  if (final_record[231:168] !== status.first_count) begin
    fail("first count of the record and the register differ");
  end
endtask

// Checks a job record (kind 12)
function automatic void check_job_record(input record_t item, input logic [7:0] status_code,
                                         input int job_code, input int band, input int samples,
                                         input string what);
  record_t expected = '0;
  expected[3:0] = 4'hC;
  expected[5:4] = 2'(band);
  expected[23:16] = status_code;
  expected[31:24] = 8'(expected_job);
  expected[34:32] = 3'(job_code);
  expected[80:64] = 17'(samples);
  expected[231:168] = item[231:168];
  if (item !== expected) begin
    fail($sformatf(
         "%s: job record kind %0h status %0d job %0d band %0d samples %0d, expected status %0d job %0d band %0d samples %0d, other bits %0s",
         what,
         item[3:0],
         item[23:16],
         item[34:32],
         item[5:4],
         item[80:64],
         status_code,
         job_code,
         band,
         samples,
         ((item ^ expected) == '0) ? "match" : "differ"
         ));
  end
endfunction

// ============================================================================
// Jobs
// ============================================================================

// Reads snapshot samples 0 to length - 1 back through the snapshot ring
task automatic read_snapshot(input int length, output byte_queue_t samples);
  record_t final_record;
  record_t bin_list[$];
  int records = (length + 255) / 256;
  set_job(JOB_OUT, length);
  snapshot_queue = {};
  pulse_start();
  wait_final(final_record, bin_list);
  check_job_record(final_record, STATUS_DONE, JOB_OUT, 0, length, "snapshot out");
  samples = {};
  if (snapshot_queue.size() != records) begin
    fail($sformatf("%0d snapshot records, expected %0d", snapshot_queue.size(), records));
    return;
  end
  for (int r = 0; r < records; r++) begin
    logic [SNAPSHOT_BEATS*BEAT_W-1:0] item = snapshot_queue.pop_front();
    for (int s = 0; s < 256; s++) begin
      if (256 * r + s < length) begin
        samples.push_back(item[8*s+:8]);
      end else if (item[8*s+:8] !== 8'd0) begin
        fail($sformatf("padding sample %0d is %02h", 256 * r + s, item[8*s+:8]));
      end
    end
  end
endtask

function automatic void compare_samples(input byte_queue_t got, input byte_queue_t expected,
                                        input string what);
  int shown = 0;
  if (got.size() != expected.size()) begin
    fail($sformatf("%s: %0d samples, expected %0d", what, got.size(), expected.size()));
  end
  for (int s = 0; s < got.size() && s < expected.size(); s++) begin
    if (got[s] !== expected[s]) begin
      if (shown < 4)
        fail($sformatf("%s: sample %0d is %02h, expected %02h", what, s, got[s], expected[s]));
      shown++;
    end
  end
endfunction

// Expected capture from its first count
function automatic byte_queue_t expected_capture(
    input int source, input bit raw_l5, input int unsigned mixer, input int unsigned step,
    input int count, input longint unsigned first_count);
  byte_queue_t result;
  int inputs = (step == 0) ? count : inputs_needed(step, count);
  int level_i[$];
  int level_q[$];
  for (int m = 0; m < inputs; m++) begin
    logic [7:0] byte_value;
    if (source == 3) begin
      logic [11:0] codes = raw_codes(first_count + longint'(m));
      byte_value = raw_l5 ? {4'd0, codes[11:8]} : codes[7:0];
      level_i.push_back(2 * int'(raw_l5 ? codes[11:8] : codes[3:0]) - 15);
      level_q.push_back(raw_l5 ? 0 : 2 * int'(codes[7:4]) - 15);
    end else begin
      longint unsigned index = first_count >> decim_shift(band_e'(source));
      byte_value = ring_sample(source, index + longint'(m));
      level_i.push_back(signed_nibble(byte_value[3:0]));
      level_q.push_back(signed_nibble(byte_value[7:4]));
    end
    if (step == 0) result.push_back(byte_value);
  end
  if (step != 0) begin
    decimate(level_i, level_q, mixer, step, source == 3, count, result);
  end
  return result;
endfunction

// Runs a capture and checks its record, registers and samples
task automatic run_capture(input int source, input bit raw_l5, input int unsigned mixer,
                           input int unsigned step, input int length, input string what);
  record_t final_record;
  record_t bin_list[$];
  byte_queue_t got;
  byte_queue_t expected;
  longint newest_before = ring_status.valid[source%3] ? ring_status.newest[source%3] : -1;
  longint unsigned raw_before = raw_count;
  longint unsigned first;
  set_job(JOB_CAPTURE, length, source, raw_l5, mixer, step);
  pulse_start();
  wait_final(final_record, bin_list);
  check_job_record(final_record, STATUS_DONE, JOB_CAPTURE, (source == 3) ? 0 : source, length,
                   what);
  first = final_record[231:168];
  if (source == 3) begin
    if (first < raw_before || first > raw_before + 8) begin
      fail($sformatf("%s: raw first count %0d, capture started at %0d", what, first, raw_before));
    end
  end else begin
    longint block = longint'(first >> (BLOCK_SHIFT + decim_shift(band_e'(source))));
    if (first % (longint'(1024) << decim_shift(
            band_e'(source)
        )) != 0 ||
            (newest_before >= 0 && (block < newest_before + 1 || block > newest_before + 2))) begin
      fail($sformatf(
           "%s: first count %0d, newest block %0d at the start", what, first, newest_before));
    end
  end
  expected = expected_capture(source, raw_l5, mixer, step, length, first);
  for (int s = 0; s < length; s++) snap_image[s] = expected[s];
  for (int s = length; s < ((length + 7) / 8) * 8; s++) snap_image[s] = 8'd0;
  read_snapshot(((length + 7) / 8) * 8, got);
  for (int s = length; s < ((length + 7) / 8) * 8; s++) expected.push_back(8'd0);
  compare_samples(got, expected, what);
endtask

// Loads the snapshot from memory through a snapshot-from-memory job
task automatic run_load(input longint unsigned address, input int length,
                        input logic [7:0] status_code = STATUS_DONE, input int beats = -1);
  record_t final_record;
  record_t bin_list[$];
  int words = (length + 15) / 16;
  int landed = (beats < 0) ? words : beats;
  set_job(JOB_IN, length);
  cfg.address = AXI_ADDR_W'(address);
  pulse_start();
  wait_final(final_record, bin_list);
  check_job_record(final_record, status_code, JOB_IN, 0, 16 * landed, "snapshot in");
  if (final_record[231:168] !== '0) fail("snapshot in left a first count");
  for (int s = 0; s < 16 * landed; s++) begin
    snap_image[s] = memory_byte(address + longint'(s));
  end
endtask

// Runs a search against the stand-in and checks its records
task automatic run_search(input int size_log2, input int blocks, input int bin_count,
                          input bit bin_records, output longint cycles);
  record_t final_record;
  record_t bin_list       [$];
  bit      any_sat = 1'b0;
  cfg.job          = acq_job_e'(JOB_SEARCH);
  cfg.size_log2    = 4'(size_log2);
  cfg.blocks       = 4'(blocks);
  cfg.doppler_bins = 6'(bin_count);
  cfg.bin_records  = bin_records;
  pulse_start();
  wait_final(final_record, bin_list);
  cycles = status.cycles;
  if (bins_out.size() != bin_count) begin
    fail($sformatf("%0d bin results taken, expected %0d", bins_out.size(), bin_count));
  end
  if (bin_list.size() != (bin_records ? bin_count : 0)) begin
    fail($sformatf("%0d bin records", bin_list.size()));
  end
  foreach (bin_list[b]) begin
    if (b < bins_out.size()) begin
      acq_bin_result_t value = bins_out[b];
      any_sat = any_sat || value.saturated;
      if (bin_list[b][3:0] !== 4'h8 || bin_list[b][23:16] !== (value.saturated ? STATUS_SATURATED :
                                                      STATUS_DONE) ||
          bin_list[b][31:24] !== 8'(expected_job) || bin_list[b][39:32] !== 8'(value.bin) ||
          bin_list[b][63:48] !== 16'(value.code_phase) || bin_list[b][95:64] !== value.peak ||
          bin_list[b][127:96] !== value.second_peak || bin_list[b][159:128] !== value.noise_floor ||
          bin_list[b][167:160] !== value.exponent || bin_list[b][231:168] !== status.first_count ||
          bin_list[b][511:232] !== '0 || bin_list[b][47:40] !== '0 || bin_list[b][15:4] !== '0) begin
        fail($sformatf("bin record %0d differs", b));
      end
    end
  end
  if (final_record[3:0] !== 4'h9 || final_record[23:16] !== (summary_value.saturated ?
      STATUS_SATURATED : STATUS_DONE) || final_record[39:32] !== 8'(summary_value.bin) ||
      final_record[63:48] !== 16'(summary_value.code_phase) ||
      final_record[95:64] !== summary_value.peak ||
      final_record[127:96] !== summary_value.second_peak ||
      final_record[159:128] !== summary_value.noise_floor ||
      final_record[167:160] !== summary_value.exponent || final_record[511:232] !== '0) begin
    fail("summary record differs");
  end
  if (frames_seen != 1 + bin_count * blocks) begin
    fail($sformatf("%0d frames streamed, expected %0d", frames_seen, 1 + bin_count * blocks));
  end
endtask

// A search or summary record with zero values and the given status
function automatic void check_empty_summary(input record_t item, input logic [7:0] status_code,
                                            input string what);
  if (item[3:0] !== 4'h9 || item[23:16] !== status_code || item[167:32] !== '0 ||
      item[511:232] !== '0) begin
    fail($sformatf(
         "%s: summary kind %0h status %0d, expected status %0d and zero values",
         what,
         item[3:0],
         item[23:16],
         status_code
         ));
  end
endfunction

function automatic void random_doppler_list();
  for (int entry = 0; entry < DOPPLER_BINS_MAX; entry++) begin
    doppler_list[entry] = $urandom;
  end
endfunction

// ============================================================================
// Tests
// ============================================================================

task automatic test_capture();
  run_capture(0, 0, 0, 0, 3000, "direct L1 ring");
  run_capture(1, 0, 0, 0, 1024, "direct G1 ring");
  run_capture(2, 0, 0, 0, 2053, "direct L5 ring");
  run_capture(3, 0, 0, 0, 777, "direct raw L1");
  run_capture(3, 1, 0, 0, 300, "direct raw L5");
  run_capture(0, 0, 0, 0, 1, "one sample");
  run_capture(0, 0, 0, 65536, 1500, "unit step, zero mixer");
endtask

task automatic test_decim();
  run_capture(0, 0, 32'h1234_5678, 81840, 4096, "L1 ring to 16,384 per ms");
  run_capture(1, 0, 32'hF000_0001, 81840, 2000, "G1 ring with channel mixer");
  run_capture(2, 0, $urandom, 163680, 1111, "L5 ring");
  run_capture(3, 0, $urandom, 327360, 900, "raw L1");
  run_capture(3, 1, $urandom, 5237760, 40, "raw L5 to 1,024 per ms");
  for (int trial = 0; trial < 4; trial++) begin
    int source = $urandom % 4;
    int unsigned step = 65536 + ($urandom % (1 << 20));
    run_capture(source, $urandom % 2, $urandom, step, 100 + $urandom % 1500, $sformatf(
                "random %0d", trial));
  end
  run_capture(0, 0, 0, 24'hFF_FFFF, 20, "largest step");
endtask

task automatic test_overrun();
  record_t     final_record;
  record_t     bin_list     [$];
  byte_queue_t got;
  byte_queue_t expected;
  int          samples;
  word_period[0]   = 7;
  ring_busy_random = 1'b0;
  set_job(JOB_CAPTURE, SNAPSHOT_SAMPLES, 0, 0, 0, 0);
  pulse_start();
  wait_final(final_record, bin_list);
  samples = final_record[80:64];
  check_job_record(final_record, STATUS_OVERRUN, JOB_CAPTURE, 0, samples, "overrun");
  if (samples == 0 || samples % 1024 != 0 || samples >= SNAPSHOT_SAMPLES) begin
    fail($sformatf("overrun after %0d samples", samples));
  end
  if (samples > 0) begin
    expected = expected_capture(0, 0, 0, 0, samples, final_record[231:168]);
    read_snapshot(samples, got);
    compare_samples(got, expected, "samples before the overrun");
  end

  // The same with decimation
  set_job(JOB_CAPTURE, SNAPSHOT_SAMPLES, 0, 0, 32'h0100_0000, 70000);
  pulse_start();
  wait_final(final_record, bin_list);
  samples = final_record[80:64];
  check_job_record(final_record, STATUS_OVERRUN, JOB_CAPTURE, 0, samples, "decimated overrun");
  if (samples > 0) begin
    expected = expected_capture(0, 0, 32'h0100_0000, 70000, samples, final_record[231:168]);
    read_snapshot(samples, got);
    compare_samples(got, expected, "decimated samples before the overrun");
  end
  word_period[0]   = 9;
  ring_busy_random = 1'b1;

  // A slower ring is followed without an overrun
  run_capture(0, 0, 0, 0, 9000, "ring at twelve cycles a word");
endtask

task automatic test_snapshot();
  byte_queue_t got;
  byte_queue_t expected;
  run_load(64'h12_3456_0000, 5000);
  read_snapshot(5000, got);
  expected = {};
  for (int s = 0; s < 5000; s++) expected.push_back(snap_image[s]);
  compare_samples(got, expected, "loaded snapshot");

  // Read error at beat 20
  error_beat = 20;
  run_load(64'h40_0000, 4096, STATUS_LOAD_ERROR, 20);
  error_beat = -1;
  read_snapshot(320, got);
  expected = {};
  for (int s = 0; s < 320; s++) expected.push_back(snap_image[s]);
  compare_samples(got, expected, "snapshot before the load error");

  // A firmware load runs first, and the job waits for it
  firmware_cfg.address     = 40'h9_0000;
  firmware_cfg.words       = 14'd300;
  firmware_cfg.target_word = 13'(SNAPSHOT_SAMPLES / 32);
  firmware_cfg.to_snapshot = 1'b1;
  @(posedge clk);
  firmware_load <= 1'b1;
  @(posedge clk);
  firmware_load <= 1'b0;
  idle(3);
  run_load(64'h7_0000, 333);
  for (int s = 0; s < 16 * 300; s++) begin
    snap_image[SNAPSHOT_SAMPLES/2+s] = memory_byte(40'h9_0000 + longint'(s));
  end
  read_snapshot(336, got);
  expected = {};
  for (int s = 0; s < 336; s++) expected.push_back(snap_image[s]);
  compare_samples(got, expected, "snapshot loaded after a firmware load");

  // Full snapshot round trip through a ring capture
  run_capture(2, 0, 0, 0, SNAPSHOT_SAMPLES, "full snapshot");
endtask

task automatic test_search();
  longint cycles;
  run_load(64'h5_0000, SNAPSHOT_SAMPLES);
  random_doppler_list();
  run_search(10, 3, 5, 1'b1, cycles);
  run_search(11, 1, 1, 1'b0, cycles);
  saturate_percent = 30;
  run_search(10, 15, 4, 1'b1, cycles);
  saturate_percent = 0;
  run_search(LOG2_MAX, 4, 2, 1'b1, cycles);
  run_search(12, 2, 63, 1'b1, cycles);
endtask

task automatic test_throughput();
  longint cycles;
  real    rate;
  run_load(64'h5_0000, SNAPSHOT_SAMPLES);
  random_doppler_list();
  run_search(LOG2_MAX, 4, 41, 1'b1, cycles);
  rate = real'(41 * 4 * FFT_MAX_POINTS) / real'(cycles);
  $display("tb_acq: 41 bins, %0d points, 4 blocks: ACQ_CYCLES %0d, %0.3f samples a cycle",
           FFT_MAX_POINTS, cycles, rate);
  if (rate < 1.8) fail($sformatf("search throughput %0.3f below 1.8", rate));
endtask

task automatic expect_bad(input int job_code, input string what);
  record_t final_record;
  record_t bin_list                    [$];
  int      frames_before = frames_seen;
  int      checks_before = slot_checks;
  cfg.job = acq_job_e'(job_code);
  pulse_start();
  wait_final(final_record, bin_list);
  if (job_code == JOB_SEARCH) begin
    check_empty_summary(final_record, STATUS_BAD, what);
  end else begin
    check_job_record(final_record, STATUS_BAD, job_code, 0, 0, what);
  end
  if (slot_checks != checks_before) fail($sformatf("%s: the slot was checked", what));
endtask

task automatic test_errors();
  record_t         final_record;
  record_t         bin_list     [$];
  byte_queue_t     got;
  byte_queue_t     expected;
  int              samples;
  longint unsigned first_before;

  // Settings out of range
  cfg = '0;
  for (int code = 5; code < 8; code++) begin
    cfg.length = 17'd100;
    expect_bad(code, $sformatf("job code %0d", code));
  end
  set_job(JOB_CAPTURE, 0);
  expect_bad(JOB_CAPTURE, "capture length 0");
  set_job(JOB_CAPTURE, SNAPSHOT_SAMPLES + 1);
  expect_bad(JOB_CAPTURE, "capture length past the snapshot");
  set_job(JOB_CAPTURE, 100, 0, 0, 0, 1);
  expect_bad(JOB_CAPTURE, "step 1");
  set_job(JOB_CAPTURE, 100, 0, 0, 0, 65535);
  expect_bad(JOB_CAPTURE, "step 65,535");
  set_job(JOB_CAPTURE, 100, 0, 0, 0, 1 << 24);
  expect_bad(JOB_CAPTURE, "step 2^24");
  set_job(JOB_OUT, 0);
  expect_bad(JOB_OUT, "snapshot out length 0");
  set_job(JOB_IN, SNAPSHOT_SAMPLES + 1);
  expect_bad(JOB_IN, "snapshot in length past the snapshot");
  cfg.size_log2 = 4'd9;
  cfg.blocks = 4'd1;
  cfg.doppler_bins = 6'd1;
  expect_bad(JOB_SEARCH, "search size 512");
  expect_bad(JOB_BUILD, "build size 512");
  cfg.size_log2 = 4'(LOG2_MAX + 1);
  expect_bad(JOB_SEARCH, "search size past the build");
  cfg.size_log2 = 4'd10;
  cfg.blocks = 4'd0;
  expect_bad(JOB_SEARCH, "no block");
  cfg.size_log2 = 4'(LOG2_MAX);
  cfg.blocks = 4'd5;
  expect_bad(JOB_SEARCH, "five blocks of the largest size");
  cfg.blocks = 4'd4;
  cfg.doppler_bins = 6'd0;
  expect_bad(JOB_SEARCH, "empty Doppler list");

  // Refused slot
  refuse_slot = 1'b1;
  cfg.doppler_bins = 6'd3;
  cfg.job = acq_job_e'(JOB_SEARCH);
  pulse_start();
  wait_final(final_record, bin_list);
  check_empty_summary(final_record, STATUS_REFUSED, "refused search");
  cfg.job = acq_job_e'(JOB_BUILD);
  pulse_start();
  wait_final(final_record, bin_list);
  check_job_record(final_record, STATUS_REFUSED, JOB_BUILD, 0, 0, "refused build");
  refuse_slot   = 1'b0;

  // Spectrum build, then one aborted by a restart
  cfg.size_log2 = 4'd12;
  pulse_start();
  wait_final(final_record, bin_list);
  check_job_record(final_record, STATUS_DONE, JOB_BUILD, 0, 0, "build");
  pulse_start();
  idle(500);
  pulse_restart();
  wait_final(final_record, bin_list);
  check_job_record(final_record, STATUS_TIMEBASE, JOB_BUILD, 0, 0, "build at a restart");

  // Start while busy is ignored, abort mid-capture keeps the stored samples
  set_job(JOB_CAPTURE, SNAPSHOT_SAMPLES - 1, 1, 0, 0, 0);
  pulse_start();
  idle(3000);
  @(posedge clk);
  start <= 1'b1;
  @(posedge clk);
  start <= 1'b0;
  idle(20000);
  pulse_abort();
  wait_final(final_record, bin_list);
  samples = final_record[80:64];
  check_job_record(final_record, STATUS_ABORTED, JOB_CAPTURE, 1, samples, "aborted capture");
  if (samples == 0 || samples >= SNAPSHOT_SAMPLES - 1) begin
    fail($sformatf("aborted capture stored %0d", samples));
  end
  expected = expected_capture(1, 0, 0, 0, samples, final_record[231:168]);
  while (expected.size() % 8 != 0) expected.push_back(8'd0);
  read_snapshot(expected.size(), got);
  compare_samples(got, expected, "aborted capture");

  // Restart mid raw capture with decimation
  set_job(JOB_CAPTURE, SNAPSHOT_SAMPLES / 2, 3, 0, 32'h0800_0000, 100000);
  pulse_start();
  idle(9000);
  pulse_restart();
  wait_final(final_record, bin_list);
  samples = final_record[80:64];
  check_job_record(final_record, STATUS_TIMEBASE, JOB_CAPTURE, 0, samples, "capture at a restart");
  expected = expected_capture(3, 0, 32'h0800_0000, 100000, samples, final_record[231:168]);
  while (expected.size() % 8 != 0) expected.push_back(8'd0);
  read_snapshot(expected.size(), got);
  compare_samples(got, expected, "capture at a restart");

  // Abort before the first sample leaves the first count
  first_before   = status.first_count;
  word_period[1] = 0;
  set_job(JOB_CAPTURE, 100, 1, 0, 0, 0);
  pulse_start();
  idle(400);
  pulse_abort();
  wait_final(final_record, bin_list);
  check_job_record(final_record, STATUS_ABORTED, JOB_CAPTURE, 1, 0, "abort before a sample");
  if (status.first_count !== first_before) fail("abort before a sample changed the first count");
  word_period[1] = 13;

  // Start and abort together while idle start a job
  set_job(JOB_CAPTURE, 64, 0, 0, 0, 0);
  @(posedge clk);
  start <= 1'b1;
  abort_job <= 1'b1;
  @(posedge clk);
  start <= 1'b0;
  abort_job <= 1'b0;
  expected_job = (expected_job + 1) % 256;
  wait_final(final_record, bin_list);
  check_job_record(final_record, STATUS_DONE, JOB_CAPTURE, 0, 64, "start with abort");

  // Abort mid-search
  run_load(64'h3_0000, 8192);
  random_doppler_list();
  cfg.job = acq_job_e'(JOB_SEARCH);
  cfg.size_log2 = 4'd10;
  cfg.blocks = 4'd4;
  cfg.doppler_bins = 6'd20;
  cfg.bin_records = 1'b1;
  pulse_start();
  idle(9000);
  pulse_abort();
  wait_final(final_record, bin_list);
  check_empty_summary(final_record, STATUS_ABORTED, "aborted search");
  if (bin_list.size() == 0 || bin_list.size() >= 20)
    fail($sformatf("%0d bin records", bin_list.size()));

  // Abort mid snapshot out
  set_job(JOB_OUT, 8192);
  snapshot_queue = {};
  ready_percent  = 5;
  pulse_start();
  idle(2000);
  pulse_abort();
  wait_final(final_record, bin_list);
  ready_percent = 70;
  samples = final_record[80:64];
  check_job_record(final_record, STATUS_ABORTED, JOB_OUT, 0, samples, "aborted snapshot out");
  if (samples != 256 * snapshot_queue.size() || samples >= 8192) begin
    fail($sformatf("aborted snapshot out: %0d samples, %0d records", samples, snapshot_queue.size()
         ));
  end

  // Restart during a snapshot load
  set_job(JOB_IN, SNAPSHOT_SAMPLES / 2);
  cfg.address = 40'h8_0000;
  pulse_start();
  idle(200);
  pulse_restart();
  wait_final(final_record, bin_list);
  if (final_record[23:16] !== STATUS_TIMEBASE) fail("snapshot in at a restart");
  while (load_busy) @(posedge clk);
endtask

task automatic test_reset();
  record_t final_record;
  record_t bin_list[$];

  // Reset in mid-capture and mid-search, then ordinary jobs
  set_job(JOB_CAPTURE, SNAPSHOT_SAMPLES / 2, 0, 0, 32'h1000_0000, 90000);
  pulse_start();
  idle(5000);
  reset_dut();
  if (status !== '0) fail("status after a reset in mid-capture");
  idle(20);
  if (acq_queue.size() != 0) fail("record after a reset");
  run_capture(0, 0, 32'h1000_0000, 90000, 3000, "capture after a reset");

  run_load(64'h1_0000, 8192);
  random_doppler_list();
  cfg.job = acq_job_e'(JOB_SEARCH);
  cfg.size_log2 = 4'd11;
  cfg.blocks = 4'd2;
  cfg.doppler_bins = 6'd30;
  pulse_start();
  idle(6000);
  reset_dut();
  if (status !== '0) fail("status after a reset in mid-search");
  idle(20);
  if (frames.valid) fail("frames after a reset");
  run_load(64'h1_0000, 8192);
  begin
    longint cycles;
    run_search(11, 2, 3, 1'b1, cycles);
  end
endtask

`include "tb_acq_abort.svh"

// ============================================================================
// Sequence
// ============================================================================

initial begin
  string test_name;
  if (!$value$plusargs("test=%s", test_name)) test_name = "all";
  cfg = '0;
  doppler_list = '0;
  reset_dut();

  case (test_name)
    "capture":    test_capture();
    "decim":      test_decim();
    "overrun":    test_overrun();
    "snapshot":   test_snapshot();
    "search":     test_search();
    "errors":     test_errors();
    "reset":      test_reset();
    "throughput": test_throughput();
    "search_abort": test_search_abort();
    "all": begin
      test_capture();
      test_decim();
      test_snapshot();
      test_search();
      test_errors();
      test_reset();
    end
    default:      fail($sformatf("unknown test %s", test_name));
  endcase

  idle(20);
  if (errors == 0) begin
    $display("tb_acq PASS (%s)", test_name);
    $finish;
  end else begin
    $fatal(1, "tb_acq FAIL (%s): %0d errors", test_name, errors);
  end
end
