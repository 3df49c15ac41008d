// ============================================================================
// tb_acq_engine_hold.svh : searches behind a held record sink
// ============================================================================

// One-block searches of 1,024 points give a bin result every frame. Their
// spectrum is of a 511-chip memory code, because a build spans at most N / 2
// chips.
localparam int HOLD_LOG2 = 10;
localparam int HOLD_SLOT = 3;
localparam int HOLD_FRAME_CYCLES = (1 << HOLD_LOG2) / 2;
localparam int HOLD_STALL_CYCLES = 24 * HOLD_FRAME_CYCLES;
localparam int HOLD_WAIT_LIMIT = 400000;

task automatic build_hold_slot();
  record_t final_record;
  int      bin_count;

  cfg.size_log2  = 4'(HOLD_LOG2);
  cfg.cache_slot = 4'(HOLD_SLOT);
  cfg.code[1]    = 32'h0001_01FF;
  run_job(2, final_record, bin_count);
  if (final_record[3:0] !== 4'hC || final_record[23:16] > 8'd3) begin
    fail("1,024-point spectrum build");
  end
  cfg.blocks      = 4'd1;
  cfg.bin_records = 1'b1;
endtask

// Reads the ring out once the sink has been full, with a record on offer,
// for the given number of cycles
task automatic release_after_stall(input int cycles);
  longint limit = cycle + HOLD_WAIT_LIMIT;
  int     waited = 0;

  while (waited < cycles && cycle < limit) begin
    @(posedge clk);
    waited = (sink_room == 0 && acq_records.valid) ? waited + 1 : 0;
  end
  if (waited < cycles) fail("the held sink never filled");
  sink_room = -1;
endtask

function automatic void check_aborted_summary(input record_t final_record, input int status_code,
                                              input string what);
  if (final_record[3:0] !== 4'h9 || final_record[23:16] !== 8'(status_code) ||
      final_record[167:32] !== '0) begin
    fail($sformatf("%s: final record of kind %0h, status %0d, fields %0h", what,
                   final_record[3:0], final_record[23:16], final_record[167:32]));
  end
endfunction

// ============================================================================
// Full ring
// ============================================================================

// A ring of R + 1 slots that firmware reads only once the search has
// stalled, for B = R + 6, R + 7 and R + 8 bins. Every bin keeps its record.
task automatic test_ring_hold();
  int      held[$] = '{1, 3, 7, 15, 31};
  record_t final_record;
  int      bin_count;

  build_hold_slot();
  foreach (held[h]) begin
    for (int extra = 6; extra <= 8; extra++) begin
      int    bin_total = held[h] + extra;
      string what = $sformatf("%0d bins behind a ring of %0d slots", bin_total, held[h] + 1);

      cfg.doppler_bins = 6'(bin_total);
      sink_room = held[h];
      fork
        run_job(1, final_record, bin_count);
        release_after_stall(HOLD_STALL_CYCLES);
      join
      if (final_record[3:0] !== 4'h9 || final_record[23:16] > 8'd3) begin
        fail($sformatf("%s: final record of kind %0h, status %0d", what, final_record[3:0],
                       final_record[23:16]));
      end
      if (bin_count != bin_total) fail($sformatf("%s: %0d bin records", what, bin_count));
      $display("tb_acq_engine: %s: %0d bin records and the summary", what, bin_count);
    end
  end
  cfg.doppler_bins = 6'd3;
endtask

// ============================================================================
// Abort with results waiting
// ============================================================================

// A search of R + 6 bins behind a ring of R + 1 slots, ended by ABORT or a
// restart once the peak unit holds the given number of finished results.
// The ring is read after the search path has been cleared.
task automatic stop_when_waiting(input int waiting, input bit by_restart, output int seen);
  longint limit = cycle + HOLD_WAIT_LIMIT;

  seen = 0;
  while (int'(dut.u_peak.results_count) < waiting && cycle < limit) @(posedge clk);
  if (cycle >= limit) begin
    fail($sformatf("%0d results never waited", waiting));
    sink_room = -1;
    return;
  end
  seen = int'(dut.u_peak.results_count);
  if (by_restart) restart <= 1'b1;
  else abort_job <= 1'b1;
  @(posedge clk);
  restart   <= 1'b0;
  abort_job <= 1'b0;
  while (!dut.path_clear && cycle < limit) @(posedge clk);
  repeat (200) @(posedge clk);
  sink_room = -1;
endtask

task automatic test_abort_waiting();
  int      held[$] = '{1, 3, 7};
  record_t final_record;
  int      bin_count;

  build_hold_slot();
  foreach (held[h]) begin
    for (int waiting = 2; waiting <= 5; waiting++) begin
      for (int by_restart = 0; by_restart < 2; by_restart++) begin
        int    bin_total = held[h] + 6;
        int    seen;
        string what = $sformatf("%s with %0d results waiting behind a ring of %0d slots",
                                by_restart ? "restart" : "abort", waiting, held[h] + 1);

        cfg.doppler_bins = 6'(bin_total);
        sink_room = held[h];
        fork
          run_job(1, final_record, bin_count);
          stop_when_waiting(waiting, 1'(by_restart), seen);
        join
        check_aborted_summary(final_record, by_restart ? 1 : 2, what);
        if (bin_count < held[h] || bin_count > bin_total) begin
          fail($sformatf("%s: %0d bin records", what, bin_count));
        end
        $display("tb_acq_engine: %s: %0d waited, %0d bin records", what, seen, bin_count);
      end
    end
  end
  cfg.doppler_bins = 6'd3;
endtask

// ============================================================================
// Abort in the last bin's own pass
// ============================================================================

// ABORT placed around the end of the pass that closes the last bin, so that
// its result and the summary are formed while the search path drains
task automatic test_abort_final_scan();
  record_t final_record;
  int      bin_count;
  int      aborted = 0;

  build_hold_slot();
  cfg.doppler_bins = 6'd3;
  sink_room = -1;
  for (int offset = HOLD_FRAME_CYCLES - 96; offset <= HOLD_FRAME_CYCLES + 32; offset += 4) begin
    string what = $sformatf("abort %0d cycles into the last bin's pass", offset);

    fork
      run_job(1, final_record, bin_count);
      begin
        while (dut.u_accum.state_q != 2'd2) @(posedge clk);
        repeat (offset) @(posedge clk);
        abort_job <= 1'b1;
        @(posedge clk);
        abort_job <= 1'b0;
      end
    join
    if (final_record[23:16] inside {8'd0, 8'd3}) begin
      if (bin_count != 3) fail($sformatf("%s: done with %0d bin records", what, bin_count));
    end else begin
      check_aborted_summary(final_record, 2, what);
      aborted++;
    end
    $display("tb_acq_engine: %s: status %0d, %0d bin records", what, final_record[23:16],
             bin_count);
  end
  if (aborted == 0) fail("no search was aborted in the last bin's pass");
endtask
