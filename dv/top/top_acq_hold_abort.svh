// ============================================================================
// top_acq_hold_abort.svh : abort and restart with bin results held
// ============================================================================

localparam int HOLD_RESTART_CYCLES = 200;
localparam int HOLD_AFTER_STOP_CYCLES = 2000;

// Stops a held search `delay` cycles after its start, by ABORT or by a
// restart, then frees the ring and checks the records that reached it
task automatic hold_stop_search(input hold_kind_e kind, input bit restart, input int doppler_bins,
                                input int unsigned delay);
  string label = $sformatf("%0d-bin search behind a %s of %0d slots, %s %0d cycles in",
                           doppler_bins, hold_kind_text(kind), hold_slots,
                           restart ? "restart" : "ABORT", delay);
  int want = restart ? KGA_STATUS_TIMEBASE : KGA_STATUS_ABORTED;
  longint unsigned started;
  int unsigned restarts;
  int unsigned landed;
  logic [31:0] write_pointer;
  record_t records[$];
  acq_outcome_t outcome;
  kg_pkg::ring_record_t rec;

  hold_ring(kind);
  hold_start_search(doppler_bins, started);
  while (u_watchdog.cycles < started + delay) @(posedge core_clk);

  // Records already written stay, so they bound the count from below
  u_axil.read(ring_reg(RING_ACQ, RING_WRITE), write_pointer);
  landed = ((write_pointer + (1 << acq_ring_log2) - acq_ring_pointer) % (1 << acq_ring_log2)) /
      RECORD_BYTES;
  if (restart) begin
    acq_restarts(restarts);
    u_axil.write(REG_SAMPLE_CTRL, 32'h0);
    wait_core(HOLD_RESTART_CYCLES);
    u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  end else begin
    acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | (32'(1) << ACQ_ABORT));
  end
  wait_core(HOLD_AFTER_STOP_CYCLES);
  if (restart) acq_reopen_timebase(restarts, label);

  hold_release(kind);
  acq_wait_final(kgm_acq_job_number(), 40000 + doppler_bins * 4 * hold_frame_cycles(), records,
                 outcome.ok);
  if (!outcome.ok) return;
  acq_settle(label, records, 1'b0, outcome);
  rec = as_record(outcome.final_record);
  $display("tb_top: %s: %0d records in the ring at the stop, %0d bin records, %s", label, landed,
           outcome.bin_count, acq_record_text(outcome.final_record));

  // The ring held the search, so it cannot have ended by itself
  if (outcome.kind != KGA_KIND_SUMMARY || outcome.status != want) begin
    fail($sformatf("%s: final record %s, a summary with status %0d expected", label,
                   acq_record_text(outcome.final_record), want));
  end
  if (rec.acq.doppler_index != 0 || rec.acq.code_phase != 0 || rec.acq.peak != 0 ||
      rec.acq.second_peak != 0 || rec.acq.noise_floor != 0 || rec.acq.exponent != 0) begin
    fail($sformatf("%s: stopped summary carries values", label));
  end
  if (outcome.bin_count < landed) begin
    fail($sformatf("%s: %0d bin records, but %0d were in the ring before the stop", label,
                   outcome.bin_count, landed));
  end
  if (outcome.bin_count >= doppler_bins) begin
    fail($sformatf("%s: %0d bin records of %0d doppler_bins after a stop", label, outcome.bin_count, doppler_bins));
  end
endtask

// Six bins more than the ring takes, stopped in the frame after bin R + 2
// with R the records the ring takes, so two or more results wait
task automatic test_acq_hold_abort();
  hold_choose_ring();
  kgm_sig_init(random_bits());
  choose_sample_settings();
  acq_test_start();
  hold_search_setup(hold_slots + 5);

  for (int k = 0; k < 4; k++) begin
    hold_kind_e kind = (k % 2 == 0) ? HOLD_FULL : HOLD_DISABLED;
    int unsigned first = HOLD_LATENCY_CYCLES + (hold_free_slots(kind) + 3) * hold_frame_cycles();

    hold_stop_search(kind, k >= 2, hold_free_slots(kind) + 6,
                     first + $urandom_range(hold_frame_cycles() - 1));
  end

  // A whole search behind the same ring afterwards
  hold_search(HOLD_FULL, hold_free_slots(HOLD_FULL) + 6);
  acq_check_registers("after the stopped searches");
  acq_test_end();
endtask
