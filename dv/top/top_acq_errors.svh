// ============================================================================
// top_acq_errors.svh : settings checks, refused slots, start and abort
// ============================================================================

// A job that must end with `status`, compared record by record
task automatic acq_expect(input logic [31:0] ctrl, input int status, input string label);
  acq_outcome_t outcome;

  acq_run(ctrl, label, 200000, outcome);
  if (outcome.ok && outcome.status != status) begin
    fail($sformatf("%s: status %0d, want %0d", label, outcome.status, status));
  end
endtask

// Starts `ctrl`, lets it run `cycles`, writes ABORT and settles the job
task automatic acq_abort_after(input logic [31:0] ctrl, input longint unsigned cycles,
                               input string label, output acq_outcome_t outcome);
  record_t records[$];

  outcome = '{default: 0};
  acq_write(REG_ACQ_CTRL, ctrl | (32'(1) << ACQ_START));
  wait_core(cycles);
  acq_write(REG_ACQ_CTRL, ctrl | (32'(1) << ACQ_ABORT));
  acq_wait_final(kgm_acq_job_number(), 400000, records, outcome.ok);
  if (!outcome.ok) return;
  acq_settle(label, records, 1'b0, outcome);
  $display("tb_top: %s: %s", label, acq_record_text(outcome.final_record));
endtask

task automatic acq_build(input logic [31:0] code[8], input int log2, input int slot,
                         input string label);
  acq_outcome_t outcome;

  acq_code(code);
  acq_write(REG_ACQ_SIZE, {10'd0, 6'd1, 4'd0, 4'd1, 4'd0, 4'(log2)});
  acq_write(REG_ACQ_CACHE, 32'(slot));
  acq_run(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), label, 20 * (1 << log2) + 20000, outcome);
endtask

// Register reads after the job, against the model's copy
task automatic acq_check_registers(input string label);
  logic [15:0] addresses[8] = '{
      REG_ACQ_CTRL,
      REG_ACQ_SIZE,
      REG_ACQ_MIXER,
      REG_ACQ_DECIM,
      REG_ACQ_LENGTH,
      REG_ACQ_CACHE,
      REG_ACQ_WINDOW,
      REG_DOPPLER_INDEX
  };
  logic [31:0] data;

  foreach (addresses[a]) begin
    u_axil.read(addresses[a], data);
    if (data !== kgm_acq_read(32'(addresses[a]))) begin
      fail($sformatf(
           "%s: register 0x%04h reads 0x%08h, model 0x%08h",
           label,
           addresses[a],
           data,
           kgm_acq_read(
               32'(addresses[a])
           )
           ));
    end
  end
endtask

task automatic test_acq_errors();
  acq_sat_t sat;
  acq_sat_t long_sat;
  logic [31:0] short_code[8];
  acq_outcome_t outcome;
  record_t records[$];
  logic [31:0] data;
  logic [31:0] words[$];
  int max_log2 = $clog2(FFT_MAX_POINTS);
  int unsigned snapshot_size = 4 * FFT_MAX_POINTS;
  int unsigned job_number;

  kgm_sig_init(random_bits());
  acq_add_sat(L1_IF_HZ, 1000.0, 0.0, GPS_L1_HZ, 1.023e6, acq_ca_code(), 45.0, 0, sat);
  long_sat = sat;
  acq_code_words(acq_g1_code(), short_code);
  choose_sample_settings();
  acq_test_start();
  u_axil.read(REG_BUILD, data);
  if (data[19:16] != 4'(max_log2)) fail($sformatf("BUILD reads 0x%08h", data));

  // ==========================================================================
  // Settings checks, in the order of the table
  // ==========================================================================

  acq_settings(10, 1, 1, 32'h0, 32'h0, 0, 0, 0);
  for (int job = 5; job < 8; job++) begin
    acq_expect(acq_ctrl(job, 0, 1'b0, 1'b0), KGA_STATUS_BAD_SETTING, $sformatf("job code %0d", job
               ));
  end
  acq_expect(acq_ctrl(KGA_JOB_CAPTURE, 0, 1'b0, 1'b0), KGA_STATUS_BAD_SETTING,
             "capture of length 0");
  acq_write(REG_ACQ_LENGTH, snapshot_size + 1);
  acq_expect(acq_ctrl(KGA_JOB_SNAPSHOT_OUT, 0, 1'b0, 1'b0), KGA_STATUS_BAD_SETTING,
             "snapshot to memory past the snapshot");
  acq_expect(acq_ctrl(KGA_JOB_SNAPSHOT_IN, 0, 1'b0, 1'b0), KGA_STATUS_BAD_SETTING,
             "snapshot from memory past the snapshot");
  acq_write(REG_ACQ_LENGTH, 1024);
  acq_write(REG_ACQ_DECIM, 32'h0000_FFFF);
  acq_expect(acq_ctrl(KGA_JOB_CAPTURE, 1, 1'b0, 1'b0), KGA_STATUS_BAD_SETTING,
             "capture with ACQ_DECIM below 2^16");
  acq_write(REG_ACQ_DECIM, 32'h0100_0000);
  acq_expect(acq_ctrl(KGA_JOB_CAPTURE, ACQ_SOURCE_RAW, 1'b1, 1'b0), KGA_STATUS_BAD_SETTING,
             "capture with ACQ_DECIM of 2^24");

  acq_settings(9, 1, 1, 32'h0, 32'h0, 1024, 15, 0);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_BAD_SETTING,
             "search of 512 points in a slot that does not exist");
  acq_settings(max_log2 + 1, 1, 1, 32'h0, 32'h0, 1024, 0, 0);
  acq_expect(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), KGA_STATUS_BAD_SETTING,
             "spectrum build above FFT_MAX_POINTS");
  acq_settings(max_log2, 0, 1, 32'h0, 32'h0, 1024, 0, 0);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_BAD_SETTING, "search of 0 blocks");
  acq_settings(max_log2, 5, 1, 32'h0, 32'h0, 1024, 0, 0);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_BAD_SETTING,
             "search of 5 blocks of FFT_MAX_POINTS");
  acq_settings(10, 4, 0, 32'h0, 32'h0, 1024, 0, 0);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_BAD_SETTING,
             "search with an empty Doppler list");

  // ==========================================================================
  // Cache slots
  // ==========================================================================

  acq_settings(10, 4, 2, 32'h0, 32'h0, 1024, 0, 4);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_SLOT_REFUSED,
             "search of a slot never built");
  acq_settings(max_log2, 1, 1, 32'h0, 32'h0, 1024, 2, 0);
  acq_code(sat.code);
  acq_expect(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), KGA_STATUS_SLOT_REFUSED,
             "spectrum build of a slot that does not exist");
  long_sat.code[1] = {8'd0, 8'd2, 2'd0, 14'd1023};
  acq_code(long_sat.code);
  acq_write(REG_ACQ_SIZE, 32'd11);
  acq_write(REG_ACQ_CACHE, 32'd0);
  acq_expect(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), KGA_STATUS_SLOT_REFUSED,
             "spectrum build of 2,046 chips in 2,048 points");
  long_sat.code = sat.code;
  long_sat.code[0][6:5] = 2'd3;
  acq_code(long_sat.code);
  acq_expect(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), KGA_STATUS_SLOT_REFUSED,
             "spectrum build with modulation 3");

  // Slots 0 and 1 of 1,024 points, then slot 0 of 2,048 over both
  acq_build(short_code, 10, 0, "build of slot 0 at 1,024 points");
  acq_build(short_code, 10, 1, "build of slot 1 at 1,024 points");
  acq_build(short_code, 10, 3, "build of slot 3 at 1,024 points");
  acq_load_random_snapshot(snapshot_size, "random snapshot");
  words = '{32'h0, 32'h0100_0000};
  acq_doppler_list(words);
  acq_settings(10, 2, 2, 32'h0, 32'h0, 8192, 1, 4);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_DONE, "search of slot 1");
  acq_build(sat.code, 11, 0, "build of slot 0 at 2,048 points");
  acq_settings(10, 2, 2, 32'h0, 32'h0, 8192, 1, 4);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_SLOT_REFUSED,
             "search of slot 1 after an overlapping build");
  acq_settings(10, 2, 2, 32'h0, 32'h0, 8192, 3, 4);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b0), KGA_STATUS_DONE,
             "search of slot 3, which the build did not overlap");
  acq_settings(10, 2, 2, 32'h0, 32'h0, 8192, 0, 4);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_SLOT_REFUSED,
             "search of 1,024 points in a slot built for 2,048");
  acq_settings(11, 2, 2, 32'h0, 32'h0, 8192, 0, 4);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), KGA_STATUS_DONE,
             "search of 2,048 points in slot 0");
  acq_check_registers("after the slot checks");

  // ==========================================================================
  // Start while busy, writes while busy, abort
  // ==========================================================================

  acq_build(sat.code, max_log2, 1, "build of slot 1 at FFT_MAX_POINTS");
  words.delete();
  for (int d = 0; d < 12; d++) words.push_back($urandom);
  acq_doppler_list(words);
  acq_settings(max_log2, 2, 12, 32'h0, 32'h0, 8192, 1, 8);

  // An ABORT while idle is ignored.
  job_number = kgm_acq_job_number();
  acq_write(REG_ACQ_CTRL, 32'(1) << ACQ_ABORT);
  wait_core(200);
  u_axil.read(REG_ACQ_STATUS, data);
  if (data[0] !== 1'b0 || data[15:8] !== 8'(job_number))
    fail($sformatf("ACQ_STATUS 0x%08h after an ABORT while idle", data));

  // START with ABORT while idle starts a search. A second START, a settings
  // write and a Doppler write while it runs are ignored, and an ABORT ends
  // it after whole bins.
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | 32'h3);
  wait_core(1000);
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_CAPTURE, 2, 1'b0, 1'b0) | 32'h1);
  acq_write(REG_ACQ_LENGTH, 32'd77);
  acq_write(REG_ACQ_SIZE, 32'h0);
  acq_write(REG_DOPPLER_DATA, 32'h1234_5678);
  u_axil.read(REG_ACQ_STATUS, data);
  if (data[0] !== 1'b1 || data[15:8] !== 8'(job_number + 1))
    fail($sformatf("ACQ_STATUS 0x%08h during the search", data));
  u_axil.read_expect(REG_ACQ_LENGTH, 32'd8192);
  wait_core(3 * FFT_MAX_POINTS);
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | 32'h2);
  acq_wait_final(kgm_acq_job_number(), 400000, records, outcome.ok);
  if (outcome.ok) begin
    acq_settle("search aborted after whole bins", records, 1'b0, outcome);
    $display("tb_top: search aborted after %0d bin records: %s", outcome.bin_count,
             acq_record_text(outcome.final_record));
    if (outcome.status != KGA_STATUS_ABORTED) fail("the search was not aborted");
  end
  acq_check_registers("after the aborted search");

  // Abort of a spectrum build leaves its slot empty.
  acq_code(sat.code);
  acq_write(REG_ACQ_SIZE, {10'd0, 6'd2, 4'd0, 4'd2, 4'd0, 4'(max_log2)});
  acq_abort_after(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), 200, "build aborted", outcome);
  acq_expect(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1),
             outcome.status == KGA_STATUS_ABORTED ? KGA_STATUS_SLOT_REFUSED : KGA_STATUS_DONE,
             "search of the slot of the aborted build");

  // Abort of a snapshot transfer after whole records
  acq_write(REG_ACQ_LENGTH, snapshot_size);
  acq_abort_after(acq_ctrl(KGA_JOB_SNAPSHOT_OUT, 0, 1'b0, 1'b0), 3000, "snapshot to memory aborted",
                  outcome);

  // Abort of a ring capture part way
  acq_write(REG_ACQ_DECIM, 32'h0001_0000);
  acq_write(REG_ACQ_MIXER, 32'h0);
  acq_write(REG_ACQ_LENGTH, 16384);
  acq_abort_after(acq_ctrl(KGA_JOB_CAPTURE, 2, 1'b0, 1'b0), 60000, "ring capture aborted", outcome);
  acq_snapshot_out(16384, "snapshot after the aborted capture");
  acq_check_registers("after the aborted capture");

  // A read error ends a snapshot load with LOAD_ERROR, and the beats before
  // the failing burst stay written.
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  acq_load_random_snapshot(8192, "snapshot load with a read error", 100 + $urandom_range(300));
  u_axil.read(REG_LOAD_STATUS, data);
  if (!data[LOAD_STATUS_ERROR]) fail($sformatf("LOAD_STATUS 0x%08h after a read error", data));
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_LOAD_ERROR, 32'(1) << INT_LOAD_ERROR);
  u_axil.write(REG_LOAD_STATUS, 32'(1) << LOAD_STATUS_ERROR);
  acq_snapshot_out(8192, "snapshot after the failed load");

  acq_test_end();
endtask
