// ============================================================================
// top_time_tic_closed.svh : TICs armed and requested while the timebase is closed
// ============================================================================

localparam int CLOSED_PASSED_COUNTS = 6000;
localparam int CLOSED_AHEAD_COUNTS = 30000;

task automatic time_tic_closed_status(input int number, input string what);
  logic [31:0] status;

  u_axil.read(REG_TIC_STATUS, status);
  if (!status[TIC_STATUS_ARMED] || status[1:0] != 2'd0 || int'(status[15:8]) != number) begin
    fail($sformatf(
         "%s: TIC_STATUS 0x%08h, armed with NUMBER %0d and nothing pending expected",
         what,
         status,
         number
         ));
  end
endtask

task automatic test_time_tic_closed();
  int none[$];
  int channels[$];
  int outcome;
  int done;
  int number;
  logic [31:0] status;
  longint unsigned next;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  fw_load_random_code(TIME_CODE_WORDS);

  // ==========================================================================
  // Closed past the armed count: TIC_NOW refused, the armed TIC waits
  // ==========================================================================

  time_restart_begin();
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  wait_core(200);
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0, 32'h1);
  number = kgt_tic_number();
  time_tic_now(outcome);
  u_axil.read(REG_TIC_STATUS, status);
  if (outcome != KGT_TIC_REFUSED || !status[TIC_STATUS_REFUSED] || int'(status[15:8]) != number)
    fail($sformatf("TIC_NOW while closed: outcome %0d, TIC_STATUS 0x%08h", outcome, status));
  u_axil.write(REG_TIC_STATUS, 32'(1) << TIC_STATUS_REFUSED);

  next = latest_high() + 2000;
  time_tic_arm(next);
  time_wait_count(next + CLOSED_PASSED_COUNTS);
  time_tic_closed_status(number, "closed past the armed count");

  // The one-shot TIC stays armed through the restart and, its count passed,
  // is set as the timebase opens
  done = kgt_records(KIND_TIC_DONE);
  time_restart_finish(none, 1'b1, ok);
  if (!ok) return;
  time_wait_done(done + 1, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  if (kgt_tic_number() != number + 1)
    fail($sformatf("TIC number %0d after the opening", kgt_tic_number()));
  time_tic_status_check("after the passed TIC");

  // ==========================================================================
  // Armed while closed with its count ahead, and channels pending on it
  // ==========================================================================

  time_restart_begin();
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  wait_core(200);
  number = kgt_tic_number();
  next   = latest_high() + CLOSED_AHEAD_COUNTS;
  time_tic_arm(next);
  wait_core(3000);
  time_tic_closed_status(number, "closed before the armed count");
  done = kgt_records(KIND_TIC_DONE);
  time_restart_finish(none, 1'b1, ok);
  if (!ok) return;
  time_start_channels(0, 1, 2, channels);
  time_wait_started(channels, ok);
  if (!ok) return;
  time_tic_closed_status(number, "open before the armed count");
  time_wait_done(done + 1, 3 * TIME_DONE_CYCLES, ok);
  if (!ok) return;
  foreach (channels[k]) begin
    int state = kgt_tic_channel(kgt_tic_number(), channels[k]);

    if (state < 0 || (state & 3) == 0 || !state[2] || state[3]) begin
      fail($sformatf("channel %0d: state %0d against the TIC armed while closed", channels[k], state
           ));
    end
  end
  time_tic_status_check("after the TIC armed while closed");

  stop_channels(channels, 8'd2, ok);
  if (!ok) return;
  foreach (channels[k]) check_dump_sequence(channels[k], 1'b1);
  channel_test_end();
  time_test_end("top_time_tic_closed");
endtask
