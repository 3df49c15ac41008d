// ============================================================================
// top_acq_handover.svh : a search result turned into a channel START
// ============================================================================

localparam int HANDOVER_CHANNEL = 5;
localparam int HANDOVER_DUMPS = 3;
localparam int HANDOVER_LEAD_BLOCKS = 3;
localparam real CA_PERIOD_S = 1.0e-3;

// Channel words of a C/A pilot in open loop from an acquisition result
function automatic channel_words_t handover_words(input acq_sat_t sat, input real doppler_hz);
  channel_words_t words;
  real chips_per_sample = 1.023e6 * (1.0 + doppler_hz / GPS_L1_HZ) / BAND_RATE_HZ[0];
  real cycles_per_sample = doppler_hz / BAND_RATE_HZ[0];

  foreach (words[w]) words[w] = 32'h0;
  words[CH_CTRL] = 32'h0000_0200;  // L1/E1, LFSR, BPSK, open loop, dumps on
  words[CH_CODE] = {8'd0, 8'd1, 2'd0, 14'(sat.length)};
  words[CH_SECONDARY] = {4'd0, 12'd0, 8'd1, 8'd1};
  words[CH_PILOT_LFSR1] = sat.code[2];
  words[CH_PILOT_INIT1] = sat.code[3];
  words[CH_PILOT_LFSR2] = sat.code[4];
  words[CH_PILOT_INIT2] = sat.code[5];
  for (int w = 0; w < 4; w++) words[CH_DATA_LFSR1+w] = words[CH_PILOT_LFSR1+w];
  words[CH_TAPS_EARLY] = {16'(-128), 16'(-512)};
  words[CH_TAPS_LATE] = {16'(512), 16'(128)};
  words[CH_START_CODE_RATE] = 32'(longint'($floor(chips_per_sample * 4294967296.0 + 0.5)));
  words[CH_START_CARRIER_RATE] = 32'(longint'($floor(cycles_per_sample * 4294967296.0 + 0.5)));
  return words;
endfunction

task automatic test_acq_handover();
  acq_sat_t sat;
  acq_search_plan_t plan;
  acq_outcome_t outcome;
  channel_words_t words;
  kg_pkg::ring_record_t rec;
  logic [127:0] zero_word[$];
  logic [31:0] doppler_words[$];
  longint unsigned peak_count;
  longint unsigned peak_index;
  longint unsigned start;
  longint unsigned period = longint'($floor(BAND_RATE_HZ[0] * CA_PERIOD_S + 0.5));
  real doppler_hz;
  real true_position;
  int middle;
  bit ok;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L1, 3.0);
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  acq_add_sat(L1_IF_HZ, uniform(-3000.0, 3000.0), uniform(-0.5, 0.5), GPS_L1_HZ, 1.023e6,
              acq_ca_code(), 48.0, 0, sat);
  choose_sample_settings();
  acq_test_start();

  // Code-memory word 0 holds the secondary chip of a length-1 code.
  zero_word.push_back(128'h0);
  acq_load_code(0, zero_word);

  // ==========================================================================
  // Search
  // ==========================================================================

  plan.log2 = 12;
  plan.blocks = 1;
  plan.doppler_bins = 13;
  plan.window = SEARCH_WINDOW;
  plan.decim = acq_decimation(0, 1 << plan.log2, CA_PERIOD_S);
  plan.mixer = 32'h0;
  plan.rate_hz = BAND_RATE_HZ[0] * 65536.0 / real'(plan.decim);
  acq_capture_ms(0, plan, "L1 capture", plan.first, ok);
  if (!ok) return;
  acq_search_case(sat, plan, 0, 1'b1, "handover satellite");
  rec = as_record(acq_ring[acq_ring_taken-1]);
  middle = (plan.doppler_bins - 1) / 2;
  doppler_hz = real'(int'(rec.acq.doppler_index) - middle) * SEARCH_SPACING_HZ;

  // ==========================================================================
  // Start of the channel at the code phase found
  // ==========================================================================

  // Code phase p lies at receiver count first + ceil(p D / 2^16) D_b, which
  // is sub-band sample first / D_b + ceil(p D / 2^16). Whole code periods
  // later put the start sample ahead of the ring.
  peak_index = (longint'(rec.acq.code_phase) * longint'(plan.decim) + ACQ_DECIM_ONE - 1) /
      ACQ_DECIM_ONE;
  peak_count = plan.first + peak_index * BAND_DECIMATION[0];
  start = plan.first / BAND_DECIMATION[0] + peak_index;
  while (start < feed_newest[0] + HANDOVER_LEAD_BLOCKS * BLOCK_SAMPLES) start += period;
  true_position = acq_true_cell(sat, plan.first, plan.decim, 1 << plan.log2);
  $display(
      "tb_top: search found code phase %0d (receiver count %0d) and %0.0f Hz, the satellite is at %0.1f and %0.1f Hz; START at sample %0d",
      rec.acq.code_phase, peak_count, doppler_hz, true_position, sat.doppler_hz, start);

  words = handover_words(sat, doppler_hz);
  fw_configure(HANDOVER_CHANNEL, words);
  fw_start(HANDOVER_CHANNEL, 0, start, 32'd0, 8'd1, BAND_MIN_CHIPS[0], words[CH_START_CODE_RATE]);
  wait_dumps(HANDOVER_CHANNEL, HANDOVER_DUMPS, band_cycles(
             0, (HANDOVER_DUMPS + 1) * period + start - feed_newest[0]), ok);
  if (ok) begin
    record_t dump = dump_of(HANDOVER_CHANNEL, HANDOVER_DUMPS - 1);

    $display("tb_top: dump of epoch %0d: prompt power %0.0f, early %0.0f, late %0.0f",
             HANDOVER_DUMPS - 1, tap_power(dump, 2), tap_power(dump, 1), tap_power(dump, 3));
  end
  check_dump_sequence(HANDOVER_CHANNEL, 1'b0);
  acq_test_end();
endtask
