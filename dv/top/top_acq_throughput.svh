// ============================================================================
// top_acq_throughput.svh : search throughput from ACQ_CYCLES
// ============================================================================

localparam int THROUGHPUT_LOG2 = 14;
localparam int THROUGHPUT_BLOCKS = 4;
localparam int THROUGHPUT_BINS = 41;
localparam real THROUGHPUT_TARGET = 1.8;

task automatic test_acq_throughput();
  acq_outcome_t outcome;
  acq_sat_t sat;
  logic [31:0] words[$];
  int points = 1 << THROUGHPUT_LOG2;
  longint unsigned samples = longint'(THROUGHPUT_BINS) * THROUGHPUT_BLOCKS * points;
  real rate;

  kgm_sig_init(random_bits());
  acq_add_sat(L1_IF_HZ, 0.0, 0.0, GPS_L1_HZ, 1.023e6, acq_ca_code(), 45.0, 0, sat);
  choose_sample_settings();
  acq_test_start();

  acq_load_random_snapshot(THROUGHPUT_BLOCKS * points, "snapshot from memory");
  acq_code(sat.code);
  acq_settings(THROUGHPUT_LOG2, THROUGHPUT_BLOCKS, THROUGHPUT_BINS, 32'h0, 32'h0, 0, 1,
               SEARCH_WINDOW);
  acq_run(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), "spectrum build", 20 * points + 20000,
          outcome);

  for (int d = 0; d < THROUGHPUT_BINS; d++) begin
    words.push_back(acq_frequency_word(real'(d - THROUGHPUT_BINS / 2) * SEARCH_SPACING_HZ, 16.384e6
                    ));
  end
  acq_doppler_list(words);
  acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), "41-bin search", samples + 100000, outcome);
  if (!outcome.ok) return;

  rate = real'(samples) / real'(outcome.cycles);
  $display(
      "tb_top: %0d bins x %0d blocks x %0d points = %0d samples in %0d cycles: %0.3f samples per cycle (target %0.1f), make test row top_acq_throughput",
      THROUGHPUT_BINS, THROUGHPUT_BLOCKS, points, samples, outcome.cycles, rate, THROUGHPUT_TARGET);
  if (rate < THROUGHPUT_TARGET) begin
    fail($sformatf("search throughput %0.3f samples per cycle, below %0.1f", rate, THROUGHPUT_TARGET
         ));
  end
  acq_test_end();
endtask
