// ============================================================================
// tb_acq_abort.svh : search aborts placed against the frame stream
// ============================================================================

// ============================================================================
// Abort observer
// ============================================================================

// An abort in the last ABORT_SLACK cycles of a frame lets the next frame
// stream whole as well (interface specification, section 10.7), unless the
// frame is the last of the search.
localparam int ABORT_SLACK = 6;

// Counts stream cycles and bin results of the search from the DUT's own
// signals, so it does not race the frame checker
bit     abort_watch = 1'b0;
int     abort_frame_cycles = 1;
bit     abort_seen;
longint abort_cycle;
int     abort_position;
int     frames_at_abort;
bit     abort_near_end;
int     bins_at_abort;
int     clears_seen;
int     stream_cycles;
int     bins_taken;

always @(posedge clk) begin
  if (!rst_n || search_start) begin
    stream_cycles = 0;
    bins_taken    = 0;
  end else if (abort_watch) begin
    if ((abort_job || restart) && !abort_seen) begin
      abort_seen          = 1'b1;
      abort_cycle         = cycle;
      abort_position      = stream_cycles;
      frames_at_abort     = (stream_cycles + (frames.valid ? 1 : 0) + abort_frame_cycles - 1) /
          abort_frame_cycles;
      abort_near_end      = frames.valid &&
          (stream_cycles % abort_frame_cycles >= abort_frame_cycles - ABORT_SLACK);
      bins_at_abort       = bins_taken;
    end
    if (path_clear) begin
      clears_seen++;
      if (!path_idle) fail("search path cleared while it was busy");
      if (stream_cycles % abort_frame_cycles != 0) begin
        fail($sformatf("search path cleared %0d cycles into a frame",
                       stream_cycles % abort_frame_cycles));
      end
    end
    if (frames.valid) stream_cycles++;
    if (bin_valid && bin_ready) bins_taken++;
  end
end

// ============================================================================
// Test
// ============================================================================

// Searches of 1,024 points, two blocks and four bins (nine frames of 512
// cycles), each ended at one stream cycle. They are aborted first with the
// stand-in path idle during the stream, then with it busy while frames are
// in flight, and then ended by a timebase restart with the path busy. The
// places include the end of the stream, where the job may end with its own
// status, and with +sweep every cycle around the end of the third frame.
task automatic test_search_abort();
  localparam int SizeLog2 = 10;
  localparam int Blocks = 2;
  localparam int Bins = 4;
  localparam int FrameCycles = (1 << SizeLog2) / 2;
  localparam int StreamCycles = (1 + Blocks * Bins) * FrameCycles;
  int places[$] = '{
      3,
      FrameCycles - 1,
      FrameCycles,
      FrameCycles + 1,
      FrameCycles + FrameCycles / 2,
      3 * FrameCycles - ABORT_SLACK - 1,
      3 * FrameCycles - 2,
      3 * FrameCycles - 1,
      3 * FrameCycles,
      3 * FrameCycles + PATH_LATENCY / 2,
      3 * FrameCycles + PATH_LATENCY + 2,
      5 * FrameCycles - 1,
      7 * FrameCycles + FrameCycles / 3,
      StreamCycles - FrameCycles / 2,
      StreamCycles - 1,
      StreamCycles + 8,
      StreamCycles + PATH_LATENCY / 2
  };
  record_t final_record;
  record_t bin_list[$];
  int aborts = 0;

  if ($test$plusargs("sweep")) begin
    for (int place = 3 * FrameCycles - 24; place < 3 * FrameCycles + 3; place++) begin
      places.push_back(place);
    end
  end
  run_load(64'h5_0000, 4 * (1 << SizeLog2));
  random_doppler_list();
  abort_frame_cycles = FrameCycles;
  for (int round = 0; round < 3; round++) begin
    bit by_restart = round == 2;
    hold_for_frames = round != 0;
    foreach (places[p]) begin
      string what = $sformatf("%s at stream cycle %0d%s", by_restart ? "restart" : "abort",
                              places[p], hold_for_frames ? ", frames held in the path" : "");

      cfg.job          = acq_job_e'(JOB_SEARCH);
      cfg.size_log2    = 4'(SizeLog2);
      cfg.blocks       = 4'(Blocks);
      cfg.doppler_bins = 6'(Bins);
      cfg.bin_records  = 1'b1;
      abort_seen       = 1'b0;
      clears_seen      = 0;
      abort_watch      = 1'b1;
      pulse_start();

      // The stream has no gap, so its first cycle fixes every later one
      while (!frames.valid) @(posedge clk);
      repeat (places[p] - 1) @(posedge clk);
      if (by_restart) restart <= 1'b1;
      else abort_job <= 1'b1;
      @(posedge clk);
      abort_job <= 1'b0;
      restart   <= 1'b0;
      wait_final(final_record, bin_list);
      idle(4);
      abort_watch = 1'b0;
      aborts++;

      // A job that was ending can keep its own status
      if (final_record[23:16] inside {STATUS_DONE, STATUS_SATURATED} &&
          places[p] >= StreamCycles - ABORT_SLACK) begin
        if (final_record[3:0] !== 4'h9 || bin_list.size() != Bins) begin
          fail($sformatf("%s: ended with status %0d, kind %0h and %0d bin records", what,
                         final_record[23:16], final_record[3:0], bin_list.size()));
        end
        bins_at_abort = Bins;
      end else begin
        check_empty_summary(final_record, by_restart ? STATUS_TIMEBASE : STATUS_ABORTED, what);
      end
      if (!abort_seen || abort_position != ((places[p] < StreamCycles) ? places[p] : StreamCycles))
      begin
        fail($sformatf("%s: the abort was seen at stream cycle %0d", what, abort_position));
      end
      if (clears_seen != 1) fail($sformatf("%s: %0d clears of the search path", what, clears_seen));
      if (stream_cycles != FrameCycles * (frames_at_abort +
          ((abort_near_end && frames_at_abort < StreamCycles / FrameCycles) ? 1 : 0))) begin
        fail($sformatf("%s: %0d stream cycles, %0d frames begun at the abort", what,
                       stream_cycles, frames_at_abort));
      end
      if (bin_list.size() > bins_at_abort) begin
        fail($sformatf("%s: %0d bin records with %0d bin results taken before the abort", what,
                       bin_list.size(), bins_at_abort));
      end
      foreach (bin_list[b]) begin
        if (b < bins_out.size() && bin_list[b][39:32] !== 8'(bins_out[b].bin)) begin
          fail($sformatf("%s: bin record %0d names bin %0d", what, b, bin_list[b][39:32]));
        end
      end
      $display("tb_acq: %s: %0d frames, %0d bin records, cleared %0d cycles later",
               what, stream_cycles / FrameCycles, bin_list.size(), cleared_cycle - abort_cycle);
    end
  end
  hold_for_frames = 1'b0;

  // A search after the aborts runs in full
  begin
    longint cycles;
    run_search(SizeLog2, Blocks, Bins, 1'b1, cycles);
  end
  $display("tb_acq: %0d searches ended against the frame stream", aborts);
endtask
