// ============================================================================
// top_loop_common.svh : loop engine test helpers and ring monitor
// ============================================================================

`include "top_loop_dpi.svh"

localparam int LOOP_BAND = 2;
localparam real LOOP_BAND_HZ = 40.92e6;
localparam real LOOP_RF_HZ = 1176.45e6;
localparam real LOOP_CHIP_HZ = 10.23e6;
localparam int LOOP_SCALE = 110;
localparam int LOOP_ZERO_WORDS = 64;
localparam real CORDIC_GAIN = 1.6467602581;

localparam int LOOP_CH_AIDING = 22;
localparam int LOOP_CH_TONG = 23;
localparam int LOOP_CH_THRESHOLD = 24;
localparam int LOOP_CH_BUMP = 25;
localparam int LOOP_CH_CODE_RATE = 34;
localparam int LOOP_CH_CARRIER_RATE = 35;

localparam int LOOP_OPEN = 0;
localparam int LOOP_TRACKING = 1;
localparam int LOOP_TONG = 2;
localparam int LOOP_BYPASS = 3;

localparam logic [31:0] LOOP_STATE_MASK = 32'h3FFF_0000;
localparam int LOOP_STATE_SLACK = 4;
localparam int LOOP_SHOWN = 10;

typedef logic [31:0] bw_entry_t[BW_WORDS];

// Loop gains per epoch: proportional PLL gain (part of the phase removed
// per epoch), FLL gain, DLL gain and the early-late offset in chips
typedef struct {
  real pll;
  bit  third_order;
  real fll;
  real dll;
  real spacing;
  int  phase_lock;
  int  cn0_low;
  int  cn0_high;
  int  down;
  int  up;
  int  cn0_lock;
} loop_gains_t;

// ============================================================================
// Ring monitor
// ============================================================================

// Dump-ring records are rebuilt from the AXI4 write channels as they go to
// memory and fed in ring order to the stream model, which predicts the
// PHASE_LOCK flag and the CH_STATE loop fields from the ring alone.
typedef struct {
  logic [AXI_ID_W-1:0] id;
  int unsigned         beats;
} loop_burst_t;

loop_burst_t     loop_bursts              [$];
logic [127:0]    loop_beats               [$];
bit              loop_watch               [NUM_CHANNELS];
longint          loop_written_epoch       [NUM_CHANNELS];
int unsigned     loop_stream_dumps = 0;
int unsigned     loop_stream_mismatches = 0;
longint          loop_delay_worst = 0;
int unsigned     loop_delay_dumps = 0;
int unsigned     loop_state_reads = 0;
logic [31:0]     loop_state_read          [NUM_CHANNELS];

function automatic void loop_monitor_clear();
  loop_bursts.delete();
  loop_beats.delete();
  foreach (loop_watch[channel]) begin
    loop_written_epoch[channel] = -1;
  end
endfunction

function automatic void loop_ring_record(input record_t r);
  int channel = record_channel(r);
  int unsigned words[16];
  int expected;

  if (!loop_watch[channel]) return;
  foreach (words[w]) words[w] = r[w];
  expected = kgl_stream_record(words);
  if (record_kind(r) != KIND_DUMP) return;

  loop_stream_dumps++;
  loop_written_epoch[channel] = longint'(record_epoch(r));
  if (expected != int'(dump_flags(r).phase_lock)) begin
    loop_stream_mismatches++;
    if (loop_stream_mismatches <= LOOP_SHOWN) begin
      fail($sformatf(
           "channel %0d: %s written with PHASE_LOCK %0b, the stream model gives %0d",
           channel,
           record_text(
               r
           ),
           dump_flags(
               r
           ).phase_lock,
           expected
           ));
    end
  end

  // Newest sample of the sub-band against the end of the epoch
  if (feed_have[record_band(r)]) begin
    longint delay = longint'(feed_newest[record_band(r)]) - longint'(dump_last_sample(r));

    loop_delay_dumps++;
    if (delay > loop_delay_worst) loop_delay_worst = delay;
  end
endfunction

function automatic int record_band(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return int'(rec.dump.header.band);
endfunction

always @(posedge core_clk) begin
  if (!core_rst_n) begin
    loop_bursts.delete();
    loop_beats.delete();
  end else begin
    if (m_axi_awvalid && m_axi_awready) loop_bursts.push_back('{m_axi_awid, int'(m_axi_awlen) + 1});
    if (m_axi_wvalid && m_axi_wready) loop_beats.push_back(m_axi_wdata);
    while (loop_bursts.size() != 0 && loop_beats.size() >= loop_bursts[0].beats) begin
      automatic loop_burst_t burst = loop_bursts.pop_front();
      kg_pkg::ring_record_t rec;

      for (int beat = 0; beat < burst.beats; beat++) begin
        automatic logic [127:0] data = loop_beats.pop_front();

        if (beat < RECORD_BYTES / AXI_BEAT_BYTES) rec.bits[AXI_DATA_W*beat+:AXI_DATA_W] = data;
      end
      if (burst.id == AXI_ID_W'(RING_DUMP) && burst.beats == RECORD_BYTES / AXI_BEAT_BYTES) begin
        loop_ring_record(record_t'(rec));
      end
    end
  end
end

// ============================================================================
// Bandwidth table
// ============================================================================

// Mantissa and shift of a gain
function automatic logic [31:0] loop_word(input real gain);
  int shift = 0;

  longint mantissa;

  if (gain <= 0.0) return 32'h0;
  while (gain * 2.0 < 65535.0 && shift < 31) begin
    gain  = gain * 2.0;
    shift = shift + 1;
  end
  mantissa = longint'(gain);
  if (mantissa > 65535) mantissa = 65535;
  return {11'd0, 5'(shift), 16'(mantissa)};
endfunction

// Entry for epochs of `samples` samples. Phase in 2^-16 cycle per epoch
// becomes a rate in 2^-48 cycle per sample through 2^32 / samples. K2 of
// K1 squared settles fastest from a phase step with the update two epochs
// late, and K3 is kept small.
function automatic bw_entry_t loop_entry(input loop_gains_t gains, input real samples);
  real scale = 4294967296.0 / samples;
  bw_entry_t entry;

  entry[0] = loop_word(gains.pll * scale) | (32'(gains.phase_lock) << 24);
  entry[1] = loop_word(gains.pll * gains.pll * scale);
  entry[2] = gains.third_order ? loop_word(gains.pll * gains.pll * gains.pll / 20.0 * scale) : 0;
  entry[3] = loop_word(gains.fll * scale);
  entry[4] = 32'h0;
  entry[5] = loop_word(gains.dll * 2.0 * (1.0 - gains.spacing) * scale);
  entry[6] = 32'h0;
  entry[7] = {
    8'(gains.cn0_lock), 4'(gains.up), 4'(gains.down), 8'(gains.cn0_high), 8'(gains.cn0_low)
  };
  return entry;
endfunction

function automatic loop_gains_t loop_plain_design(input real pll, input real fll, input real dll);
  loop_gains_t gains;

  gains.pll = pll;
  gains.third_order = 1'b1;
  gains.fll = fll;
  gains.dll = dll;
  gains.spacing = 0.5;
  gains.phase_lock = 48;
  gains.cn0_low = 0;
  gains.cn0_high = 255;
  gains.down = 0;
  gains.up = 0;
  gains.cn0_lock = 40;
  return gains;
endfunction

// Writes an entry, reads it back, and gives it to the loop model
task automatic fw_bw_entry(input int index, input bw_entry_t entry);
  u_axil.write(REG_BW_SELECT, 32'(index));
  foreach (entry[word]) begin
    u_axil.write(REG_BW_DATA, entry[word]);
    kgl_bw_write(index, word, entry[word]);
  end
  u_axil.write(REG_BW_SELECT, 32'(index));
  foreach (entry[word]) u_axil.read_expect(REG_BW_DATA, entry[word]);
endtask

// ============================================================================
// Channels
// ============================================================================

// Common start of a loop test: models, monitor, zero secondary-code words
task automatic loop_test_start();
  logic [127:0] image[$];

  for (int band = 0; band < BANDS; band++) sample_settings.blank_enable[band] = 0;
  sample_settings.scale[LOOP_BAND] = LOOP_SCALE;
  sample_settings.adaptive[LOOP_BAND] = 0;
  kgl_reset();
  loop_monitor_clear();
  foreach (loop_watch[channel]) loop_watch[channel] = 1'b0;
  loop_stream_dumps = 0;
  loop_stream_mismatches = 0;
  loop_delay_worst = 0;
  loop_delay_dumps = 0;
  channel_test_start();
  repeat (LOOP_ZERO_WORDS) image.push_back('0);
  fw_load_code(0, image);
endtask

// Dataless L5/E5a satellite with an LFSR code
function automatic int loop_satellite(input real chip_hz, input int length, input real rate_hz_s,
                                      input real cn0_dbhz, input int modulation,
                                      input int bit_periods);
  int sat = kgm_sig_add_sat(
      KGM_PATH_L5,
      L5_IF_HZ,
      uniform(-3000.0, 3000.0),
      rate_hz_s,
      LOOP_RF_HZ,
      chip_hz,
      uniform(0.0, real'(length)),
      cn0_dbhz,
      modulation
  );

  if (sat < 0) begin
    fail("satellite refused by the signal model");
    return 0;
  end
  kgm_sig_sat_lfsr(sat, KGM_COMP_DATA, 13, 0, 0, 0, 0, 0, 0, length);
  kgm_sig_sat_data(sat, bit_periods);
  return sat;
endfunction

// Channel on the satellite's code, at its phase and rates at `start`
function automatic channel_words_t loop_channel_words(
    input int sat, input longint unsigned start, input int length, input int modulation,
    input int mode, input int entry, input bit data_enable, input real chip_hz);
  channel_words_t words = satellite_words(LOOP_BAND, length, modulation, 1'b0, 1'b0);

  set_lfsr_words(sat, KGM_COMP_DATA, CH_PILOT_LFSR1, words);
  set_lfsr_words(sat, KGM_COMP_DATA, CH_DATA_LFSR1, words);
  follow_satellite(sat, LOOP_BAND, start, length, 1, 1, words);
  words[CH_CTRL][4] = data_enable;
  words[CH_CTRL][8:7] = 2'(mode);
  words[CH_CTRL][23:16] = 8'(entry);
  words[LOOP_CH_AIDING] = 32'(longint'(chip_hz / LOOP_RF_HZ * 4294967296.0));
  return words;
endfunction

// Start errors: carrier rate in Hz and code phase in chips, within one period
function automatic void loop_offset(inout channel_words_t words, input int length, input real hz,
                                    input real chips);
  real position = real'(words[CH_START_CHIP][13:0]) + real'(words[CH_START_FRACTION]) / 4294967296.0
      + chips;
  int chip;

  position = position - real'(length) * $floor(position / real'(length));
  chip = int'($floor(position));
  if (chip >= length) chip = length - 1;
  words[CH_START_CHIP][13:0] = 14'(chip);
  words[CH_START_FRACTION] = 32'(longint'($floor((position - real'(chip)) * 4294967296.0)));
  words[CH_START_CARRIER_RATE] = words[CH_START_CARRIER_RATE] +
      32'(longint'(hz / LOOP_BAND_HZ * 4294967296.0));
endfunction

// Configures and starts a channel, with its words also in the stream model
task automatic loop_start(input int channel, input channel_words_t words,
                          input longint unsigned start, input int unsigned epoch,
                          input int unsigned min_chips);
  logic [31:0] rate = words[CH_START_CODE_RATE];

  loop_watch[channel] = 1'b1;
  loop_written_epoch[channel] = -1;
  foreach (words[word]) kgl_stream_config(channel, word, words[word]);
  fw_configure(channel, words);
  fw_start(channel, LOOP_BAND, start, epoch, 8'd1, min_chips, rate + (rate >> 4));
endtask

// A command at an epoch the channel cannot have reached, mirrored into the
// stream model, which needs the argument of a LOOP_MODE
task automatic loop_push(input int channel, input logic [3:0] opcode, input int argument,
                         input logic [7:0] tag, input int unsigned epoch,
                         input logic [63:0] payload);
  logic [1:0] resp;

  kgl_stream_command(channel, int'(opcode), argument, int'(tag));
  fw_push(channel, opcode, argument, tag, epoch, payload, resp);
  if (resp != RESP_OKAY) begin
    fail($sformatf("push of opcode %0d tag %0d for channel %0d refused", opcode, tag, channel));
  end
endtask

function automatic int unsigned loop_safe_epoch(input int channel);
  return 32'(epoch_bound(channel) + 2);
endfunction

// ============================================================================
// Checks and figures
// ============================================================================

// CH_STATE loop fields: the value after the last dump written, or after one
// of the dumps the loop may have taken since, as the channel model made them
task automatic loop_check_state(input int channel, input string when);
  longint epoch = loop_written_epoch[channel];
  logic [31:0] earlier = kgl_stream_state(channel);
  logic [31:0] state;
  logic [31:0] after;
  int unsigned candidate;
  bit ok;

  fw_read_channel_word(channel, CH_STATE, state);
  after = kgl_stream_state(channel);
  loop_state_reads++;
  loop_state_read[channel] = state;
  ok = (state & LOOP_STATE_MASK) == earlier || (state & LOOP_STATE_MASK) == after;
  for (int k = 1; k <= LOOP_STATE_SLACK && !ok && epoch >= -1; k++) begin
    if (kgl_state_after(channel, 32'(epoch + k), candidate) != 0)
      ok = (state & LOOP_STATE_MASK) == candidate;
  end
  if (!ok) begin
    fail($sformatf(
         "channel %0d %s: CH_STATE 0x%08h, loop fields 0x%08h expected after the dump of epoch %0d",
         channel, when, state, earlier, epoch));
  end
endtask

// Rate in use: that of a loop update for one of the epochs around the
// newest dump written, or of the start
task automatic loop_check_rates(input int channel, input logic [31:0] start_code,
                                input logic [31:0] start_carrier);
  longint epoch = loop_written_epoch[channel];
  logic [31:0] code;
  logic [31:0] carrier;
  bit code_ok = 1'b0;
  bit carrier_ok = 1'b0;

  fw_read_channel_word(channel, LOOP_CH_CODE_RATE, code);
  fw_read_channel_word(channel, LOOP_CH_CARRIER_RATE, carrier);
  for (longint e = epoch - 2; e <= epoch + LOOP_STATE_SLACK; e++) begin
    int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
    longint prompt;
    int unsigned code_rate;

    if (e < 0) continue;
    if (kgl_dump_figures(channel, 32'(e), mode, phase, dll, prompt, rates, carrier_rate, code_rate,
                         slew_valid, slew) == 0 || rates == 0)
      continue;
    if (code == code_rate) code_ok = 1'b1;
    if (carrier == 32'(carrier_rate)) carrier_ok = 1'b1;
  end
  if (!code_ok && code != start_code) begin
    fail($sformatf("channel %0d: CH_CODE_RATE 0x%08h is no loop rate near epoch %0d", channel,
                   code, epoch));
  end
  if (!carrier_ok && carrier != start_carrier) begin
    fail($sformatf("channel %0d: CH_CARRIER_RATE 0x%08h is no loop rate near epoch %0d", channel,
                   carrier, epoch));
  end
endtask

// Carrier of the satellite at sub-band sample n, in Hz of the sub-band
function automatic real loop_true_hz(input int sat, input longint unsigned n);
  longint unsigned time_now = synthesis_time(
      n * longint'(BAND_DECIMATION[LOOP_BAND]) - longint'(BAND_GROUP_DELAY[LOOP_BAND])
  );
  real cycles = (kgm_sig_sat_carrier_phase(
      sat, time_now + 100_000
  ) - kgm_sig_sat_carrier_phase(
      sat, time_now
  )) / 100_000.0;

  cycles = cycles - real'(sample_settings.nco[LOOP_BAND]) / 4294967296.0;
  cycles = cycles - $floor(cycles + 0.5);
  return cycles * ADC_RATE_HZ;
endfunction

// Carrier and code rate words of the satellite at sub-band sample n
function automatic void loop_true_rates(input int sat, input longint unsigned n,
                                        output logic [31:0] carrier, output logic [31:0] code);
  longint unsigned time_now = synthesis_time(
      n * longint'(BAND_DECIMATION[LOOP_BAND]) - longint'(BAND_GROUP_DELAY[LOOP_BAND])
  );
  real chips = (kgm_sig_sat_code_phase(
      sat, time_now + 100_000
  ) - kgm_sig_sat_code_phase(
      sat, time_now
  )) / 100_000.0;

  carrier = 32'(longint'(loop_true_hz(sat, n) / LOOP_BAND_HZ * 4294967296.0));
  code = 32'(longint'(chips * real'(BAND_DECIMATION[LOOP_BAND]) * 4294967296.0));
endfunction

function automatic real loop_rate_hz(input int rate);
  return real'(rate) / 4294967296.0 * LOOP_BAND_HZ;
endfunction

// Carrier phase of the satellite at sub-band sample n, as a start carrier
// word, from a dump of an open-loop channel whose carrier started at 0 at
// sample `from` with rate `rate`
function automatic logic [31:0] loop_start_phase(input record_t dump, input longint unsigned from,
                                                 input logic [31:0] rate, input longint unsigned n);
  longint phase = longint'($floor(loop_prompt_phase(dump) * 4294967296.0));

  return 32'(phase + longint'($signed(rate)) * (longint'(n) - longint'(from)));
endfunction

// Open-loop channel on the satellite whose second dump gives its phase
task automatic loop_phase_reference(input int channel, input int sat, input int length,
                                    input int modulation, input real chip_hz,
                                    output record_t dump, output longint unsigned from,
                                    output logic [31:0] rate, output bit ok);
  channel_words_t words;
  record_t dumps[$];

  from = future_start(LOOP_BAND, 3, $urandom_range(7));
  words = loop_channel_words(sat, from, length, modulation, LOOP_OPEN, 0, 1'b1, chip_hz);
  rate = words[CH_START_CARRIER_RATE];
  loop_start(channel, words, from, 0, length);
  loop_wait_dumps('{channel}, 2, 2 * (longint'(length) << 32) / words[CH_START_CODE_RATE] + 8192, ok);
  if (!ok) return;
  loop_dumps(channel, dumps);
  dump = dumps[1];
endtask

// Prompt phase of a dump in cycles, and the early-late balance
function automatic real loop_prompt_phase(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return $atan2(real'($signed(rec.dump.sums[2][1])), real'($signed(rec.dump.sums[2][0]))) /
      (2.0 * 3.14159265358979);
endfunction

function automatic real loop_early_late(input record_t r);
  real early = $sqrt(tap_power(r, 1));
  real late = $sqrt(tap_power(r, 3));

  return (early + late > 0.0) ? (early - late) / (early + late) : 0.0;
endfunction

// Dumps of a channel as received, in epoch order
function automatic void loop_dumps(input int channel, output record_t dumps[$]);
  dumps.delete();
  for (int k = 0; k < received[channel].size(); k++) begin
    if (record_kind(received[channel][k]) == KIND_DUMP) dumps.push_back(received[channel][k]);
  end
endfunction

// Waits for `count` dumps of every channel in the list
task automatic loop_wait_dumps(input int channels[$], input int unsigned count,
                               input longint unsigned samples, output bit ok);
  ok = 1'b1;
  foreach (channels[k]) begin
    if (ok) wait_dumps(channels[k], count, band_cycles(LOOP_BAND, samples), ok);
  end
endtask

// Per-dump figures of a channel, with +loop_trace
function automatic void loop_trace(input int channel, input int sat, input record_t dumps[$]);
  if (!$test$plusargs("loop_trace")) return;
  foreach (dumps[k]) begin
    int mode, phase, dll, rates, carrier_rate, slew_valid, slew;
    longint prompt;
    int unsigned code_rate;

    real true_hz;

    void'(kgl_dump_figures(channel, 32'(record_epoch(dumps[k])), mode, phase, dll, prompt, rates,
                           carrier_rate, code_rate, slew_valid, slew));
    true_hz = (sat >= 0) ? loop_true_hz(sat, dump_last_sample(dumps[k])) : 0.0;
    $display("tb_top: trace channel %0d epoch %0d flags 0x%02h mode %0d phase %.4f dll %0d prompt %0d early-late %.3f rate %.2f Hz true %.2f Hz code %0d slew %0d",
             channel, record_epoch(dumps[k]), dump_flags(dumps[k]), mode, real'(phase) / 65536.0,
             dll, prompt, loop_early_late(dumps[k]), loop_rate_hz(carrier_rate), true_hz,
             code_rate, slew_valid ? slew : 0);
  end
endfunction

// Stream model and channel model results at the end of a loop test
function automatic void loop_report();
  real carrier_hz;
  real code_hz;
  int clamp_carrier;
  int clamp_high;
  int clamp_low;

  kgl_rate_error_worst(carrier_hz, code_hz);
  if (!model_only) begin
    $display("tb_top: stream model: %0d dumps checked from the ring alone, %0d PHASE_LOCK mismatches, %0d CH_STATE reads",
             loop_stream_dumps, loop_stream_mismatches, loop_state_reads);
    if (loop_stream_dumps == 0) fail("the stream model saw no dump on the ring");
  end
  kgl_clamp_counts(clamp_carrier, clamp_high, clamp_low);
  $display("tb_top: model: prompt phase within %.2e cycle of atan2, rates within %.3f Hz (carrier) and %.3f Hz (code) of double-precision filters, rates clamped %0d (carrier), %0d (code at its largest), %0d (code at 0)",
           kgl_phase_error_worst(), carrier_hz, code_hz, clamp_carrier, clamp_high, clamp_low);
endfunction

// ============================================================================
// Tests
// ============================================================================

`include "top_loop_pull_in.svh"
`include "top_loop_cn0_steps.svh"
`include "top_loop_bump.svh"
`include "top_loop_tong.svh"
`include "top_loop_stage_merge.svh"
`include "top_loop_mid_group.svh"
`include "top_loop_occupancy.svh"
`include "top_loop_reset.svh"
`include "top_loop_rate_command.svh"
`include "top_loop_code_limit.svh"
`include "top_loop_tong_fraction.svh"
`include "top_epoch_end_loop.svh"

function automatic bit is_loop_test(input string name);
  case (name)
    "top_loop_pull_in", "top_loop_cn0_steps", "top_loop_bump", "top_loop_tong",
    "top_stage_merge", "top_loop_mid_group", "top_loop_occupancy", "top_loop_reset",
    "top_loop_rate_command", "top_loop_code_limit", "top_loop_tong_fraction",
    "top_epoch_end_loop":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_loop_test(input string name);
  case (name)
    "top_loop_pull_in":       test_loop_pull_in();
    "top_loop_cn0_steps":     test_loop_cn0_steps();
    "top_loop_bump":          test_loop_bump();
    "top_loop_tong":          test_loop_tong();
    "top_stage_merge":        test_stage_merge();
    "top_loop_mid_group":     test_loop_mid_group();
    "top_loop_occupancy":     test_loop_occupancy();
    "top_loop_rate_command":  test_loop_rate_command();
    "top_loop_code_limit":    test_loop_code_limit();
    "top_loop_tong_fraction": test_loop_tong_fraction();
    "top_epoch_end_loop":     test_epoch_end_loop();
    default:                  test_loop_reset();
  endcase
endtask
