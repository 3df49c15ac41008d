// ============================================================================
// top_random_mix_tic.svh : mixed traffic with TICs and a timebase restart
// ============================================================================

localparam int MIX_TIC_AHEAD_MAX = 20_000;
localparam int MIX_TIC_PERIOD_MAX = 30_000;
localparam longint unsigned MIX_RESTART_STOP_CYCLES = 40_000;

// Measurement ring, time model and its service processes, once the timebase
// is open. The ring is still disabled when the timebase opens, so the
// timebase record waits for it and lands when it is enabled. The PPS and
// event ports are left unwatched, as the mix drives neither.
task automatic mix_time_setup();
  kgt_reset(NUM_CHANNELS);
  for (int channel = 0; channel < NUM_CHANNELS; channel++) time_stop_reported[channel] = 1'b0;
  time_ring_setup();
  time_drain_on = 1'b1;
  time_note_restart();
  time_tic_watch = 1'b1;
  fork
    time_drain();
    time_service();
  join_none
endtask

// TIC_NOW, a one-shot armed TIC, or the start or end of a periodic series
task automatic mix_tic_action();
  int outcome;

  mix_tic_actions++;
  case ($urandom_range(3))
    0: time_tic_now(outcome);
    1, 2: time_tic_arm(latest_high() + 64 + $urandom_range(MIX_TIC_AHEAD_MAX));
    default: begin
      if (time_periodic) begin
        time_tic_ctrl(1'b0);
      end else begin
        time_tic_period(8192 + $urandom_range(MIX_TIC_PERIOD_MAX));
        time_tic_ctrl(1'b1);
        time_tic_arm(latest_high() + 64 + $urandom_range(MIX_TIC_AHEAD_MAX));
      end
    end
  endcase
endtask

// Restart by SAMPLE_CTRL.ENABLE with channels running. Each stops with
// TIMEBASE, or with COMMAND where its STOP came first, and the runs close
// and start again in the traffic that follows. Opening the timebase clears
// every INT_STATUS bit, so the final checks take the refusals and overruns
// counted around that clear.
task automatic mix_timebase_restart();
  int running[$];
  bit ok;
  logic [31:0] overruns;

  mix_background_stop();
  foreach (mix_used[k]) if (mix_running(mix_used[k])) running.push_back(mix_used[k]);

  time_restart_begin();
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  wait_core(200);
  feed_running = 1'b0;
  u_axil.read(REG_OVERRUN_COUNT, overruns);
  mix_overruns_cleared_low = overruns;
  fw_open_timebase(timebase_count);
  u_axil.read(REG_OVERRUN_COUNT, overruns);
  mix_overruns_cleared_high = overruns;
  mix_refused_cleared = mix_refused;
  time_note_restart();
  time_tic_watch  = 1'b1;
  time_drain_hold = 1'b0;
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_TIMEBASE, 32'(1) << INT_TIMEBASE);
  foreach (running[k]) begin
    int channel = running[k];

    wait_stop(channel, MIX_RESTART_STOP_CYCLES, ok);
    if (ok && stop_reason[channel] != STOP_TIMEBASE &&
        !(stop_reason[channel] == STOP_COMMAND && mix_stop_pushed[channel])) begin
      fail($sformatf("channel %0d: stop reason %0d at a timebase restart", channel,
                     stop_reason[channel]));
    end
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  kgm_chan_timebase();
  feed_from(timebase_count);
  mix_timebase_restarts++;
  $display("tb_top: timebase restart with %0d channels running", running.size());

  mix_quiet = 1'b0;
  mix_acq_stop = 1'b0;
  mix_acq_done = 1'b0;
  mix_backpressure_done = 1'b0;
  fork
    mix_backpressure();
    mix_acquisition();
  join_none
endtask

task automatic test_random_mix_tic();
  mix_far_only = 1'b1;
  mix_tics = 1'b1;
  mix_restart_timebase = 1'b1;
  mix_check_overruns = 1'b1;
  mix_check_rates = 1'b1;
  mix_traffic_cycles = MIX_VARIANT_TRAFFIC_CYCLES;
  mix_reuse_tags = 1'b1;
  mix_early_stops = 1'b1;
  test_random_mix(1'b0);
  time_test_end("top_random_mix_tic");
  $display("tb_top: %0d TIC actions, %0d timebase restarts in the traffic", mix_tic_actions,
           mix_timebase_restarts);
  if (kgt_records(KIND_TIC_LATCH) == 0) fail("no TIC latch record was written");
  if (mix_timebase_restarts == 0) fail("no timebase restart was made");
endtask
