// ============================================================================
// tb_top_sample.svh : sample path set-up and checks for top tests
// ============================================================================

// ============================================================================
// Stimulus
// ============================================================================

localparam real ADC_RATE_HZ = 81.84e6;
localparam real L1_IF_HZ = -6.0e6;
localparam real G1_IF_HZ = 11.5e6;
localparam real L5_IF_HZ = 17.5e6;

function automatic int unsigned nco_word(input real if_hz);
  real cycles = if_hz / ADC_RATE_HZ;

  if (cycles < 0.0) cycles += 1.0;
  return int'(longint'(cycles * 4294967296.0) & 64'hFFFF_FFFF);
endfunction

function automatic longint unsigned random_bits();
  return {$urandom, $urandom};
endfunction

// Uniform draw in [low, high]
function automatic real uniform(input real low, input real high);
  return low + (high - low) * real'($urandom) / 4294967295.0;
endfunction

// A small sky on both paths, with a pulsed jammer on L1 and a CW jammer on L5
task automatic build_sky();
  int  sat;
  real doppler;
  real delay;
  real carrier;
  real level;
  int  pulse_period;
  int  pulse_width;
  int  pulse_offset;
  int  jammer;

  kgm_sig_init(random_bits());
  kgm_sig_noise(KGM_PATH_L1, 3.0);
  kgm_sig_noise(KGM_PATH_L5, 3.0);

  // GPS L1 C/A from a random LFSR pair
  doppler = uniform(-4000.0, 4000.0);
  delay = uniform(0.0, 1023.0);
  sat = kgm_sig_add_sat(KGM_PATH_L1, L1_IF_HZ, doppler, -0.5, 1575.42e6, 1.023e6, delay, 47.0,
                        KGM_MOD_BPSK);
  kgm_sig_sat_lfsr(sat, KGM_COMP_DATA, 10, 0, 0, 0, 0, 0, 0, 1023);
  kgm_sig_sat_data(sat, 20);

  // Galileo E1 with memory codes, a secondary code on the pilot and CBOC
  doppler = uniform(-4000.0, 4000.0);
  delay = uniform(0.0, 4092.0);
  sat = kgm_sig_add_sat(KGM_PATH_L1, L1_IF_HZ, doppler, 0.3, 1575.42e6, 1.023e6, delay, 45.0,
                        KGM_MOD_CBOC);
  kgm_sig_sat_memory_code(sat, KGM_COMP_DATA, 4092);
  kgm_sig_sat_memory_code(sat, KGM_COMP_PILOT, 4092);
  kgm_sig_sat_secondary(sat, KGM_COMP_PILOT, 25, random_bits(), 0);
  kgm_sig_sat_data(sat, 1);

  // GLONASS G1 on one of the frequency channels around the G1 centre
  carrier = G1_IF_HZ + 0.5625e6 * real'($urandom_range(6)) - 1.6875e6;
  doppler = uniform(-3000.0, 3000.0);
  delay = uniform(0.0, 511.0);
  sat = kgm_sig_add_sat(KGM_PATH_L1, carrier, doppler, 0.0, 1602.0e6, 0.511e6, delay, 46.0,
                        KGM_MOD_BPSK);
  kgm_sig_sat_memory_code(sat, KGM_COMP_DATA, 511);
  kgm_sig_sat_data(sat, 10);

  // GPS L5 with data and pilot, each with a secondary code
  doppler = uniform(-4000.0, 4000.0);
  delay = uniform(0.0, 10230.0);
  sat = kgm_sig_add_sat(KGM_PATH_L5, L5_IF_HZ, doppler, 0.8, 1176.45e6, 10.23e6, delay, 48.0,
                        KGM_MOD_BPSK);
  kgm_sig_sat_lfsr(sat, KGM_COMP_DATA, 13, 0, 0, 0, 0, 0, 0, 10230);
  kgm_sig_sat_lfsr(sat, KGM_COMP_PILOT, 13, 0, 0, 0, 0, 0, 0, 10230);
  kgm_sig_sat_secondary(sat, KGM_COMP_DATA, 10, random_bits(), 0);
  kgm_sig_sat_secondary(sat, KGM_COMP_PILOT, 20, random_bits(), 0);
  kgm_sig_sat_data(sat, 10);
  if (kgm_sig_sat_length(sat, KGM_COMP_PILOT) != 10230) fail("L5 satellite refused by the model");

  // Jammers
  pulse_period = 2500 + $urandom_range(2000);
  pulse_width = 20 + $urandom_range(80);
  pulse_offset = $urandom_range(999);
  level = uniform(20.0, 40.0);
  jammer = kgm_sig_add_jammer(KGM_PATH_L1, KGM_JAM_PULSED_NOISE, 0.0, level, pulse_period,
                              pulse_width, pulse_offset);
  if (jammer < 0) fail("pulsed jammer refused by the model");
  jammer = kgm_sig_add_jammer(KGM_PATH_L5, KGM_JAM_CW, L5_IF_HZ + 1.3e6, 1.5, 0, 0, 0);
  if (jammer < 0) fail("CW jammer refused by the model");
endtask

// ============================================================================
// Register comparisons
// ============================================================================

typedef struct {
  logic [15:0] base;
  logic [15:0] last;
  int unsigned compared;
} sequence_state_t;

// Window w of the model has register sequence base + 1 + w.
function automatic int window_number(input sequence_state_t state, input logic [15:0] number);
  return int'(16'(number - state.base - 16'd1));
endfunction

task automatic compare_histograms(inout sequence_state_t state);
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] gains;
  logic [31:0] counts[CONVERTERS][HIST_BINS];
  logic [15:0] regs[CONVERTERS] = '{REG_HIST_L1_I, REG_HIST_L1_Q, REG_HIST_L5};
  int window;
  bit gain_seen;

  u_axil.read(REG_HIST_SEQUENCE, first);
  if (first[15:0] == state.last) return;
  for (int converter = 0; converter < CONVERTERS; converter++) begin
    for (int code = 0; code < HIST_BINS; code++) begin
      u_axil.read(regs[converter] + 16'(4 * code), counts[converter][code]);
    end
  end
  u_axil.read(REG_AGC_GAIN, gains);
  u_axil.read(REG_HIST_SEQUENCE, second);
  if (second[15:0] != first[15:0]) return;

  window = window_number(state, first[15:0]);
  state.last = first[15:0];
  if (window >= u_monitor.hist_expected.size()) begin
    fail($sformatf(
         "HIST_SEQUENCE %0d is window %0d, but the model has closed %0d",
         first[15:0],
         window,
         u_monitor.hist_expected.size()
         ));
    return;
  end
  state.compared++;

  for (int converter = 0; converter < CONVERTERS; converter++) begin
    for (int code = 0; code < HIST_BINS; code++) begin
      logic [24:0] want = u_monitor.hist_expected[window].counts[converter][code];

      if (counts[converter][code] !== {7'd0, want}) begin
        fail($sformatf(
             "histogram window %0d converter %0d code %0d reads %0d, model %0d",
             window,
             converter,
             code,
             counts[converter][code],
             want
             ));
      end
    end
  end

  // Which window the gain register shows at a sequence read is not specified,
  // so the model gain after this window or a neighbour is accepted.
  gain_seen = 1'b0;
  for (int near = window - 1; near <= window + 1; near++) begin
    if (near >= 0 && near < u_monitor.hist_expected.size() &&
        gains[15:0] == {u_monitor.hist_expected[near].gain[1],
                        u_monitor.hist_expected[near].gain[0]}) begin
      gain_seen = 1'b1;
    end
  end
  if (!gain_seen) begin
    fail($sformatf(
         "AGC_GAIN 0x%04h after histogram window %0d, model 0x%02h%02h",
         gains[15:0],
         window,
         u_monitor.hist_expected[window].gain[1],
         u_monitor.hist_expected[window].gain[0]
         ));
  end
endtask

task automatic compare_mitigation(input int band, inout sequence_state_t state);
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] power_in;
  logic [31:0] power_out;
  logic [31:0] window_word;
  mit_window_t want;
  int window;

  u_axil.read(mit_reg(band, MIT_SEQUENCE), first);
  if (first[15:0] == state.last) return;
  u_axil.read(mit_reg(band, MIT_POWER_IN), power_in);
  u_axil.read(mit_reg(band, MIT_POWER_OUT), power_out);
  u_axil.read(mit_reg(band, MIT_WINDOW), window_word);
  u_axil.read(mit_reg(band, MIT_SEQUENCE), second);
  if (second[15:0] != first[15:0]) return;

  window = window_number(state, first[15:0]);
  state.last = first[15:0];
  if (window >= u_monitor.mit_expected[band].size()) begin
    fail($sformatf(
         "%s MIT_SEQUENCE %0d is window %0d, but the model has closed %0d",
         BAND_NAME[band],
         first[15:0],
         window,
         u_monitor.mit_expected[band].size()
         ));
    return;
  end
  state.compared++;

  want = u_monitor.mit_expected[band][window];
  if (power_in !== want.power_in || power_out !== want.power_out ||
      window_word[10:0] !== want.blank_count || window_word[27:16] !== want.scale) begin
    fail($sformatf(
         {
           "%s window %0d reads power in %0d, out %0d, blanked %0d, scale %0d; ",
           "model %0d, %0d, %0d, %0d"
         },
         BAND_NAME[band],
         window,
         power_in,
         power_out,
         window_word[10:0],
         window_word[27:16],
         want.power_in,
         want.power_out,
         want.blank_count,
         want.scale
         ));
  end
endtask

// ============================================================================
// Settings
// ============================================================================

typedef struct {
  int unsigned nco[BANDS];
  int unsigned hist_log2;
  int unsigned agc_step;
  int unsigned agc_manual_l5;
  logic [31:0] agc_threshold;
  int          blank_enable[BANDS];
  int          threshold[BANDS];
  int          hold[BANDS];
  int          adaptive[BANDS];
  int          scale[BANDS];
  int          scale_low[BANDS];
  int          scale_high[BANDS];
} sample_settings_t;

sample_settings_t sample_settings;
sequence_state_t hist_state;
sequence_state_t mit_state[BANDS];

// Blanking on L1 and L5, adaptive scale on L1 and G1, L1 AGC in loop and L5
// on a manual word
function automatic void choose_sample_settings();
  sample_settings.nco[0] = nco_word(L1_IF_HZ);
  sample_settings.nco[1] = nco_word(G1_IF_HZ);
  sample_settings.nco[2] = nco_word(L5_IF_HZ);
  sample_settings.hist_log2 = HIST_LOG2_MIN;
  sample_settings.agc_step = 1 + $urandom_range(7);
  sample_settings.agc_manual_l5 = 96 + $urandom_range(64);
  sample_settings.agc_threshold = 32'h4000_2000;
  for (int band = 0; band < BANDS; band++) begin
    sample_settings.blank_enable[band] = (band != 1);
    sample_settings.threshold[band] = (band == 0) ? 1200 + $urandom_range(2000) :
        2500 + $urandom_range(3000);
    sample_settings.hold[band] = $urandom_range(24);
    sample_settings.adaptive[band] = (band != 2);
    sample_settings.scale[band] = 40 + $urandom_range(400);
    sample_settings.scale_low[band] = 10 + $urandom_range(60);
    sample_settings.scale_high[band] = 150 + $urandom_range(200);
  end
endfunction

// Writes the settings while the timebase is closed and gives them to the model
task automatic configure_sample_path();
  sample_settings_t set = sample_settings;

  u_axil.write(REG_FE_NCO_L1, set.nco[0]);
  u_axil.write(REG_FE_NCO_G1, set.nco[1]);
  u_axil.write(REG_FE_NCO_L5, set.nco[2]);

  u_axil.write(REG_HIST_CTRL, set.hist_log2);
  u_axil.write(REG_AGC_CTRL, {8'(set.agc_manual_l5), 8'h80, 4'h0, 4'(set.agc_step), 6'h0, 2'b01});
  u_axil.write(REG_AGC_THRESHOLD, set.agc_threshold);
  kgm_hist_config(set.hist_log2);
  kgm_agc_config(0, 1, 8'h80, set.agc_threshold[15:0], set.agc_threshold[31:16], set.agc_step);
  kgm_agc_config(1, 0, set.agc_manual_l5, set.agc_threshold[15:0], set.agc_threshold[31:16],
                 set.agc_step);

  for (int band = 0; band < BANDS; band++) begin
    u_axil.write(mit_reg(band, MIT_BLANK), {
                 6'd0, 10'(set.hold[band]), 1'(set.blank_enable[band]), 15'(set.threshold[band])});
    u_axil.write(mit_reg(band, MIT_NOTCH), 32'h0);
    u_axil.write(mit_reg(band, MIT_SCALE), {19'd0, 1'(set.adaptive[band]), 12'(set.scale[band])});
    u_axil.write(mit_reg(band, MIT_SCALE_LIMITS), {
                 5'd0, 11'(set.scale_high[band]), 5'd0, 11'(set.scale_low[band])});
    kgm_mit_config(band, set.blank_enable[band], set.threshold[band], set.hold[band],
                   set.adaptive[band], set.scale[band], set.scale_low[band], set.scale_high[band]);
  end
endtask

// ============================================================================
// Timebase
// ============================================================================

// Reads the sequence registers as bases for the windows to come
task automatic read_sequence_bases(input bit histograms, input bit mitigation);
  logic [31:0] data;

  if (histograms) begin
    u_axil.read(REG_HIST_SEQUENCE, data);
    hist_state.base = data[15:0];
    hist_state.last = data[15:0];
    hist_state.compared = 0;
  end
  if (mitigation) begin
    for (int band = 0; band < BANDS; band++) begin
      u_axil.read(mit_reg(band, MIT_SEQUENCE), data);
      mit_state[band].base = data[15:0];
      mit_state[band].last = data[15:0];
      mit_state[band].compared = 0;
    end
  end
endtask

// The loop gain at the restart, since the model starts from it
task automatic sync_agc_gain();
  logic [31:0] data;

  u_axil.read(REG_AGC_GAIN, data);
  kgm_agc_set(0, int'(data[7:0]));
endtask

// Reads the restart count and checks it against the ADC counts around it
task automatic read_restart_count(input longint unsigned low, input longint unsigned high,
                                  output longint unsigned c0);
  logic [31:0] count_low;
  logic [31:0] count_high;

  u_axil.read(REG_RESTART_COUNT_LO, count_low);
  u_axil.read(REG_RESTART_COUNT_HI, count_high);
  c0 = {count_high, count_low};
  $display("tb_top: timebase open, restart count %0d (ADC count %0d to %0d)", c0, low, high);
  if (c0 < low || c0 > high) begin
    fail($sformatf("restart count %0d outside the ADC counts %0d to %0d", c0, low, high));
  end
endtask

// Sets SAMPLE_CTRL.ENABLE just after a histogram window ends, so that no
// window closes between the sequence reads and the restart.
task automatic open_timebase();
  int unsigned window = 1 << sample_settings.hist_log2;
  logic [31:0] data;
  longint unsigned count_before;
  longint unsigned count_after;
  longint unsigned c0;

  while (u_monitor.count % window < 64 || u_monitor.count % window > 256) @(posedge adc_clk);
  read_sequence_bases(1'b1, 1'b1);
  sync_agc_gain();
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  count_before = u_monitor.count;
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  u_axil.poll(REG_SAMPLE_STATUS, 32'h1, 32'h1, 200, data);
  count_after = u_monitor.count;

  read_restart_count(count_before, count_after, c0);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_TIMEBASE, 32'(1) << INT_TIMEBASE);
  u_monitor.start(c0, sample_settings.nco[0], sample_settings.nco[1], sample_settings.nco[2]);
endtask

// ============================================================================
// Window comparison
// ============================================================================

// Compares every window that can be read between updates until the model
// has closed `windows` L1 windows after the last start, then checks that
// enough were compared.
task automatic compare_windows(input int unsigned windows, input bit histograms);
  int unsigned needed[BANDS];

  needed[0] = windows;
  needed[1] = (windows + 1) / 2;
  needed[2] = 2 * windows;
  while (u_monitor.mit_expected[0].size() <= windows) begin
    if (histograms) compare_histograms(hist_state);
    for (int band = 0; band < BANDS; band++) compare_mitigation(band, mit_state[band]);
    wait_core(200);
  end
  wait_core(2000);
  if (histograms) compare_histograms(hist_state);
  for (int band = 0; band < BANDS; band++) compare_mitigation(band, mit_state[band]);

  if (histograms) begin
    $display("tb_top: compared %0d histogram windows and %0d AGC words on the port",
             hist_state.compared, u_monitor.agc_compared);
    if (hist_state.compared < 3 * u_monitor.hist_expected.size() / 4) begin
      fail($sformatf(
           "only %0d of %0d histogram windows compared",
           hist_state.compared,
           u_monitor.hist_expected.size()
           ));
    end
    if (u_monitor.agc_compared < u_monitor.hist_expected.size() / 2) begin
      fail($sformatf("only %0d AGC words compared on the port", u_monitor.agc_compared));
    end
  end
  for (int band = 0; band < BANDS; band++) begin
    $display("tb_top: %s compared %0d of %0d mitigation windows", BAND_NAME[band],
             mit_state[band].compared, u_monitor.mit_expected[band].size());
    if (mit_state[band].compared < needed[band]) begin
      fail($sformatf(
           "%s: only %0d mitigation windows compared, %0d needed",
           BAND_NAME[band],
           mit_state[band].compared,
           needed[band]
           ));
    end
  end
  if (kgm_fe_errors() != 0 || kgm_mit_errors() != 0) fail("the model saw samples out of order");
endtask

// Newest sample count, which trails the ADC side by the crossing
task automatic check_latest_count();
  logic [31:0] count_low;
  logic [31:0] count_high;
  longint unsigned latest;
  longint unsigned count_before;
  longint unsigned count_after;

  count_before = u_monitor.count;
  u_axil.read(REG_LATEST_COUNT_LO, count_low);
  u_axil.read(REG_LATEST_COUNT_HI, count_high);
  count_after = u_monitor.count;
  latest = {count_high, count_low};
  if (latest + 64 < count_before || latest > count_after) begin
    fail($sformatf("LATEST_COUNT %0d, ADC count %0d to %0d", latest, count_before, count_after));
  end
endtask
