// ============================================================================
// top_acq_search.svh : searches of synthesized satellites against the model
// ============================================================================

localparam real GPS_L1_HZ = 1575.42e6;
localparam real GLONASS_G1_HZ = 1602.0e6;
localparam real G1_CHANNEL_SPACING_HZ = 0.5625e6;
localparam real SEARCH_SPACING_HZ = 500.0;
localparam int SEARCH_WINDOW = 3;

typedef struct {
  int              log2;
  int              blocks;
  int              doppler_bins;
  int              window;
  logic [31:0]     decim;
  logic [31:0]     mixer;
  real             rate_hz;
  longint unsigned first;
} acq_search_plan_t;

int unsigned acq_cases_found = 0;
int unsigned acq_cases_run = 0;

// Builds the satellite's spectrum in `slot`, searches the snapshot with a
// Doppler list centred on zero and reports what it found.
task automatic acq_search_case(input acq_sat_t sat, input acq_search_plan_t plan, input int slot,
                               input bit bin_records, input string label);
  logic [31:0] words[$];
  acq_outcome_t outcome;
  kg_pkg::ring_record_t rec;
  real true_cell;
  real found_hz;
  int points = 1 << plan.log2;
  int middle = (plan.doppler_bins - 1) / 2;
  longint unsigned stream_cycles = longint'(plan.doppler_bins + 1) * plan.blocks * points;
  bit found;

  acq_code(sat.code);
  acq_settings(plan.log2, plan.blocks, plan.doppler_bins, plan.mixer, plan.decim, 0, slot,
               plan.window);
  acq_run(acq_ctrl(KGA_JOB_SPECTRUM, 0, 1'b0, 1'b0), {label, " build"}, 20 * points + 20000,
          outcome);
  if (!outcome.ok) return;

  for (int d = 0; d < plan.doppler_bins; d++) begin
    words.push_back(acq_frequency_word(real'(d - middle) * SEARCH_SPACING_HZ, plan.rate_hz));
  end
  acq_doppler_list(words);
  acq_run(acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, bin_records), {label, " search"}, stream_cycles + 40000,
          outcome);
  if (!outcome.ok) return;

  rec = as_record(outcome.final_record);
  true_cell = acq_true_cell(sat, plan.first, plan.decim, points);
  found_hz = real'(int'(rec.acq.doppler_index) - middle) * SEARCH_SPACING_HZ;
  found = acq_cell_distance(real'(rec.acq.code_phase), true_cell, points) <= 1.0 &&
      (found_hz - sat.doppler_hz <= SEARCH_SPACING_HZ) &&
      (sat.doppler_hz - found_hz <= SEARCH_SPACING_HZ);
  acq_cases_run++;
  if (found) acq_cases_found++;
  $display(
      "tb_top: %s at %0.1f dB-Hz: code position %0d against %0.1f, Doppler %0.0f Hz against %0.1f Hz, %s",
      label, sat.cn0_dbhz, rec.acq.code_phase, true_cell, found_hz, sat.doppler_hz,
      found ? "found" : "missed");
endtask

// Decimating capture of `blocks` blocks of 2^log2 samples per millisecond
task automatic acq_capture_ms(input int band, input acq_search_plan_t plan, input string label,
                              output longint unsigned first, output bit ok);
  acq_outcome_t outcome;
  int unsigned length = plan.blocks << plan.log2;
  longint unsigned adc = longint'(plan.blocks + 1) * 82_000 + 8 * BLOCK_SAMPLES *
      BAND_DECIMATION[band];

  acq_settings(plan.log2, plan.blocks, plan.doppler_bins, plan.mixer, plan.decim, length, 0,
               plan.window);
  acq_run(acq_ctrl(KGA_JOB_CAPTURE, band, 1'b0, 1'b0), label,
          adc * ADC_PERIOD_PS / CORE_PERIOD_PS + 20000, outcome);
  first = outcome.first;
  ok = outcome.ok && outcome.status == KGA_STATUS_DONE;
  if (outcome.ok && !ok) fail($sformatf("%s ended with status %0d", label, outcome.status));
endtask

// ============================================================================
// L1/E1: five GPS-like satellites, one capture, five searches
// ============================================================================

task automatic test_acq_search_l1();
  acq_sat_t sats[5];
  real cn0[5] = '{50.0, 47.0, 45.0, 44.0, 42.0};
  int unsigned selectors[$];
  acq_search_plan_t plan;
  int slots;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L1, 3.0);
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  foreach (sats[s]) begin
    acq_lfsr_t code;

    // Distinct C/A codes
    do begin
      code = acq_ca_code();
    end while (code.output2 inside {selectors});
    selectors.push_back(code.output2);
    acq_add_sat(L1_IF_HZ, uniform(-4500.0, 4500.0), uniform(-1.0, 1.0), GPS_L1_HZ, 1.023e6, code,
                cn0[s], 0, sats[s]);
  end
  choose_sample_settings();
  acq_test_start();

  plan.log2 = 12;
  plan.blocks = 2;
  plan.doppler_bins = 21;
  plan.window = SEARCH_WINDOW;
  plan.decim = acq_decimation(0, 1 << plan.log2, 1.0e-3);
  plan.mixer = 32'h0;
  plan.rate_hz = BAND_RATE_HZ[0] * 65536.0 / real'(plan.decim);
  acq_capture_ms(0, plan, "L1 capture", plan.first, ok);
  if (!ok) return;

  slots = 2 * FFT_MAX_POINTS >> plan.log2;
  foreach (sats[s]) begin
    acq_search_case(sats[s], plan, s % slots, s != 4, $sformatf("L1 satellite %0d", s));
  end
  $display("tb_top: %0d of %0d L1 satellites found", acq_cases_found, acq_cases_run);
  acq_test_end();
endtask

// ============================================================================
// G1: two satellites on different frequency channels, each moved to zero by
// the capture mixer
// ============================================================================

task automatic test_acq_search_g1();
  acq_sat_t sats[2];
  int channels[2];
  acq_search_plan_t plan;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L1, 3.0);
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  channels[0] = 1 + $urandom_range(2);
  channels[1] = 4 + $urandom_range(2);
  foreach (sats[s]) begin
    real carrier = G1_IF_HZ + G1_CHANNEL_SPACING_HZ * real'(channels[s]) - 1.6875e6;

    acq_add_sat(carrier, uniform(-3000.0, 3000.0), uniform(-1.0, 1.0), GLONASS_G1_HZ, 0.511e6,
                acq_g1_code(), 48.0 - 3.0 * s, 1, sats[s]);
  end
  choose_sample_settings();
  acq_test_start();

  plan.log2 = 10;
  plan.blocks = 2;
  plan.doppler_bins = 15;
  plan.window = 2;
  plan.decim = acq_decimation(1, 1 << plan.log2, 1.0e-3);
  plan.rate_hz = BAND_RATE_HZ[1] * 65536.0 / real'(plan.decim);
  foreach (sats[s]) begin
    real offset = G1_CHANNEL_SPACING_HZ * real'(channels[s]) - 1.6875e6;

    plan.mixer = acq_frequency_word(offset, BAND_RATE_HZ[1]);
    acq_capture_ms(1, plan, $sformatf("G1 capture, channel %0d", channels[s]), plan.first, ok);
    if (!ok) return;
    acq_search_case(sats[s], plan, s, 1'b1, $sformatf(
                    "G1 satellite %0d, channel %0d", s, channels[s]));
  end
  $display("tb_top: %0d of %0d G1 satellites found", acq_cases_found, acq_cases_run);
  acq_test_end();
endtask
