// ============================================================================
// top_loop_code_carry.svh : code sum carrying past 2^26 at the largest rate
// ============================================================================

import "DPI-C" function void kgl_code_carry_counts(
  output int at_limit,
  output int carries
);

localparam int CARRY_CHANNELS = 4;
localparam int CARRY_LENGTH = 1023;
localparam real CARRY_SAMPLES = 2046.0;
localparam int CARRY_ENTRY = 4;
localparam int CARRY_DUMPS = 24;
localparam int CARRY_CHECK_EVERY = 4;
localparam int CARRY_SWITCH_EPOCH = 6;
localparam int CARRY_MIN_CASES = 60;

// Every L5/E5a sample is blanked, so each dump is zero and its
// discriminators are 0. The loops then hold their start rates, and the code
// sum of every update is c + A(Rc) + 2^15 exactly. A start at the largest
// code rate with a negative carrier rate puts c at its limit, whose low 26
// bits are all ones, so the code rate depends on the carry out of them.
//   channel 0: A(Rc) of -1,024,000, code rate 2^31 - 16
//   channel 1: random aiding and negative carrier rate
//   channel 2: A(Rc) of -1, code rate 2^31 - 1
//   channel 3: as channel 0, then a positive carrier rate by command, so
//              the sum lands just past 2^47 and the carry alone reaches 2^31
task automatic test_loop_code_carry();
  channel_words_t words;
  loop_gains_t gains;
  bw_entry_t entry;
  logic [127:0] image[$];
  logic [31:0] aiding[CARRY_CHANNELS];
  logic [31:0] carrier[CARRY_CHANNELS];
  int channel_list[$];
  int status;
  int at_limit;
  int carries;
  bit ok;

  build_sky();
  choose_sample_settings();
  sample_settings.blank_enable[LOOP_BAND] = 1;
  sample_settings.threshold[LOOP_BAND] = 0;
  sample_settings.hold[LOOP_BAND] = 0;
  kgl_reset();
  loop_monitor_clear();
  foreach (loop_watch[channel]) loop_watch[channel] = 1'b0;
  channel_test_start();
  repeat (LOOP_ZERO_WORDS) image.push_back('0);
  fw_load_code(0, image);

  gains = loop_plain_design(0.0624, 0.01, 0.1);
  entry = loop_entry(gains, CARRY_SAMPLES);
  entry[6] = loop_word(0.01 * 4294967296.0 / CARRY_SAMPLES);
  fw_bw_entry(CARRY_ENTRY, entry);

  aiding[0]  = 32'h0400_0000;
  carrier[0] = -32'sd1000;
  aiding[1]  = $urandom;
  carrier[1] = -32'($urandom_range(1 << 20, 1));
  aiding[2]  = 32'd1;
  carrier[2] = -32'sd1000;
  aiding[3]  = 32'h0400_0000;
  carrier[3] = -32'sd1000;
  for (int channel = 0; channel < CARRY_CHANNELS; channel++) begin
    random_channel_words(LOOP_BAND, CARRY_LENGTH, 1, BAND_MAX_CODE_RATE[LOOP_BAND], LOOP_ZERO_WORDS,
                         words);
    words[CH_CTRL][8:7] = 2'(LOOP_TRACKING);
    words[CH_CTRL][23:16] = 8'(CARRY_ENTRY);
    words[LOOP_CH_AIDING] = aiding[channel];
    words[CH_START_CARRIER_RATE] = carrier[channel];
    loop_start(channel, words, future_start(LOOP_BAND, 3, $urandom_range(7)), 0,
               BAND_MIN_CHIPS[LOOP_BAND]);
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_status(k, 1, 20000, status, ok);
    if (!ok) return;
  end
  loop_push(3, OPCODE_CARRIER_RATE, 0, 8'd2, CARRY_SWITCH_EPOCH, {32'd0, 32'sd1000});

  // Rates in use against the model while the channels run
  for (int dumps = CARRY_CHECK_EVERY; dumps <= CARRY_DUMPS; dumps += CARRY_CHECK_EVERY) begin
    loop_wait_dumps(channel_list, dumps, (CARRY_CHECK_EVERY + 3) * 2100 + 8192, ok);
    if (!ok) return;
    foreach (channel_list[k]) begin
      loop_check_rates(k, BAND_MAX_CODE_RATE[LOOP_BAND], carrier[k]);
      loop_check_state(k, $sformatf("after %0d dumps", dumps));
    end
  end
  wait_status(3, 2, 20000, status, ok);
  if (ok && status != STATUS_APPLIED)
    fail($sformatf("CARRIER_RATE of channel 3: status %0d", status));
  stop_channels(channel_list, 8'd3, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) check_dump_sequence(k, 1'b1);

  kgl_code_carry_counts(at_limit, carries);
  $display(
      "tb_top: model: %0d updates with c at its limit, %0d of them depending on the carry past 2^26",
      at_limit, carries);
  if (carries < CARRY_MIN_CASES) begin
    fail($sformatf(
         "only %0d updates depended on the carry past 2^26, %0d wanted", carries, CARRY_MIN_CASES));
  end
  channel_test_end();
  loop_report();
endtask
