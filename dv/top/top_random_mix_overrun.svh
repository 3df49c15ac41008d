// ============================================================================
// top_random_mix_overrun.svh : mixed traffic with forced overruns
// ============================================================================

// Channels overrun in two ways: STARTs whose start sample is already outside
// the intact window, and dump-ring holds that stall the engines while the
// rings are written over. Rate registers are read back as well.
task automatic test_random_mix_overrun();
  mix_stale_starts = 1'b1;
  mix_ring_holds = 1'b1;
  mix_check_overruns = 1'b1;
  mix_check_rates = 1'b1;
  mix_traffic_cycles = MIX_VARIANT_TRAFFIC_CYCLES;
  mix_reuse_tags = 1'b1;
  mix_early_stops = 1'b1;
  test_random_mix(1'b0);
endtask
