// ============================================================================
// top_loop_tong_fraction.svh : Tong steps with a fraction on minimum epochs
// ============================================================================

localparam int TONG_FRACTION_LENGTH = 512;
localparam int TONG_FRACTION_STEP = 224;
localparam int TONG_FRACTION_DUMPS = 14;

// Tong search on noise, with a threshold no dump reaches, so every counted
// dwell is dismissed and the loop slews by 0.875 chip at e + 2. On epochs of
// 512 chips at 0.5 chip a sample each slew leaves R at the minimum with a
// nonzero s_f, so every slewed epoch is lengthened and no dump holds fewer
// than 1,024 samples.
task automatic test_loop_tong_fraction();
  channel_words_t words;
  int channel_list[$] = '{0};
  int slews = 0;
  int status;
  bit ok;

  build_sky();
  choose_sample_settings();
  loop_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  random_channel_words(LOOP_BAND, TONG_FRACTION_LENGTH, 1, BAND_MAX_CODE_RATE[LOOP_BAND],
                       CODE_WORDS_RANDOM, words);
  words[CH_CTRL][8:7] = 2'(LOOP_TONG);
  words[CH_START_CHIP] = {8'd0, 1'b0, 7'($urandom_range(words[CH_SECONDARY][7:0] - 1)), 16'd0};
  words[CH_START_FRACTION] = 32'h4000_0000;
  words[LOOP_CH_TONG] = {16'(TONG_FRACTION_STEP), 8'd255, 8'd1};
  words[LOOP_CH_THRESHOLD] = 32'hFFFF_FFFF;
  loop_start(0, words, ((feed_newest[LOOP_BAND] >> 10) + 3) << 10 | 1, 0,
             BAND_MIN_CHIPS[LOOP_BAND]);
  wait_status(0, 1, 20000, status, ok);
  if (!ok) return;
  loop_wait_dumps(channel_list, TONG_FRACTION_DUMPS, TONG_FRACTION_DUMPS * 2100 + 8192, ok);
  if (!ok) return;
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);

  begin
    record_t dumps[$];

    check_dump_sequence(0, 1'b1);
    loop_dumps(0, dumps);
    foreach (dumps[d]) begin
      if (dump_count(dumps[d]) < BLOCK_SAMPLES) begin
        fail($sformatf("%s, fewer than %0d samples", record_text(dumps[d]), BLOCK_SAMPLES));
      end
      if (dump_flags(dumps[d]).slew) begin
        slews++;
        if (dump_count(dumps[d]) < 2 * BLOCK_SAMPLES - 2) begin
          fail($sformatf(
               "%s: a slewed epoch left at the minimum with a fraction, not lengthened",
               record_text(
                   dumps[d]
               )
               ));
        end
      end
    end
    $display("tb_top: %0d dumps, %0d slewed by the Tong step", dumps.size(), slews);
    if (slews < 2) fail("fewer than two Tong steps");
  end
  channel_test_end();
  loop_report();
endtask
