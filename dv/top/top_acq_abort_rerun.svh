// ============================================================================
// top_acq_abort_rerun.svh : searches aborted in flight, then run again
// ============================================================================

localparam int ABORT_LOG2 = 12;
localparam int ABORT_BLOCKS = 2;
localparam int ABORT_BINS = 6;
localparam int ABORT_SLOT = 0;
localparam int SHORT_LOG2 = 10;
localparam int SHORT_BLOCKS = 3;
localparam int SHORT_SLOT = 4;
localparam int ABORT_WINDOW = 6;
localparam int ABORT_WRITE_SLACK = 16;

typedef struct {
  real   frames;
  bit    short_rerun;
  bit    may_end;
  string what;
} abort_case_t;

// Settings of the long search or of the short one that runs after it
task automatic abort_settings(input bit short_search);
  if (short_search)
    acq_settings(SHORT_LOG2, SHORT_BLOCKS, ABORT_BINS, 32'h0, 32'h0, 0, SHORT_SLOT, 2);
  else
    acq_settings(ABORT_LOG2, ABORT_BLOCKS, ABORT_BINS, 32'h0, 32'h0, 0, ABORT_SLOT, ABORT_WINDOW);
endtask

// Aborts a search `frames` frame times after its start and checks what it
// wrote: whole bins only, and a summary with status ABORTED and no values.
task automatic abort_search(input abort_case_t entry);
  int half = (1 << ABORT_LOG2) / 2;
  longint unsigned requested;
  longint unsigned aborted;
  longint unsigned elapsed;
  int unsigned bound;
  acq_outcome_t outcome;
  kg_pkg::ring_record_t rec;
  record_t records[$];
  logic [31:0] interrupts;

  abort_settings(1'b0);
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_ACQ_DONE);
  requested = u_watchdog.cycles;
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | (32'(1) << ACQ_START));
  wait_core(longint'(entry.frames * real'(half)));
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | (32'(1) << ACQ_ABORT));
  aborted = u_watchdog.cycles;
  acq_wait_final(kgm_acq_job_number(), 400000, records, outcome.ok);
  if (!outcome.ok) return;
  acq_settle({entry.what, ", aborted"}, records, 1'b0, outcome);
  rec = as_record(outcome.final_record);

  // A bin is written only when its last frame had passed both transforms
  // before the abort, so no more bins than whole frame times allow.
  elapsed = aborted - requested + ABORT_WRITE_SLACK;
  bound = (elapsed / half > 1) ? int'((elapsed / half - 1) / ABORT_BLOCKS) : 0;
  $display("tb_top: %s: abort %0d cycles after the start, %0d bin records, at most %0d: %s",
           entry.what, aborted - requested, outcome.bin_count, bound, acq_record_text(
           outcome.final_record));
  // An abort as the job ends may leave the job's own status.
  if (entry.may_end && outcome.kind == KGA_KIND_SUMMARY &&
      outcome.status inside {KGA_STATUS_DONE, KGA_STATUS_SATURATED}) begin
    return;
  end
  if (outcome.kind != KGA_KIND_SUMMARY || outcome.status != KGA_STATUS_ABORTED) begin
    fail($sformatf(
         "%s: final record %s, an ABORTED summary expected",
         entry.what,
         acq_record_text(
             outcome.final_record
         )
         ));
  end
  if (rec.acq.doppler_index != 0 || rec.acq.code_phase != 0 || rec.acq.peak != 0 ||
      rec.acq.second_peak != 0 || rec.acq.noise_floor != 0 || rec.acq.exponent != 0) begin
    fail($sformatf("%s: aborted summary carries values", entry.what));
  end
  if (outcome.bin_count > bound) begin
    fail($sformatf(
         "%s: %0d bin records, but only %0d bins could finish before the abort",
         entry.what,
         outcome.bin_count,
         bound
         ));
  end
  foreach (records[k]) begin
    if (k < records.size() - 1 && acq_record_status(records[k]) == KGA_STATUS_ABORTED)
      fail($sformatf("%s: bin record with status ABORTED", entry.what));
  end
  u_axil.read(REG_INT_STATUS, interrupts);
  if (!interrupts[INT_ACQ_DONE]) fail($sformatf("%s: INT_STATUS.ACQ_DONE not raised", entry.what));
endtask

task automatic test_acq_abort_rerun();
  abort_case_t cases[$];
  acq_sat_t sat;
  logic [31:0] short_code[8];
  acq_outcome_t outcome;
  logic [31:0] words[$];
  int half = (1 << ABORT_LOG2) / 2;
  int frames = 1 + ABORT_BINS * ABORT_BLOCKS;

  kgm_sig_init(random_bits());
  acq_add_sat(L1_IF_HZ, 1000.0, 0.0, GPS_L1_HZ, 1.023e6, acq_ca_code(), 45.0, 0, sat);
  choose_sample_settings();
  acq_test_start();

  acq_load_random_snapshot(4 * FFT_MAX_POINTS, "random snapshot");
  acq_build(sat.code, ABORT_LOG2, ABORT_SLOT, "build of the long search's slot");
  acq_code_words(acq_g1_code(), short_code);
  acq_build(short_code, SHORT_LOG2, SHORT_SLOT, "build of the short search's slot");
  for (int d = 0; d < ABORT_BINS; d++) words.push_back($urandom);
  acq_doppler_list(words);

  // ==========================================================================
  // Reference runs
  // ==========================================================================

  abort_settings(1'b0);
  acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), "long search", 40 * frames * half, outcome);
  abort_settings(1'b1);
  acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), "short search", 40 * frames * half, outcome);

  // ==========================================================================
  // Aborts with frames in flight, each followed by a whole search
  // ==========================================================================

  cases.push_back('{0.3, 1'b0, 1'b0, "abort in the training frame"});
  cases.push_back('{1.5, 1'b0, 1'b0, "abort in the first block of bin 0"});
  cases.push_back('{real'(1 + ABORT_BLOCKS) + 0.1, 1'b1, 1'b0,
                  "abort as bin 0's last frame leaves the input"});
  cases.push_back('{real'(1 + 2 * ABORT_BLOCKS) + 0.6, 1'b0, 1'b0, "abort in bin 2"});
  cases.push_back('{real'(frames) - 0.5, 1'b1, 1'b0, "abort in the last frame"});
  cases.push_back('{real'(frames) + 0.4, 1'b0, 1'b1, "abort as the last frames run out"});
  foreach (cases[k]) begin
    abort_search(cases[k]);
    abort_settings(cases[k].short_rerun);
    acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), {cases[k].what, ", search after it"},
            40 * frames * half, outcome);
    if (outcome.ok && outcome.status != KGA_STATUS_DONE && outcome.status != KGA_STATUS_SATURATED)
      fail($sformatf("%s: the search after it ended with status %0d", cases[k].what, outcome.status
           ));
  end
  acq_check_registers("after the aborted searches");
  acq_test_end();
endtask
