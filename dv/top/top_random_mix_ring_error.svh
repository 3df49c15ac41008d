// ============================================================================
// top_random_mix_ring_error.svh : mixed traffic with dump-ring write errors
// ============================================================================

localparam longint unsigned MIX_QUIET_CYCLES = 400_000;
localparam int MIX_ERROR_HOLD_MIN = 20_000;
localparam int MIX_ERROR_HOLD_MAX = 120_000;
localparam int MIX_ERROR_POLLS = 5_000;

// Waits until every accepted command has its status, so that the records an
// error discards can only be dumps, which the scoreboard finds by their gap
task automatic mix_quiet_commands(output bit ok);
  longint unsigned limit = u_watchdog.cycles + MIX_QUIET_CYCLES;

  ok = 1'b0;
  while (u_watchdog.cycles < limit) begin
    if (kgm_chan_queue_level() == 0 && mix_accepted == mix_statuses_seen()) begin
      ok = 1'b1;
      return;
    end
    wait_core(256);
  end
endtask

// SLVERR or DECERR on the next dump-ring write. The ring stays in its error
// state for a while, discarding what it is offered, and firmware then clears
// the error and sets ENABLE again (section 7.1).
task automatic mix_ring_error();
  logic [1:0] resp = ($urandom_range(1) == 0) ? RESP_SLVERR : RESP_DECERR;
  string what = $sformatf("%s on a dump in mixed traffic", resp == RESP_SLVERR ? "SLVERR" : "DECERR");
  int unsigned overruns = mix_overruns_seen();
  int unsigned hold = $urandom_range(MIX_ERROR_HOLD_MAX, MIX_ERROR_HOLD_MIN);
  logic [31:0] control;
  logic [31:0] status;
  logic [31:0] write_pointer;
  logic [31:0] discarded;
  logic [31:0] discarded_before;
  logic [31:0] failed_offset;
  bit ok;

  mix_quiet_commands(ok);
  if (!ok) begin
    mix_errors_skipped++;
    $display("tb_top: %s skipped, commands still queued after %0d cycles", what, MIX_QUIET_CYCLES);
    return;
  end
  u_axil.read(ring_reg(RING_DUMP, RING_DISCARDED), discarded_before);
  // The stream model follows the ring, which the error leaves with gaps, so
  // it follows only the runs that start after it.
  foreach (mix_used[k]) begin
    if (mix_started[mix_used[k]]) begin
      mix_gap_run[mix_used[k]] = 1'b1;
      loop_watch[mix_used[k]]  = 1'b0;
    end
  end
  ring_gaps_allowed = 1'b1;
  dump_ring_watch = 1'b0;
  u_axil.write(REG_INT_MASK, 32'(1) << INT_RING_ERROR);
  u_memory.error_next_write(AXI_ID_W'(RING_DUMP), resp);
  u_axil.poll(ring_reg(RING_DUMP, RING_CTRL), 32'h1, 32'h0, MIX_ERROR_POLLS, control);
  check_ring_error(resp, what);

  // The error state takes every record at once, so nothing is held back
  wait_core(hold);
  read_ring_state(control, status, write_pointer, discarded);
  failed_offset = 32'(u_memory.write_error_addr - DUMP_RING_BASE);
  if (control[0] || !status[0] || status[3:2] != resp || write_pointer != failed_offset ||
      discarded <= discarded_before) begin
    fail($sformatf(
         "%s: RING_CTRL 0x%0h, RING_STATUS 0x%0h, RING_WRITE 0x%0h (failed record at 0x%0h), RING_DISCARDED %0d (%0d before)",
         what, control, status, write_pointer, failed_offset, discarded, discarded_before));
  end
  resume_ring(what);
  u_axil.write(REG_INT_MASK, 32'h0);
  mix_errors_made++;
  wait_core(8 * DRAIN_INTERVAL_CYCLES);
  $display("tb_top: %s held for %0d cycles, %0d records discarded", what, hold,
           discarded - discarded_before);
  if (mix_overruns_seen() != overruns) begin
    fail($sformatf("%s: %0d channels overran while the ring discarded records", what,
                   mix_overruns_seen() - overruns));
  end
endtask

task automatic test_random_mix_ring_error();
  logic [31:0] discarded;

  mix_ring_errors = 1'b1;
  mix_check_overruns = 1'b1;
  mix_check_rates = 1'b1;
  mix_traffic_cycles = MIX_VARIANT_TRAFFIC_CYCLES;
  mix_reuse_tags = 1'b1;
  mix_early_stops = 1'b1;
  test_random_mix(1'b0);

  // Every discarded record was a dump that the scoreboard found missing
  u_axil.read(ring_reg(RING_DUMP, RING_DISCARDED), discarded);
  $display("tb_top: %0d ring errors made, %0d skipped, RING_DISCARDED %0d, %0d dumps missing from the ring",
           mix_errors_made, mix_errors_skipped, discarded, ring_gap_records);
  if (mix_errors_made == 0) fail("no ring error was made");
  if (discarded != ring_gap_records) begin
    fail($sformatf("RING_DISCARDED %0d with %0d dumps missing from the ring", discarded,
                   ring_gap_records));
  end
endtask
