// ============================================================================
// top_time_event.svh : event tags at every phase, bursts and clock stops
// ============================================================================

localparam int TIME_PHASES = 48;
localparam int TIME_BURST_EVENTS = 40;
localparam int TIME_WRAP_EVENTS = 260;
localparam int TIME_STOP_PERIODS = 12;

// Stops the ADC clock a little after an edge, or starts it again
task automatic time_adc_clock(input bit run);
  if (!run) begin
    @(posedge adc_clk);
    #(ADC_PERIOD_PS / 4);
  end
  adc_clock_run = run;
endtask

task automatic test_time_event();
  int unsigned offsets[$];
  int unsigned near_edge[8];
  int records_before;

  build_sky();
  choose_sample_settings();
  time_test_start();
  time_event_enable(1'b1);

  // ==========================================================================
  // Every phase of the ADC clock, and within 2 ns of either edge
  // ==========================================================================

  near_edge = '{0, 300, 1500, 1999, 2001, ADC_PERIOD_PS - 2001, ADC_PERIOD_PS - 1999,
                ADC_PERIOD_PS - 300};
  for (int k = 0; k < TIME_PHASES; k++) begin
    offsets.push_back(k * ADC_PERIOD_PS / TIME_PHASES + $urandom_range(ADC_PERIOD_PS / TIME_PHASES - 1));
  end
  foreach (near_edge[k]) offsets.push_back(near_edge[k]);
  offsets.shuffle();
  foreach (offsets[k]) time_event(offsets[k], 2 + $urandom_range(2), 2 + $urandom_range(3));
  wait_core(4 * TIME_DRAIN_CYCLES);
  $display("tb_top: %0d events at %0d phases, %0d records", offsets.size(), offsets.size(),
           kgt_records(KIND_EVENT));

  // ==========================================================================
  // No tags while ENABLE is clear
  // ==========================================================================

  records_before = kgt_records(KIND_EVENT);
  time_event_enable(1'b0);
  repeat (5) time_event($urandom_range(ADC_PERIOD_PS - 1), 2, 2);
  time_event_enable(1'b1);
  wait_core(4 * TIME_DRAIN_CYCLES);
  if (kgt_records(KIND_EVENT) != records_before)
    fail($sformatf("%0d event records while ENABLE was clear", kgt_records(KIND_EVENT) - records_before));

  // ==========================================================================
  // A burst with the ring held fills the FIFO
  // ==========================================================================

  records_before = kgt_records(KIND_EVENT);
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h0);
  repeat (TIME_BURST_EVENTS) time_event($urandom_range(ADC_PERIOD_PS - 1), 2, 2);
  wait_core(200);
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h1);
  wait_core(6 * TIME_DRAIN_CYCLES);
  time_drain_once();
  $display("tb_top: burst of %0d events with the ring held left %0d records",
           TIME_BURST_EVENTS, kgt_records(KIND_EVENT) - records_before);
  if (kgt_records(KIND_EVENT) - records_before >= TIME_BURST_EVENTS)
    fail("no event of the burst was dropped with the ring held");
  time_dropped_check("after the burst");

  // ==========================================================================
  // Event numbers past 255
  // ==========================================================================

  repeat (TIME_WRAP_EVENTS) time_event($urandom_range(ADC_PERIOD_PS - 1), 2, 2);

  // ==========================================================================
  // ADC clock stopped: an edge that rose during the stop is tagged at the
  // first edge after it, one that rose and fell is lost
  // ==========================================================================

  time_adc_clock(1'b0);
  #(TIME_STOP_PERIODS * ADC_PERIOD_PS);
  event_in = 1'b1;
  #(TIME_STOP_PERIODS * ADC_PERIOD_PS);
  time_adc_clock(1'b1);
  @(posedge adc_clk);
  #1;
  kgt_event_edge(time_count, time_count);
  wait_adc(3);
  event_in = 1'b0;
  wait_adc(3);

  time_adc_clock(1'b0);
  #(TIME_STOP_PERIODS * ADC_PERIOD_PS);
  event_in = 1'b1;
  #(TIME_STOP_PERIODS * ADC_PERIOD_PS);
  event_in = 1'b0;
  #(TIME_STOP_PERIODS * ADC_PERIOD_PS);
  time_adc_clock(1'b1);
  wait_adc(4);
  repeat (4) time_event($urandom_range(ADC_PERIOD_PS - 1), 2, 2);

  wait_core(6 * TIME_DRAIN_CYCLES);
  time_drain_once();
  time_dropped_check("at the end");
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_EVENT, 32'(1) << INT_EVENT);
  time_test_end("top_time_event");
endtask
