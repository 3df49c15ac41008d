// ============================================================================
// top_notch_common.svh : sky, notch settings and readback for notch tests
// ============================================================================

localparam real NOTCH_BAND_RATE_HZ[BANDS] = '{20.46e6, 10.23e6, 40.92e6};
localparam int NOTCH_CODE_LENGTH[BANDS] = '{1023, 511, 1023};
localparam real NOTCH_CHIP_HZ[BANDS] = '{2.046e6, 1.022e6, 10.23e6};
localparam real NOTCH_RF_HZ[BANDS] = '{1575.42e6, 1602.0e6, 1176.45e6};
localparam int NOTCH_LFSR_STAGES[BANDS] = '{10, 9, 10};

// L5/E5a epochs are 0.1 ms here, so its satellite is stronger to stand out
// in every dump
localparam real NOTCH_CN0_DBHZ[BANDS] = '{47.0, 47.0, 56.0};
localparam int NOTCH_DUMPS = 4;
localparam int NOTCH_ZERO_WORDS = 40;
localparam int NOTCH_COMPARE_CYCLES = 3000;
localparam real NOTCH_MARGIN_DB = 6.0;
localparam int NOTCH_PULSE_THRESHOLD = 1800;
localparam int NOTCH_PULSE_HOLD = 8;

typedef struct {
  int  jammer;
  int  band;
  real hz;
  real sweep_hz_s;
} notch_jammer_t;

int              notch_sats[BANDS];
notch_jammer_t   notch_jammers[$];
int unsigned     notch_compared[BANDS];
logic [15:0]     notch_last[BANDS];
bit              notch_compare_on = 1'b0;
bit              sample_threshold_override = 1'b0;

// ============================================================================
// Sky
// ============================================================================

// Noise and one satellite per sub-band, with LFSR codes short enough for
// a few epochs in a short run
task automatic notch_sky();
  real carrier[BANDS] = '{L1_IF_HZ, G1_IF_HZ, L5_IF_HZ};

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L1, 3.0);
  kgm_sig_noise(KGM_PATH_L5, 3.0);
  notch_jammers.delete();
  for (int band = 0; band < BANDS; band++) begin
    int path = (band == 2) ? KGM_PATH_L5 : KGM_PATH_L1;

    notch_sats[band] = add_satellite(path, carrier[band], 3000.0, 0.0, NOTCH_RF_HZ[band],
                                     NOTCH_CHIP_HZ[band], NOTCH_CODE_LENGTH[band], NOTCH_CN0_DBHZ[band],
                                     KGM_MOD_BPSK);
    kgm_sig_sat_lfsr(notch_sats[band], KGM_COMP_DATA, NOTCH_LFSR_STAGES[band], 0, 0, 0, 0, 0, 0,
                     NOTCH_CODE_LENGTH[band]);
    if (notch_sats[band] < 0) fail($sformatf("satellite of band %0d refused by the model", band));
  end
endtask

// CW jammer at `offset_hz` from the centre of a sub-band, in ADC levels
task automatic notch_jammer(input int band, input real offset_hz, input real amplitude,
                            input real sweep_hz_s);
  real centre[BANDS] = '{L1_IF_HZ, G1_IF_HZ, L5_IF_HZ};
  notch_jammer_t jam;

  jam.band = band;
  jam.hz = centre[band] + offset_hz;
  jam.sweep_hz_s = sweep_hz_s;
  jam.jammer = kgm_sig_add_jammer((band == 2) ? KGM_PATH_L5 : KGM_PATH_L1, KGM_JAM_CW, jam.hz,
                                  amplitude, 0, 0, 0);
  if (jam.jammer < 0) fail("jammer refused by the model");
  if (sweep_hz_s != 0.0) kgm_sig_jammer_sweep(jam.jammer, sweep_hz_s);
  notch_jammers.push_back(jam);
endtask

// Frequency of a jammer in a sub-band, in cycles per sample, at synthesis
// time `time_now`
function automatic real notch_jammer_cycles(input notch_jammer_t jam, input longint unsigned time_now);
  real nco = real'(sample_settings.nco[jam.band]) / 4294967296.0;
  real hz = jam.hz + jam.sweep_hz_s * real'(time_now) / ADC_RATE_HZ;
  real cycles;

  if (nco >= 0.5) nco -= 1.0;
  cycles = (hz / ADC_RATE_HZ - nco) * real'(BAND_DECIMATION[jam.band]);
  return cycles - $floor(cycles + 0.5);
endfunction

// ============================================================================
// Set-up
// ============================================================================

// Sample path without blanking unless asked, notches as given, then the
// time-test start with the notch settings written before the timebase opens
task automatic notch_test_start(input logic [31:0] setting[BANDS], input bit blanking);
  logic [127:0] image[$];

  choose_sample_settings();
  for (int band = 0; band < BANDS; band++) begin
    sample_settings.blank_enable[band] = blanking && band != 1;
    time_notch_setting[band] = setting[band];
  end
  if (sample_threshold_override) begin
    sample_settings.threshold[0] = NOTCH_PULSE_THRESHOLD;
    sample_settings.hold[0] = NOTCH_PULSE_HOLD;
  end
  time_notch_on = 1'b1;
  time_test_start();
  repeat (NOTCH_ZERO_WORDS) image.push_back('0);
  fw_load_code(0, image);
  for (int band = 0; band < BANDS; band++) begin
    notch_compared[band] = 0;
    notch_last[band] = time_window_base[band];
  end
  notch_compare_on = 1'b1;
  fork
    notch_compare_loop();
  join_none
endtask

// One channel per sub-band on its satellite
task automatic notch_channels(output int channels[$], output bit ok);
  channel_words_t words;
  int status;

  channels.delete();
  for (int band = 0; band < BANDS; band++) begin
    longint unsigned start = future_start(band, 2, $urandom_range(7));
    logic [31:0] rate;

    words = satellite_words(band, NOTCH_CODE_LENGTH[band], MOD_BPSK, 1'b0, 1'b0);
    set_lfsr_words(notch_sats[band], KGM_COMP_DATA, CH_PILOT_LFSR1, words);
    set_lfsr_words(notch_sats[band], KGM_COMP_DATA, CH_DATA_LFSR1, words);
    follow_satellite(notch_sats[band], band, start, NOTCH_CODE_LENGTH[band], 1, 1, words);
    rate = words[CH_START_CODE_RATE];
    $display("tb_top: channel %0d starts at sample %0d, CH_START_CHIP 0x%08h, fraction 0x%08h, code rate 0x%08h",
             band, start, words[CH_START_CHIP], words[CH_START_FRACTION], rate);
    fw_configure(band, words);
    time_start(band, band, start, 0, 8'd1, NOTCH_CODE_LENGTH[band], rate + (rate >> 6));
    channels.push_back(band);
  end
  ok = 1'b1;
  foreach (channels[k]) begin
    wait_status(channels[k], 1, 20000, status, ok);
    if (!ok) return;
    if (status != STATUS_APPLIED) begin
      fail($sformatf("START of channel %0d: status %0d", channels[k], status));
      ok = 1'b0;
    end
  end
endtask

// ============================================================================
// Readback
// ============================================================================

// MIT_NOTCH_FREQ of every window that can be read between updates, against
// the word the model latched for that window
task automatic notch_compare(input int band);
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] frequency;
  int window;

  u_axil.read(mit_reg(band, MIT_SEQUENCE), first);
  if (first[15:0] == notch_last[band]) return;
  u_axil.read(mit_reg(band, MIT_NOTCH_FREQ), frequency);
  u_axil.read(mit_reg(band, MIT_SEQUENCE), second);
  if (second[15:0] != first[15:0]) return;
  notch_last[band] = first[15:0];
  window = int'(16'(first[15:0] - time_window_base[band] - 16'd1));
  if (window >= kgn_windows(band)) begin
    fail($sformatf("%s MIT_SEQUENCE %0d is window %0d, but the model has closed %0d",
                   BAND_NAME[band], first[15:0], window, kgn_windows(band)));
    return;
  end
  notch_compared[band]++;
  if (frequency !== kgn_window_frequency(band, window)) begin
    fail($sformatf("%s window %0d: MIT_NOTCH_FREQ 0x%08h, model 0x%08h", BAND_NAME[band], window,
                   frequency, kgn_window_frequency(band, window)));
  end
endtask

task automatic notch_compare_loop();
  while (notch_compare_on) begin
    wait_core(NOTCH_COMPARE_CYCLES);
    if (core_rst_n) for (int band = 0; band < BANDS; band++) notch_compare(band);
  end
endtask

// The notch frequency at the end is within the readback bound of the
// jammer, taken on the circle of frequencies
function automatic void notch_check_lock(input notch_jammer_t jam, input int notch);
  int shift = int'(time_notch_setting[jam.band][7:4]);
  real bound = (real'(1 << shift) / 16.0 + 16.0) / 65536.0;
  real jammer = notch_jammer_cycles(jam, kgm_sig_time());
  real frequency = real'(kgn_frequency(jam.band, notch)) / 16777216.0;
  real distance;

  if (frequency >= 0.5) frequency -= 1.0;
  distance = frequency - jammer;
  distance = distance - $floor(distance + 0.5);
  if (distance < 0.0) distance = -distance;
  $display("tb_top: %s notch %0d at %.5f cycle per sample, jammer at %.5f, bound %.5f",
           BAND_NAME[jam.band], notch, frequency, jammer, bound);
  if (distance > bound) begin
    fail($sformatf("%s notch %0d is %.5f cycle per sample from its jammer, bound %.5f",
                   BAND_NAME[jam.band], notch, distance, bound));
  end
endfunction

task automatic notch_wait_dumps(input int channels[$], output bit ok);
  foreach (channels[k]) begin
    longint unsigned epoch = epoch_samples(NOTCH_CODE_LENGTH[plans[channels[k]].band],
                                           plans[channels[k]].max_rate);

    wait_dumps(channels[k], NOTCH_DUMPS, band_cycles(plans[channels[k]].band,
                                                     2 * (NOTCH_DUMPS + 2) * epoch), ok);
    if (!ok) return;
  end
endtask

// Prompt power over very-early power, summed over the dumps between the
// first and the last
function automatic real notch_prompt_db(input int channel);
  real prompt = 1.0;
  real early = 1.0;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) != KIND_DUMP || dump_flags(r).first || dump_flags(r).final_dump) continue;
    prompt += tap_power(r, 2);
    early += tap_power(r, 0);
  end
  return 10.0 * $log10(prompt / early);
endfunction

// Dumps, readback counts and prompt margins at the end of a notch test
task automatic notch_test_end(input string what, input int channels[$]);
  bit ok;

  notch_wait_dumps(channels, ok);
  if (!ok) return;
  stop_channels(channels, 8'hF0, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  for (int band = 0; band < BANDS; band++) notch_compare(band);
  notch_compare_on = 1'b0;
  foreach (channels[k]) begin
    real margin;

    check_dump_sequence(channels[k], 1'b1);
    margin = notch_prompt_db(channels[k]);
    $display("tb_top: %s: channel %0d: %0d dumps, prompt %.1f dB above very early",
             what, channels[k], dumps_received[channels[k]], margin);
    if (margin < NOTCH_MARGIN_DB) begin
      fail($sformatf("%s: channel %0d prompt only %.1f dB above very early", what, channels[k],
                     margin));
    end
  end
  for (int band = 0; band < BANDS; band++) begin
    $display("tb_top: %s: %s compared %0d of %0d notch frequency windows", what,
             BAND_NAME[band], notch_compared[band], kgn_windows(band));
    if (notch_compared[band] < kgn_windows(band) / 2) begin
      fail($sformatf("%s: %s: only %0d of %0d notch windows compared", what, BAND_NAME[band],
                     notch_compared[band], kgn_windows(band)));
    end
  end
  channel_test_end();
  time_test_end(what);
  time_notch_on = 1'b0;
endtask
