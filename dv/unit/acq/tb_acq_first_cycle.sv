// ============================================================================
// tb_acq_first_cycle.sv : engine requests in the first cycle after reset
// ============================================================================

module tb_acq_first_cycle #(
    parameter int     FFT_MAX_POINTS = 16384,
    parameter longint WATCHDOG       = 4000000
);
  import kg_pkg::*;

  `include "tb_acq_ref.svh"

  localparam int SNAPSHOT_SAMPLES = 4 * FFT_MAX_POINTS;
  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int RAW_SPACING = 7;
  localparam int ERRORS_SHOWN = 30;
  localparam int QUIET_CYCLES = 300;

  localparam logic [7:0] STATUS_DONE = 8'd0;
  localparam logic [7:0] STATUS_TIMEBASE = 8'd1;
  localparam logic [7:0] STATUS_ABORTED = 8'd2;
  localparam logic [7:0] STATUS_SATURATED = 8'd3;

  localparam int JOB_CAPTURE = 0;
  localparam int JOB_SEARCH = 1;
  localparam int JOB_BUILD = 2;
  localparam int JOB_OUT = 3;
  localparam int JOB_IN = 4;

  typedef logic [RECORD_BITS-1:0] record_t;
  typedef logic [7:0] byte_queue_t[$];

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_acq_first_cycle: watchdog, %0d cycles", cycle);
  end

  function automatic void fail(input string text);
    errors++;
    if (errors <= ERRORS_SHOWN) $error("cycle %0d: %s", cycle, text);
  endfunction

  kg_if_timebase timebase ();
  kg_if_ring_read ring ();
  kg_if_ring_status ring_status ();
  kg_if_raw_sample raw ();
  kg_if_record #(.BEATS(SNAPSHOT_BEATS)) snapshot_records ();
  kg_if_record #(.BEATS(RECORD_BEATS)) acq_records ();
  kg_if_codemem codemem ();

  acq_cfg_t                                 cfg;
  logic                                     start = 1'b0;
  logic                                     abort_job = 1'b0;
  logic                                     restart = 1'b0;
  logic        [DOPPLER_BINS_MAX-1:0][31:0] doppler_list;
  acq_status_t                              status;
  logic                                     job_done;
  logic                                     snapshot_load_valid;
  logic                                     snapshot_load_ready;
  logic        [                12:0]       snapshot_load_word;
  logic        [          BEAT_W-1:0]       snapshot_load_data;
  logic                                     load_start;
  load_cfg_t                                load_cfg;
  logic                                     load_busy;
  logic                                     load_error = 1'b0;

  kg_acq #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .start              (start),
      .abort_job          (abort_job),
      .doppler_list       (doppler_list),
      .status             (status),
      .job_done           (job_done),
      .timebase           (timebase),
      .ring               (ring),
      .ring_status        (ring_status),
      .raw                (raw),
      .snapshot_load_valid(snapshot_load_valid),
      .snapshot_load_ready(snapshot_load_ready),
      .snapshot_load_word (snapshot_load_word),
      .snapshot_load_data (snapshot_load_data),
      .load_start         (load_start),
      .load_cfg           (load_cfg),
      .load_busy          (load_busy),
      .load_error         (load_error),
      .snapshot_records   (snapshot_records),
      .acq_records        (acq_records),
      .codemem            (codemem)
  );

  // ==========================================================================
  // Raw samples
  // ==========================================================================

  // One sample every RAW_SPACING cycles. The sample is valid in the cycle
  // after an edge that found raw_timer at zero.
  longint unsigned raw_count = 64'd7000;
  int              raw_timer = 0;

  assign timebase.restart          = restart;
  assign timebase.open             = 1'b1;
  assign timebase.first_count      = '0;
  assign timebase.count            = raw_count;
  assign ring.req_ready            = 1'b1;
  assign ring.rsp_valid            = 1'b0;
  assign ring.rsp_data             = '0;
  assign ring_status.valid         = '0;
  assign ring_status.newest        = '0;
  assign ring_status.writing_valid = '0;
  assign ring_status.writing       = '0;
  assign ring_status.complete      = '0;

  always @(posedge clk) begin
    raw.valid <= 1'b0;
    raw.first <= 1'b0;
    if (raw_timer == 0) begin
      logic [11:0] codes;
      codes = raw_codes(raw_count);
      raw.valid <= 1'b1;
      raw.count <= raw_count;
      raw.l1_i  <= codes[3:0];
      raw.l1_q  <= codes[7:4];
      raw.l5    <= codes[11:8];
      raw_count <= raw_count + 1;
      raw_timer <= RAW_SPACING - 1;
    end else begin
      raw_timer <= raw_timer - 1;
    end
  end

  // ==========================================================================
  // Code memory, DMA load and record sinks
  // ==========================================================================

  logic                 codemem_rsp_valid_q = 1'b0;
  logic [CODEMEM_W-1:0] codemem_rsp_q;

  assign codemem.req_ready = rst_n;
  assign codemem.rsp_valid = codemem_rsp_valid_q;
  assign codemem.rsp_rdata = codemem_rsp_q;

  always @(posedge clk) begin
    codemem_rsp_valid_q <= codemem.req_valid && codemem.req_ready && !codemem.req_write;
    for (int part = 0; part < 4; part++) begin
      codemem_rsp_q[32*part+:32] <= mix32({codemem.req_addr, 2'(part)});
    end
  end

  int              load_sent;
  int              load_words;
  longint unsigned load_address;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_busy           <= 1'b0;
      snapshot_load_valid <= 1'b0;
    end else if (!load_busy) begin
      if (load_start) begin
        load_busy <= 1'b1;
        load_address = load_cfg.address;
        load_words   = load_cfg.words;
        load_sent    = 0;
      end
    end else begin
      if (snapshot_load_valid && snapshot_load_ready) begin
        snapshot_load_valid <= 1'b0;
        load_sent = load_sent + 1;
      end
      if (load_sent == load_words) begin
        if (!snapshot_load_valid || snapshot_load_ready) load_busy <= 1'b0;
      end else if (!snapshot_load_valid || snapshot_load_ready) begin
        logic [127:0] beat;
        for (int b = 0; b < 16; b++) begin
          beat[8*b+:8] = memory_byte(load_address + longint'(16 * load_sent + b));
        end
        snapshot_load_valid <= 1'b1;
        snapshot_load_word  <= 13'(load_cfg.target_word + load_sent);
        snapshot_load_data  <= beat;
      end
    end
  end

  record_t                             acq_queue     [$];
  logic    [SNAPSHOT_BEATS*BEAT_W-1:0] snapshot_queue[$];

  always @(posedge clk) begin
    acq_records.ready      <= rst_n && ($urandom % 4) != 0;
    snapshot_records.ready <= rst_n && ($urandom % 4) != 0;
    if (rst_n && acq_records.valid && acq_records.ready) acq_queue.push_back(acq_records.data);
    if (rst_n && snapshot_records.valid && snapshot_records.ready) begin
      snapshot_queue.push_back(snapshot_records.data);
    end
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  // Ports are checked in every cycle of a reset and in the first cycle
  // after it, where the logic behind them is still clearing
  logic   rst_n_q = 1'b0;
  longint busy_count = 0;
  longint busy_measured = 0;
  int     done_pulses = 0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n || !rst_n_q) begin
      if (status !== '0 || job_done !== 1'b0) fail("status or done pulse while clearing");
      if (acq_records.valid !== 1'b0 || snapshot_records.valid !== 1'b0) begin
        fail("record offered while clearing");
      end
      if (snapshot_load_ready !== 1'b0 || load_start !== 1'b0 || codemem.req_valid !== 1'b0) begin
        fail("load or code memory port open while clearing");
      end
    end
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

  // ==========================================================================
  // Driving
  // ==========================================================================

  int              expected_job = 0;
  longint unsigned release_count;

  // Asserts the reset for the given number of cycles and releases it on an
  // edge that puts a raw sample in the first cycle after the release. The
  // requests are driven in that first cycle, and the count of its raw sample
  // is kept.
  task automatic reset_release(input int length, input bit with_start, input bit with_abort,
                               input bit with_restart);
    do @(posedge clk); while (raw_timer != length % RAW_SPACING);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    if (raw_timer != 0) fail("raw sample not aligned to the release");
    release_count = raw_count;
    rst_n     <= 1'b1;
    start     <= with_start;
    abort_job <= with_abort;
    restart   <= with_restart;
    acq_queue      = {};
    snapshot_queue = {};
    done_pulses    = 0;
    expected_job   = with_start ? 1 : 0;
    @(posedge clk);
    start     <= 1'b0;
    abort_job <= 1'b0;
    restart   <= 1'b0;
  endtask

  task automatic pulse_start();
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    expected_job = (expected_job + 1) % 256;
  endtask

  // Collects the records of one job up to its final record and checks the
  // registers once busy has cleared
  task automatic wait_final(output record_t final_record, output int bin_records);
    longint limit = cycle + WATCHDOG / 2;
    int     done_before = done_pulses;
    bit     found = 1'b0;
    bin_records  = 0;
    final_record = '0;
    while (!found) begin
      @(posedge clk);
      while (acq_queue.size() > 0 && !found) begin
        record_t item = acq_queue.pop_front();
        if (item[3:0] == 4'h8) begin
          bin_records++;
        end else begin
          final_record = item;
          found = 1'b1;
        end
      end
      if (cycle > limit) begin
        fail("no final record");
        return;
      end
    end
    while (status.busy) @(posedge clk);
    @(posedge clk);
    if (acq_queue.size() != 0) fail("record after the final record");
    if (done_pulses != done_before + 1)
      fail($sformatf("%0d done pulses", done_pulses - done_before));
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

  function automatic void check_job_record(input record_t item, input logic [7:0] status_code,
                                           input int job_code, input int samples,
                                           input string what);
    if (item[3:0] !== 4'hC || item[5:4] !== 2'd0 || item[23:16] !== status_code ||
        item[34:32] !== 3'(job_code) || item[80:64] !== 17'(samples)) begin
      fail($sformatf(
           "%s: kind %0h status %0d job %0d samples %0d, expected status %0d job %0d samples %0d",
           what,
           item[3:0],
           item[23:16],
           item[34:32],
           item[80:64],
           status_code,
           job_code,
           samples
           ));
    end
  endfunction

  function automatic void set_capture(input int length, input bit raw_l5, input int unsigned mixer,
                                      input int unsigned step);
    cfg.job        = acq_job_e'(JOB_CAPTURE);
    cfg.length     = 17'(length);
    cfg.source     = 2'd3;
    cfg.raw_l5     = raw_l5;
    cfg.mixer      = mixer;
    cfg.decimation = step;
  endfunction

  // Reads snapshot samples 0 to length - 1 back through the snapshot ring
  task automatic read_snapshot(input int length, output byte_queue_t samples);
    record_t final_record;
    int      bin_records;
    int      records = (length + 255) / 256;
    cfg.job    = acq_job_e'(JOB_OUT);
    cfg.length = 17'(length);
    snapshot_queue = {};
    pulse_start();
    wait_final(final_record, bin_records);
    check_job_record(final_record, STATUS_DONE, JOB_OUT, length, "snapshot out");
    samples = {};
    if (snapshot_queue.size() != records) begin
      fail($sformatf("%0d snapshot records, expected %0d", snapshot_queue.size(), records));
      return;
    end
    for (int r = 0; r < records; r++) begin
      logic [SNAPSHOT_BEATS*BEAT_W-1:0] item = snapshot_queue.pop_front();
      for (int s = 0; s < 256 && 256 * r + s < length; s++) samples.push_back(item[8*s+:8]);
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

  // Expected raw capture from its first count, by the unit's reference
  function automatic byte_queue_t expected_raw(input bit raw_l5, input int unsigned mixer,
                                               input int unsigned step, input int count,
                                               input longint unsigned first_count);
    byte_queue_t result;
    int inputs = (step == 0) ? count : inputs_needed(step, count);
    int level_i[$];
    int level_q[$];
    for (int m = 0; m < inputs; m++) begin
      logic [11:0] codes = raw_codes(first_count + longint'(m));
      if (step == 0) result.push_back(raw_l5 ? {4'd0, codes[11:8]} : codes[7:0]);
      level_i.push_back(2 * int'(raw_l5 ? codes[11:8] : codes[3:0]) - 15);
      level_q.push_back(raw_l5 ? 0 : 2 * int'(codes[7:4]) - 15);
    end
    if (step != 0) decimate(level_i, level_q, mixer, step, 1'b1, count, result);
    return result;
  endfunction

  // Checks a raw capture started in the first cycle after a reset. The raw
  // sample of that cycle came with the START, so the capture begins with the
  // next one.
  task automatic check_raw_capture(input record_t final_record, input bit raw_l5,
                                   input int unsigned mixer, input int unsigned step,
                                   input int length, input string what);
    byte_queue_t got;
    byte_queue_t expected;
    check_job_record(final_record, STATUS_DONE, JOB_CAPTURE, length, what);
    if (final_record[231:168] !== 64'(release_count + 1)) begin
      fail($sformatf(
           "%s: first count %0d, expected %0d", what, final_record[231:168], release_count + 1));
    end
    expected = expected_raw(raw_l5, mixer, step, length, release_count + 1);
    while (expected.size() % 8 != 0) expected.push_back(8'd0);
    read_snapshot(expected.size(), got);
    compare_samples(got, expected, what);
  endtask

  // A long capture left running, so the next reset lands in mid-traffic
  task automatic capture_in_flight(input int cycles);
    set_capture(SNAPSHOT_SAMPLES / 2, 1'b0, 32'h0300_0000, 100000);
    pulse_start();
    repeat (cycles) @(posedge clk);
    if (!status.busy) fail("no capture running before the reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    record_t     final_record;
    int          bin_records;
    byte_queue_t got;
    byte_queue_t expected;

    cfg = '0;
    for (int entry = 0; entry < DOPPLER_BINS_MAX; entry++) begin
      doppler_list[entry] = 32'(entry * 32'h0010_0000);
    end
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // START of a raw capture in the first cycle after a reset in mid-capture
    capture_in_flight(3000);
    set_capture(300, 1'b0, 0, 0);
    reset_release(6, 1'b1, 1'b0, 1'b0);
    wait_final(final_record, bin_records);
    check_raw_capture(final_record, 1'b0, 0, 0, 300, "START after a 6-cycle reset");

    // START and ABORT together after a one-cycle reset start a job
    capture_in_flight(2000);
    set_capture(64, 1'b1, 32'h1234_5678, 327360);
    reset_release(1, 1'b1, 1'b1, 1'b0);
    wait_final(final_record, bin_records);
    check_raw_capture(final_record, 1'b1, 32'h1234_5678, 327360, 64,
                      "START and ABORT after a 1-cycle reset");

    // START after a two-cycle reset, decimating capture of the L1/E1/G1 pair
    capture_in_flight(1000);
    set_capture(200, 1'b0, 32'hF000_0001, 81840);
    reset_release(2, 1'b1, 1'b0, 1'b0);
    wait_final(final_record, bin_records);
    check_raw_capture(final_record, 1'b0, 32'hF000_0001, 81840, 200, "START after a 2-cycle reset");

    // ABORT alone on the idle engine is ignored
    capture_in_flight(1500);
    reset_release(1, 1'b0, 1'b1, 1'b0);
    repeat (QUIET_CYCLES) @(posedge clk);
    if (status.busy || status.job_number !== 8'd0 || acq_queue.size() != 0) begin
      fail("ABORT after a reset changed the engine");
    end
    set_capture(16, 1'b0, 0, 0);
    pulse_start();
    wait_final(final_record, bin_records);
    check_job_record(final_record, STATUS_DONE, JOB_CAPTURE, 16, "capture after an ignored ABORT");

    // START in the first cycle, ABORT or a restart in the next one
    set_capture(5000, 1'b0, 0, 0);
    reset_release(3, 1'b1, 1'b0, 1'b0);
    abort_job <= 1'b1;
    @(posedge clk);
    abort_job <= 1'b0;
    wait_final(final_record, bin_records);
    check_job_record(final_record, STATUS_ABORTED, JOB_CAPTURE, 0, "ABORT in the second cycle");
    if (final_record[231:168] !== '0) fail("aborted capture changed the first count");

    reset_release(1, 1'b1, 1'b0, 1'b0);
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    wait_final(final_record, bin_records);
    check_job_record(final_record, STATUS_TIMEBASE, JOB_CAPTURE, 0, "restart in the second cycle");

    // A restart in the first cycle finds the engine idle, and the START with it runs
    set_capture(100, 1'b0, 0, 0);
    reset_release(4, 1'b1, 1'b0, 1'b1);
    wait_final(final_record, bin_records);
    check_raw_capture(final_record, 1'b0, 0, 0, 100, "START with a restart");

    // Snapshot from memory started in the first cycle after a reset in mid
    // snapshot-out
    cfg.job    = acq_job_e'(JOB_OUT);
    cfg.length = 17'(SNAPSHOT_SAMPLES / 4);
    pulse_start();
    repeat (400) @(posedge clk);
    cfg.job     = acq_job_e'(JOB_IN);
    cfg.length  = 17'(FFT_MAX_POINTS);
    cfg.address = 40'h12_3400;
    reset_release(2, 1'b1, 1'b0, 1'b0);
    wait_final(final_record, bin_records);
    check_job_record(final_record, STATUS_DONE, JOB_IN, FFT_MAX_POINTS, "snapshot in");
    if (final_record[231:168] !== '0) fail("snapshot in left a first count");
    read_snapshot(4096, got);
    expected = {};
    for (int s = 0; s < 4096; s++) expected.push_back(memory_byte(40'h12_3400 + longint'(s)));
    compare_samples(got, expected, "snapshot loaded from the first cycle");

    // Spectrum build started in the first cycle, while the search path still
    // clears, then a search of its slot. Only kinds, statuses and counts are
    // checked here.
    cfg.size_log2  = 4'(LOG2_MAX);
    cfg.cache_slot = 4'd1;
    cfg.code       = '0;
    cfg.code[0]    = 32'h0000_0004;
    cfg.code[1]    = 32'h0001_03FF;
    cfg.job        = acq_job_e'(JOB_BUILD);
    reset_release(1, 1'b1, 1'b0, 1'b0);
    wait_final(final_record, bin_records);
    if (final_record[3:0] !== 4'hC || final_record[23:16] > STATUS_SATURATED) begin
      fail($sformatf(
           "build from the first cycle: kind %0h status %0d", final_record[3:0], final_record[23:16]
           ));
    end
    cfg.job          = acq_job_e'(JOB_SEARCH);
    cfg.blocks       = 4'd1;
    cfg.doppler_bins = 6'd2;
    cfg.bin_records  = 1'b1;
    pulse_start();
    wait_final(final_record, bin_records);
    if (final_record[3:0] !== 4'h9 || final_record[23:16] > STATUS_SATURATED || bin_records != 2)
    begin
      fail($sformatf(
           "search after the build: kind %0h status %0d, %0d bin records",
           final_record[3:0],
           final_record[23:16],
           bin_records
           ));
    end

    repeat (20) @(posedge clk);
    if (errors == 0) begin
      $display("tb_acq_first_cycle PASS");
      $finish;
    end else begin
      $fatal(1, "tb_acq_first_cycle FAIL: %0d errors", errors);
    end
  end

endmodule
