// ============================================================================
// top_acq_ring_hold.svh : searches held by a small or disabled result ring
// ============================================================================

localparam int HOLD_LOG2 = 10;
localparam int HOLD_SLOT = 0;
localparam int HOLD_WINDOW = 3;
localparam int HOLD_SNAPSHOT = 4096;
localparam int HOLD_LATENCY_CYCLES = 2700;
localparam int HOLD_STALL_MARGIN = 6000;
localparam int HOLD_SLOTS_DEFAULT = 4;

typedef enum int {
  HOLD_FULL,
  HOLD_DISABLED
} hold_kind_e;

int hold_slots = HOLD_SLOTS_DEFAULT;

// Record slots of the acquisition ring from +hold_slots, so each row runs
// from a core reset with its own ring size
function automatic void hold_choose_ring();
  void'($value$plusargs("hold_slots=%d", hold_slots));
  acq_ring_log2 = $clog2(hold_slots * RECORD_BYTES);
endfunction

function automatic int unsigned hold_frame_cycles();
  return (1 << HOLD_LOG2) / 2;
endfunction

function automatic string hold_kind_text(input hold_kind_e kind);
  return (kind == HOLD_FULL) ? "full ring" : "disabled ring";
endfunction

// Records the ring takes before it holds the search
function automatic int hold_free_slots(input hold_kind_e kind);
  return (kind == HOLD_FULL) ? hold_slots - 1 : 0;
endfunction

// Snapshot, spectrum and a Doppler list of `entries` random entries
task automatic hold_search_setup(input int entries);
  logic [31:0] code[8];
  logic [31:0] words[$];

  acq_load_random_snapshot(HOLD_SNAPSHOT, "random snapshot");
  acq_code_words(acq_g1_code(), code);
  acq_build(code, HOLD_LOG2, HOLD_SLOT, "spectrum build");
  for (int d = 0; d < entries; d++) words.push_back($urandom);
  acq_doppler_list(words);
endtask

// Stops the drain with every record taken, and holds the ring as `kind` asks
task automatic hold_ring(input hold_kind_e kind);
  acq_hold_drain();
  acq_drain_ring(RING_ACQ);
  if (kind == HOLD_DISABLED) u_axil.write(ring_reg(RING_ACQ, RING_CTRL), 32'h0);
endtask

task automatic hold_release(input hold_kind_e kind);
  if (kind == HOLD_DISABLED) u_axil.write(ring_reg(RING_ACQ, RING_CTRL), 32'h1);
  acq_drain_hold = 1'b0;
endtask

task automatic hold_start_search(input int doppler_bins, output longint unsigned started);
  acq_settings(HOLD_LOG2, 1, doppler_bins, 32'h0, 32'h0, 0, HOLD_SLOT, HOLD_WINDOW);
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_ACQ_DONE);
  acq_write(REG_ACQ_CTRL, acq_ctrl(KGA_JOB_SEARCH, 0, 1'b0, 1'b1) | (32'(1) << ACQ_START));
  started = u_watchdog.cycles;
endtask

// A search that the ring holds until it has stalled, then all its records
task automatic hold_search(input hold_kind_e kind, input int doppler_bins);
  string label = $sformatf("%0d-bin search behind a %s of %0d slots", doppler_bins, hold_kind_text(kind),
                           hold_slots);
  int free_slots = hold_free_slots(kind);
  longint unsigned started;
  logic [31:0] status;
  logic [31:0] write_pointer;
  record_t records[$];
  acq_outcome_t outcome;

  hold_ring(kind);
  hold_start_search(doppler_bins, started);
  wait_core(HOLD_LATENCY_CYCLES + (doppler_bins + 2) * hold_frame_cycles() + HOLD_STALL_MARGIN);

  // Stalled: busy, with the ring holding what it could take
  u_axil.read(REG_ACQ_STATUS, status);
  u_axil.read(ring_reg(RING_ACQ, RING_WRITE), write_pointer);
  if (!status[0]) fail($sformatf("%s: ACQ_STATUS 0x%08h, the job should be held", label, status));
  if (write_pointer != 32'((acq_ring_pointer + free_slots * RECORD_BYTES) % (1 << acq_ring_log2)))
  begin
    fail($sformatf("%s: RING_WRITE 0x%08h while held, want 0x%08h", label, write_pointer,
                   (acq_ring_pointer + free_slots * RECORD_BYTES) % (1 << acq_ring_log2)));
  end
  if (kind == HOLD_FULL) begin
    u_axil.read_expect(ring_reg(RING_ACQ, RING_STATUS), 32'h2, 32'h3);
  end
  $display("tb_top: %s: held %0d cycles after the start, RING_WRITE 0x%08h",
           label, u_watchdog.cycles - started, write_pointer);

  hold_release(kind);
  acq_wait_final(kgm_acq_job_number(), 40000 + doppler_bins * 4 * hold_frame_cycles(), records,
                 outcome.ok);
  if (!outcome.ok) return;
  acq_settle(label, records, 1'b0, outcome);
  if (outcome.kind != KGA_KIND_SUMMARY || outcome.bin_count != doppler_bins) begin
    fail($sformatf("%s: %0d bin records, want %0d, then %s", label, outcome.bin_count, doppler_bins,
                   acq_record_text(outcome.final_record)));
  end
  $display("tb_top: %s: %0d bin records, %s", label, outcome.bin_count, acq_record_text(
           outcome.final_record));
endtask

// Seven bins more than the ring takes, and a disabled ring with the bins
// of the full one as well
task automatic test_acq_ring_hold();
  hold_choose_ring();
  kgm_sig_init(random_bits());
  choose_sample_settings();
  acq_test_start();
  hold_search_setup(hold_slots + 6);

  hold_search(HOLD_FULL, hold_free_slots(HOLD_FULL) + 7);
  hold_search(HOLD_DISABLED, hold_free_slots(HOLD_DISABLED) + 7);
  hold_search(HOLD_DISABLED, hold_free_slots(HOLD_FULL) + 7);
  acq_check_registers("after the held searches");
  acq_test_end();
endtask
