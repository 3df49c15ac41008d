// ============================================================================
// top_time_pps.svh : PPS schedule, steps, skips, widths and clock stop
// ============================================================================

localparam int TIME_PPS_FAST_EDGES = 270;
localparam int TIME_STOP_CORE_CYCLES = 2000;

// Waits for the next edge of the schedule, produced or not, and returns
// just after it
task automatic time_pps_after_edge();
  longint unsigned edge_count;
  int unsigned qerr;

  void'(kgt_pps_next(edge_count, qerr));
  while (time_count < edge_count + 1) begin
    @(posedge adc_clk);
    #1;
  end
endtask

task automatic time_pps_edges_after(input int edges);
  repeat (edges) time_pps_after_edge();
endtask

task automatic time_pps_check_hold(input string what);
  logic        out = pps_out;
  logic        valid = pps_qerr_valid;
  logic [31:0] qerr = pps_qerr;

  repeat (6) begin
    #(2 * ADC_PERIOD_PS);
    if (pps_out !== out || pps_qerr_valid !== valid || pps_qerr !== qerr) begin
      fail($sformatf("%s: PPS ports changed while the ADC clock was stopped", what));
      return;
    end
  end
endtask

task automatic test_time_pps();
  longint unsigned edge_count;
  int unsigned qerr;
  int unsigned period = 900 + $urandom_range(300);
  int unsigned edges_before;
  longint unsigned start;
  int outcome;
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();

  // ==========================================================================
  // Fractional period, a run of edges
  // ==========================================================================

  time_pps_write(PPS_REG_PERIOD, period);
  time_pps_write(PPS_REG_FRACTION, $urandom);
  time_pps_write(PPS_REG_WIDTH, 1 + $urandom_range(100));
  time_pps_write(PPS_REG_CTRL, 32'h1);
  time_pps_arm(time_count + 300);
  time_pps_wait_edges(12);
  $display("tb_top: %0d PPS edges at period %0d and a fraction", kgt_pps_edges(), period);

  // ==========================================================================
  // Steps: one for the next edge, one written within 16 counts of an edge,
  // which applies from the edge after, and one that skips an edge
  // ==========================================================================

  time_pps_after_edge();
  time_pps_write(PPS_REG_STEP, 32'd57);
  time_pps_wait_edges(3);

  time_pps_wait_before(10);
  time_pps_write(PPS_REG_STEP, -32'sd33);
  time_pps_wait_edges(3);

  time_pps_after_edge();
  void'(kgt_pps_next(edge_count, qerr));
  edges_before = kgt_pps_edges();
  time_pps_write(PPS_REG_STEP, -32'(edge_count - time_count + 300));
  time_pps_wait_edges(2);
  $display("tb_top: step into the past skipped an edge, %0d edges since", kgt_pps_edges() -
           edges_before);

  // ==========================================================================
  // Period, fraction and width changed between edges
  // ==========================================================================

  time_pps_after_edge();
  period = 700 + $urandom_range(300);
  time_pps_write(PPS_REG_PERIOD, period);
  time_pps_write(PPS_REG_FRACTION, $urandom);
  time_pps_wait_edges(3);

  // A width longer than the period keeps the output high from edge to edge
  time_pps_after_edge();
  time_pps_write(PPS_REG_WIDTH, period + 50);
  time_pps_wait_edges(3);
  time_pps_after_edge();
  time_pps_write(PPS_REG_WIDTH, 200);
  time_pps_wait_edges(2);

  // ==========================================================================
  // ENABLE clear: the schedule runs on without pulses or numbers
  // ==========================================================================

  time_pps_after_edge();
  time_pps_write(PPS_REG_CTRL, 32'h0);
  edges_before = kgt_pps_edges();
  time_pps_edges_after(3);
  time_pps_write(PPS_REG_CTRL, 32'h1);
  time_pps_wait_edges(2);
  if (kgt_pps_edges() != edges_before + 2) fail("PPS edges counted while ENABLE was clear");

  // ==========================================================================
  // Clock stopped while the pulse is high: the ports hold, and a pending
  // TIC and an armed one wait for their counts
  // ==========================================================================

  time_pps_after_edge();
  wait_adc(20);
  time_tic_now(outcome);
  if (outcome != KGT_TIC_SET) fail("TIC_NOW before the clock stop refused");
  time_tic_arm(latest_high() + 9000);
  time_adc_clock(1'b0);
  time_pps_check_hold("pulse high");
  wait_core(TIME_STOP_CORE_CYCLES);
  time_adc_clock(1'b1);
  time_pps_wait_edges(2);
  time_wait_done(2, 2 * TIME_DONE_CYCLES, ok);

  // ==========================================================================
  // A new arm replaces the schedule, and one in the past skips edges until
  // the next is at least 16 counts ahead
  // ==========================================================================

  time_pps_after_edge();
  time_pps_arm(time_count + 500);
  time_pps_wait_edges(3);
  time_pps_after_edge();
  start = time_count - 5 * longint'(period) - 500;
  time_pps_arm(start);
  time_pps_wait_edges(3);

  // ==========================================================================
  // The shortest period, past 255 edges
  // ==========================================================================

  time_pps_after_edge();
  time_pps_write(PPS_REG_PERIOD, 10);
  time_pps_write(PPS_REG_WIDTH, 0);
  time_pps_write(PPS_REG_FRACTION, $urandom);
  time_pps_wait_edges(TIME_PPS_FAST_EDGES);

  time_pps_after_edge();
  time_pps_write(PPS_REG_CTRL, 32'h0);
  wait_core(6 * TIME_DRAIN_CYCLES);
  time_drain_once();
  time_dropped_check("at the end");
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_PPS, 32'(1) << INT_PPS);
  if (kgt_records(KIND_PPS) < kgt_pps_edges() * 9 / 10) begin
    fail($sformatf("%0d PPS records for %0d edges", kgt_records(KIND_PPS), kgt_pps_edges()));
  end
  time_test_end("top_time_pps");
endtask
