// ============================================================================
// top_channel_bands.svh : channels on every sub-band against the model
// ============================================================================

localparam int SATELLITE_CHANNELS = 5;
localparam int SECONDARY_WORD_BASE = 32;
localparam real TAP_SIGNAL_MARGIN_DB = 6.0;

// ============================================================================
// Helpers
// ============================================================================

function automatic channel_words_t satellite_words(input int band, input int length,
                                                   input int modulation, input bit pilot_memory,
                                                   input bit data_memory);
  channel_words_t words;

  foreach (words[w]) words[w] = 32'h0;
  words[CH_CTRL] = {
    16'd0,
    6'd0,
    1'b1,  // DUMP_ENABLE
    2'd0,  // open loop
    2'(modulation),
    1'b1,  // DATA_ENABLE
    data_memory,
    pilot_memory,
    2'(band)
  };
  words[CH_CODE] = {8'd0, 8'd1, 2'd0, 14'(length)};
  words[CH_SECONDARY] = {4'd0, 12'(SECONDARY_WORD_BASE + 5), 8'd1, 8'd1};
  words[CH_SECONDARY_DATA] = SECONDARY_WORD_BASE + 5;
  words[CH_TAPS_EARLY] = {16'(-128), 16'(-512)};
  words[CH_TAPS_LATE] = {16'(512), 16'(128)};
  return words;
endfunction

function automatic void set_lfsr_words(input int sat, input int component, input int first_word,
                                       inout channel_words_t words);
  int unsigned feedback1;
  int unsigned output1;
  int unsigned init1;
  int unsigned feedback2;
  int unsigned output2;
  int unsigned init2;

  kgm_sig_sat_lfsr_get(sat, component, feedback1, output1, init1, feedback2, output2, init2);
  words[first_word]   = {2'd0, output1[13:0], 2'd0, feedback1[13:0]};
  words[first_word+1] = {18'd0, init1[13:0]};
  words[first_word+2] = {2'd0, output2[13:0], 2'd0, feedback2[13:0]};
  words[first_word+3] = {18'd0, init2[13:0]};
endfunction

function automatic void set_secondary(input int word, input int length, inout channel_words_t words,
                                      input bit data);
  if (data) begin
    words[CH_SECONDARY][15:8] = 8'(length);
    words[CH_SECONDARY_DATA]  = 32'(word);
  end else begin
    words[CH_SECONDARY][7:0]   = 8'(length);
    words[CH_SECONDARY][27:16] = 12'(word);
  end
endfunction

// Satellite code into the image
function automatic void put_code(input int sat, input int component, input int base,
                                 inout logic [127:0] image[$]);
  int length = kgm_sig_sat_length(sat, component);

  for (int chip = 0; chip < length; chip++) begin
    image[(base+chip)/128][(base+chip)%128] = kgm_sig_sat_chip(sat, component, chip) != 0;
  end
endfunction

// Satellite with random Doppler and delay
function automatic int add_satellite(input int path, input real carrier_hz, input real span_hz,
                                     input real rate_hz_s, input real rf_hz, input real chip_hz,
                                     input int length, input real cn0_dbhz, input int modulation);
  real doppler = uniform(-span_hz, span_hz);
  real delay = uniform(0.0, real'(length));

  return kgm_sig_add_sat(
      path, carrier_hz, doppler, rate_hz_s, rf_hz, chip_hz, delay, cn0_dbhz, modulation
  );
endfunction

// Prompt over very-early power
function automatic real prompt_margin_db(input int channel);
  real margin = 1.0e9;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];
    real ratio;

    if (record_kind(r) != KIND_DUMP || dump_flags(r).first || dump_flags(r).final_dump) continue;
    ratio = 10.0 * $log10((tap_power(r, 2) + 1.0) / (tap_power(r, 0) + 1.0));
    if (ratio < margin) margin = ratio;
  end
  return margin;
endfunction

// ============================================================================
// Test
// ============================================================================

task automatic test_channel_bands();
  int channels[SATELLITE_CHANNELS] = '{3, 17, 64, 100, 127};
  int bands[SATELLITE_CHANNELS] = '{0, 0, 0, 1, 2};
  int lengths[SATELLITE_CHANNELS] = '{1023, 1023, 1023, 511, 10230};
  int pilot_lengths[SATELLITE_CHANNELS] = '{1, 25, 4, 1, 20};
  int sats[SATELLITE_CHANNELS];
  logic [63:0] secondary[5];
  logic [127:0] image[$];
  channel_words_t words[SATELLITE_CHANNELS];
  int channel_list[$];
  real carrier;
  bit ok;
  int status;

  // ==========================================================================
  // Sky
  // ==========================================================================

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L1, 3.0);
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  foreach (secondary[k]) secondary[k] = random_bits();

  // GPS L1 C/A: BPSK, LFSR code on the data component only
  sats[0] = add_satellite(KGM_PATH_L1, L1_IF_HZ, 4000.0, -0.5, 1575.42e6, 1.023e6, 1023, 46.0,
                          KGM_MOD_BPSK);
  kgm_sig_sat_lfsr(sats[0], KGM_COMP_DATA, 10, 0, 0, 0, 0, 0, 0, 1023);
  kgm_sig_sat_data(sats[0], 20);

  // Galileo E1 style: CBOC, memory codes, 25-chip secondary on the pilot
  sats[1] = add_satellite(KGM_PATH_L1, L1_IF_HZ, 4000.0, 0.3, 1575.42e6, 1.023e6, 1023, 47.0,
                          KGM_MOD_CBOC);
  kgm_sig_sat_memory_code(sats[1], KGM_COMP_DATA, 1023);
  kgm_sig_sat_memory_code(sats[1], KGM_COMP_PILOT, 1023);
  kgm_sig_sat_secondary(sats[1], KGM_COMP_PILOT, 25, secondary[0] & 64'h1FF_FFFF, 0);
  kgm_sig_sat_data(sats[1], 1);

  // BOC(1,1): LFSR data with a 2-chip secondary, memory pilot with 4 chips
  sats[2] = add_satellite(KGM_PATH_L1, L1_IF_HZ, 4000.0, 0.0, 1575.42e6, 1.023e6, 1023, 46.0,
                          KGM_MOD_BOC11);
  kgm_sig_sat_lfsr(sats[2], KGM_COMP_DATA, 10, 0, 0, 0, 0, 0, 0, 1023);
  kgm_sig_sat_memory_code(sats[2], KGM_COMP_PILOT, 1023);
  kgm_sig_sat_secondary(sats[2], KGM_COMP_PILOT, 4, secondary[1] & 64'hF, 0);
  kgm_sig_sat_secondary(sats[2], KGM_COMP_DATA, 2, secondary[2] & 64'h3, 0);
  kgm_sig_sat_data(sats[2], 20);

  // GLONASS G1 on one of the frequency channels
  carrier = G1_IF_HZ + 0.5625e6 * real'($urandom_range(6)) - 1.6875e6;
  sats[3] =
      add_satellite(KGM_PATH_L1, carrier, 3000.0, 0.0, 1602.0e6, 0.511e6, 511, 46.0, KGM_MOD_BPSK);
  kgm_sig_sat_memory_code(sats[3], KGM_COMP_DATA, 511);
  kgm_sig_sat_data(sats[3], 10);

  // GPS L5: LFSR data and pilot with 10- and 20-chip secondaries
  sats[4] = add_satellite(KGM_PATH_L5, L5_IF_HZ, 4000.0, 0.8, 1176.45e6, 10.23e6, 10230, 48.0,
                          KGM_MOD_BPSK);
  kgm_sig_sat_lfsr(sats[4], KGM_COMP_DATA, 13, 0, 0, 0, 0, 0, 0, 10230);
  kgm_sig_sat_lfsr(sats[4], KGM_COMP_PILOT, 13, 0, 0, 0, 0, 0, 0, 10230);
  kgm_sig_sat_secondary(sats[4], KGM_COMP_PILOT, 20, secondary[3] & 64'hF_FFFF, 0);
  kgm_sig_sat_secondary(sats[4], KGM_COMP_DATA, 10, secondary[4] & 64'h3FF, 0);
  kgm_sig_sat_data(sats[4], 10);

  foreach (sats[k]) if (sats[k] < 0) fail($sformatf("satellite %0d refused by the model", k));

  choose_sample_settings();
  for (int band = 0; band < BANDS; band++) sample_settings.blank_enable[band] = 0;
  channel_test_start();

  // ==========================================================================
  // Code memory
  // ==========================================================================

  // Bits 0, 1024, 2048 and 3072 hold primary codes, words 32 to 36 the
  // secondary codes and word 37 stays zero.
  repeat (SECONDARY_WORD_BASE + 6) image.push_back('0);
  put_code(sats[1], KGM_COMP_DATA, 0, image);
  put_code(sats[1], KGM_COMP_PILOT, 1024, image);
  put_code(sats[2], KGM_COMP_PILOT, 2048, image);
  put_code(sats[3], KGM_COMP_DATA, 3072, image);
  image[SECONDARY_WORD_BASE]   = 128'(secondary[0] & 64'h1FF_FFFF);
  image[SECONDARY_WORD_BASE+1] = 128'(secondary[1] & 64'hF);
  image[SECONDARY_WORD_BASE+2] = 128'(secondary[2] & 64'h3);
  image[SECONDARY_WORD_BASE+3] = 128'(secondary[3] & 64'hF_FFFF);
  image[SECONDARY_WORD_BASE+4] = 128'(secondary[4] & 64'h3FF);
  fw_load_code(0, image);

  // ==========================================================================
  // Channels
  // ==========================================================================

  words[0] = satellite_words(0, 1023, MOD_BPSK, 1'b0, 1'b0);
  set_lfsr_words(sats[0], KGM_COMP_DATA, CH_PILOT_LFSR1, words[0]);
  set_lfsr_words(sats[0], KGM_COMP_DATA, CH_DATA_LFSR1, words[0]);

  words[1] = satellite_words(0, 1023, MOD_CBOC, 1'b1, 1'b1);
  words[1][CH_PILOT_BASE] = 1024;
  words[1][CH_DATA_BASE] = 0;
  set_secondary(SECONDARY_WORD_BASE, 25, words[1], 1'b0);

  words[2] = satellite_words(0, 1023, MOD_BOC11, 1'b1, 1'b0);
  words[2][CH_PILOT_BASE] = 2048;
  set_lfsr_words(sats[2], KGM_COMP_DATA, CH_DATA_LFSR1, words[2]);
  set_secondary(SECONDARY_WORD_BASE + 1, 4, words[2], 1'b0);
  set_secondary(SECONDARY_WORD_BASE + 2, 2, words[2], 1'b1);

  words[3] = satellite_words(1, 511, MOD_BPSK, 1'b1, 1'b1);
  words[3][CH_PILOT_BASE] = 3072;
  words[3][CH_DATA_BASE] = 3072;

  words[4] = satellite_words(2, 10230, MOD_BPSK, 1'b0, 1'b0);
  set_lfsr_words(sats[4], KGM_COMP_PILOT, CH_PILOT_LFSR1, words[4]);
  set_lfsr_words(sats[4], KGM_COMP_DATA, CH_DATA_LFSR1, words[4]);
  set_secondary(SECONDARY_WORD_BASE + 3, 20, words[4], 1'b0);
  set_secondary(SECONDARY_WORD_BASE + 4, 10, words[4], 1'b1);

  foreach (channels[k]) begin
    longint unsigned start = future_start(bands[k], 3, $urandom_range(7));
    logic [31:0] rate;

    follow_satellite(sats[k], bands[k], start, lengths[k], 1, pilot_lengths[k], words[k]);
    rate = words[k][CH_START_CODE_RATE];
    fw_configure(channels[k], words[k]);
    fw_start(channels[k], bands[k], start, 0, 8'(k), lengths[k], rate + (rate >> 6));
    channel_list.push_back(channels[k]);
    $display("tb_top: channel %0d on band %0d starts at sample %0d, code rate 0x%08h", channels[k],
             bands[k], start, rate);
  end

  foreach (channels[k]) begin
    wait_status(channels[k], k, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED)
      fail($sformatf("START of channel %0d: status %0d", channels[k], status));
  end

  // ==========================================================================
  // Epochs
  // ==========================================================================

  foreach (channels[k]) begin
    wait_dumps(channels[k], 4, band_cycles(
               bands[k], 5 * epoch_samples(lengths[k], words[k][CH_START_CODE_RATE])), ok);
    if (!ok) return;
  end
  foreach (channels[k]) check_dump_sequence(channels[k], 1'b0);

  stop_channels(channel_list, 8'hF0, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channels[k]) begin
    real margin;

    check_dump_sequence(channels[k], 1'b1);
    margin = prompt_margin_db(channels[k]);
    $display("tb_top: channel %0d: %0d dumps, prompt at least %.1f dB above very early",
             channels[k], dumps_received[channels[k]], margin);
    if (margin < TAP_SIGNAL_MARGIN_DB) begin
      fail($sformatf(
           "channel %0d: prompt only %.1f dB above very early, so the set-up misses the satellite",
           channels[k],
           margin
           ));
    end
  end
  channel_test_end();
endtask
