// ============================================================================
// top_acq_occupancy.svh : engine occupancy with acquisition on the L5 ring
// ============================================================================

localparam int OCCUPANCY_CAPTURE_SAMPLES = 16384;
localparam int OCCUPANCY_SEARCH_LOG2 = 12;
localparam int OCCUPANCY_SEARCH_BINS = 4;

bit acq_background_stop = 1'b0;
bit acq_background_done = 1'b0;
int unsigned acq_background_captures = 0;
int unsigned acq_background_searches = 0;
longint unsigned acq_capture_cycles = 0;

// Back-to-back direct captures of the L5/E5a ring, each followed by a
// search of it, from the moment every channel is active until told to stop
task automatic acq_background();
  acq_outcome_t outcome;
  logic [31:0] code[8];
  logic [31:0] words[$];
  logic [31:0] active;
  int points = 1 << OCCUPANCY_SEARCH_LOG2;

  do begin
    wait_core(1000);
    if (feed_running) u_axil.read(REG_ACTIVE_CHANNELS, active);
  end while (!feed_running || active[7:0] != 8'(NUM_CHANNELS));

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

  while (!acq_background_stop) begin
    acq_run(acq_ctrl(KGA_JOB_CAPTURE, 2, 1'b0, 1'b0), "L5/E5a capture", 1_000_000, outcome);
    if (!outcome.ok) break;
    acq_background_captures++;
    acq_capture_cycles += outcome.cycles;
    acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1), "search", 200_000, outcome);
    if (!outcome.ok) break;
    acq_background_searches++;
  end
  acq_background_done = 1'b1;
endtask

task automatic test_acq_occupancy();
  // The model keeps every sub-band sample from the start, because the ring
  // block a capture starts with can be older than the capture's start.
  acq_feed = 1'b1;
  fork
    acq_background();
  join_none
  test_occupancy(OCCUPANCY_ADC_SAMPLES);

  acq_background_stop = 1'b1;
  wait (acq_background_done);
  acq_checks_end();
  $display(
      "tb_top: acquisition ran %0d L5/E5a captures of %0d samples (%0d cycles in all) and %0d searches while the channels ran",
      acq_background_captures, OCCUPANCY_CAPTURE_SAMPLES, acq_capture_cycles,
      acq_background_searches);
  if (acq_background_captures < 3) fail("fewer than three captures ran during the measurement");
endtask
