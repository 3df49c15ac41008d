// ============================================================================
// top_clock_stop.svh : ADC clock stopping and restarting
// ============================================================================

// The document gives no figure for the sample crossing and the interrupt
// register, so the bound seen at the ports allows ten core cycles beyond the
// watchdog's own four.
localparam int LOST_SLACK_CYCLES = 4;
localparam int LOST_PORT_CYCLES = 10;

// No delivery latency is given either, and samples taken before a stop can
// wait on the ADC side for the next edge. Two are allowed to wait there.
localparam int ADC_HELD_SAMPLES = 2;

// ============================================================================
// Helpers
// ============================================================================

typedef struct {
  logic [31:0] status;
  logic [63:0] restart_count;
} timebase_state_t;

task automatic read_timebase_state(output timebase_state_t state);
  logic [31:0] count_low;
  logic [31:0] count_high;

  u_axil.read(REG_SAMPLE_STATUS, state.status);
  u_axil.read(REG_RESTART_COUNT_LO, count_low);
  u_axil.read(REG_RESTART_COUNT_HI, count_high);
  state.restart_count = {count_high, count_low};
endtask

task automatic read_latest_count(output longint unsigned latest);
  logic [31:0] count_low;
  logic [31:0] count_high;

  u_axil.read(REG_LATEST_COUNT_LO, count_low);
  u_axil.read(REG_LATEST_COUNT_HI, count_high);
  latest = {count_high, count_low};
endtask

// Stops the ADC clock just after a rising edge and returns the core cycles
// from that edge until irq_error is seen high, or 0 if it stays low for
// `limit` cycles.
task automatic stop_adc_clock(input int unsigned limit, output int unsigned elapsed);
  @(posedge adc_clk);
  adc_clock_run = 1'b0;
  elapsed = 0;
  for (int unsigned cycle = 1; cycle <= limit; cycle++) begin
    @(posedge core_clk);
    if (irq_error === 1'b1) begin
      elapsed = cycle - 1;
      return;
    end
  end
endtask

task automatic start_adc_clock();
  adc_clock_run = 1'b1;
  @(posedge adc_clk);
endtask

task automatic check_lost_delay(input int unsigned elapsed, input int unsigned timeout,
                                input string what);
  $display("tb_top: %s: irq_error %0d core cycles after the last sample, timeout %0d", what,
           elapsed, timeout);
  if (elapsed == 0) begin
    fail($sformatf("%s: no CLOCK_LOST interrupt", what));
  end else if (elapsed < timeout || elapsed > timeout + LOST_SLACK_CYCLES + LOST_PORT_CYCLES) begin
    fail($sformatf(
         "%s: CLOCK_LOST interrupt %0d core cycles after the last sample, timeout %0d",
         what,
         elapsed,
         timeout
         ));
  end
endtask

// The count, restarts and restart count run on across a stop
task automatic check_no_restart(input timebase_state_t earlier, input string what);
  timebase_state_t now;

  read_timebase_state(now);
  if (now.status[31:16] != earlier.status[31:16]) begin
    fail($sformatf(
         "%s: restarts went from %0d to %0d", what, earlier.status[31:16], now.status[31:16]));
  end
  if (now.restart_count != earlier.restart_count) begin
    fail($sformatf(
         "%s: restart count went from %0d to %0d", what, earlier.restart_count, now.restart_count));
  end
  if (!now.status[SAMPLE_STATUS_OPEN]) fail($sformatf("%s: timebase closed", what));
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_TIMEBASE);
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_clock_stop();
  int unsigned windows = 2;
  int unsigned timeout;
  int unsigned elapsed;
  int unsigned stopped;
  int unsigned hold;
  longint unsigned latest;
  longint unsigned write_start;
  longint unsigned write_end;
  longint unsigned c0;
  logic [31:0] data;
  timebase_state_t state;

  void'($value$plusargs("windows=%d", windows));
  build_sky();
  choose_sample_settings();
  u_adc.enable = 1'b1;

  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);

  timeout = 200 + $urandom_range(600);
  u_axil.write(REG_SAMPLE_TIMEOUT, timeout);
  u_axil.write(REG_INT_MASK, 32'(1) << INT_CLOCK_LOST);
  configure_sample_path();
  open_timebase();
  compare_windows(windows, 1'b1);
  read_timebase_state(state);
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);

  // ==========================================================================
  // Stop shorter than the timeout
  // ==========================================================================

  stop_adc_clock(timeout / 2, elapsed);
  start_adc_clock();
  if (elapsed != 0) fail($sformatf("CLOCK_LOST after a stop of %0d cycles", timeout / 2));
  wait_core(LOST_PORT_CYCLES);
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_CLOCK_LOST);
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0, 32'(1) << SAMPLE_STATUS_CLOCK_LOST);

  // ==========================================================================
  // Stops longer than the timeout
  // ==========================================================================

  for (int stop = 0; stop < 2; stop++) begin
    string what = $sformatf("stop %0d", stop + 1);

    wait_adc($urandom_range(2000));
    stop_adc_clock(timeout + LOST_SLACK_CYCLES + LOST_PORT_CYCLES + 64, elapsed);
    check_lost_delay(elapsed, timeout, what);

    u_axil.read_expect(REG_SAMPLE_STATUS, 32'h3, 32'h3);
    u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_CLOCK_LOST, 32'(1) << INT_CLOCK_LOST);
    read_latest_count(latest);
    if (latest + 1 > u_monitor.count || latest + 1 + ADC_HELD_SAMPLES < u_monitor.count) begin
      fail($sformatf(
           "%s: LATEST_COUNT %0d with the clock stopped after count %0d",
           what,
           latest,
           u_monitor.count - 1
           ));
    end else if (latest + 1 != u_monitor.count) begin
      $display("tb_top: %s: LATEST_COUNT %0d, %0d below the last count taken", what, latest,
               u_monitor.count - 1 - latest);
    end
    stopped = latest;

    // Held for a while longer, with the interrupt level held
    hold = 500 + $urandom_range(2500);
    for (int unsigned cycle = 0; cycle < hold; cycle++) begin
      @(posedge core_clk);
      if (irq_error !== 1'b1) begin
        fail($sformatf("%s: irq_error fell with the clock stopped", what));
        break;
      end
    end

    start_adc_clock();
    u_axil.poll(REG_SAMPLE_STATUS, 32'h2, 32'h0, 50, data);
    check_no_restart(state, what);
    read_latest_count(latest);
    if (latest <= stopped) begin
      fail($sformatf("%s: LATEST_COUNT %0d after the restart, not above %0d", what, latest, stopped
           ));
    end
    check_latest_count();

    // The status bit holds until cleared
    u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_CLOCK_LOST, 32'(1) << INT_CLOCK_LOST);
    if (irq_error !== 1'b1) fail($sformatf("%s: irq_error fell before the clear", what));
    u_axil.write(REG_INT_STATUS, 32'(1) << INT_CLOCK_LOST);
    wait_core(LOST_PORT_CYCLES);
    if (irq_error !== 1'b0) fail($sformatf("%s: irq_error still high after the clear", what));
  end

  // Statistics carry on across the stops, bit for bit
  compare_windows(3 * windows, 1'b1);
  check_no_restart(state, "after the stops");

  // ==========================================================================
  // ENABLE cleared and set with the clock stopped
  // ==========================================================================

  stop_adc_clock(timeout + LOST_SLACK_CYCLES + LOST_PORT_CYCLES + 64, elapsed);
  check_lost_delay(elapsed, timeout, "stop before ENABLE is cleared");
  u_monitor.stop();
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0, 32'h3);
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  wait_core(2 * timeout);
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0, 32'h3);
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_CLOCK_LOST);
  if (irq_error !== 1'b0) fail("irq_error high with ENABLE clear");

  // The watchdog counts from the setting of ENABLE without any sample
  read_sequence_bases(1'b1, 1'b1);
  sync_agc_gain();
  write_start = u_watchdog.cycles;
  u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  write_end = u_watchdog.cycles;
  elapsed   = 0;
  for (int unsigned cycle = 0; cycle < timeout + 200; cycle++) begin
    @(posedge core_clk);
    if (irq_error === 1'b1) begin
      elapsed = u_watchdog.cycles - write_start;
      break;
    end
  end
  $display("tb_top: irq_error %0d core cycles after the write of ENABLE began (%0d to respond)",
           elapsed, write_end - write_start);
  if (elapsed < timeout ||
      elapsed > timeout + (write_end - write_start) + LOST_SLACK_CYCLES + LOST_PORT_CYCLES) begin
    fail($sformatf("CLOCK_LOST %0d core cycles after ENABLE was set, timeout %0d", elapsed, timeout
         ));
  end
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h2, 32'h3);

  // The clock returns and the timebase opens
  stopped = u_monitor.count;
  start_adc_clock();
  wait_adc(16);
  u_axil.read_expect(REG_SAMPLE_STATUS, {state.status[31:16] + 16'd1, 16'h0001}, 32'hFFFF_0003);
  read_restart_count(stopped, u_monitor.count, c0);
  u_monitor.start(c0, sample_settings.nco[0], sample_settings.nco[1], sample_settings.nco[2]);
  compare_windows(windows, 1'b1);
  check_latest_count();
endtask
