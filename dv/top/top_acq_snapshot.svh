// ============================================================================
// top_acq_snapshot.svh : raw captures and snapshot transfers
// ============================================================================

// Sends snapshot samples 0 to length - 1 to the snapshot ring and compares
// every byte of its records, padding included, with the model's snapshot.
task automatic acq_snapshot_out(input int unsigned length, input string label);
  acq_outcome_t outcome;
  int unsigned start = snapshot_ring.size();
  int unsigned padded = (length + SNAPSHOT_RECORD_BYTES - 1) / SNAPSHOT_RECORD_BYTES *
      SNAPSHOT_RECORD_BYTES;
  int unsigned mismatches = 0;

  acq_write(REG_ACQ_LENGTH, length);
  acq_run(acq_ctrl(KGA_JOB_SNAPSHOT_OUT, 0, 1'b0, 1'b0), {label, " to memory"},
          longint'(length) + 20000, outcome);
  if (!outcome.ok) return;
  wait_core(4 * ACQ_DRAIN_INTERVAL_CYCLES);
  if (snapshot_ring.size() != start + padded) begin
    fail($sformatf(
         "%s: %0d snapshot bytes reached the ring, %0d expected",
         label,
         snapshot_ring.size() - start,
         padded
         ));
    return;
  end
  for (int unsigned p = 0; p < padded; p++) begin
    byte unsigned want = (p < length) ? byte'(kgm_acq_snapshot(p)) : 8'h00;

    if (snapshot_ring[start+p] !== want) begin
      mismatches++;
      if (mismatches <= MISMATCHES_SHOWN) begin
        fail($sformatf(
             "%s: snapshot sample %0d reads 0x%02h, model 0x%02h",
             label,
             p,
             snapshot_ring[start+p],
             want
             ));
      end
    end
  end
  $display("tb_top: %s: %0d snapshot samples and %0d padding compared, %0d differed", label,
           length, padded - length, mismatches);
endtask

// Direct raw capture, checked byte by byte against the ADC codes that the
// monitor saw, independently of the model
task automatic acq_raw_direct(input bit l5, input int unsigned length, input string label);
  acq_outcome_t outcome;
  int unsigned  mismatches = 0;

  acq_write(REG_ACQ_DECIM, 32'h0);
  acq_write(REG_ACQ_LENGTH, length);
  acq_run(acq_ctrl(KGA_JOB_CAPTURE, ACQ_SOURCE_RAW, l5, 1'b0), label, longint'(length) * 8 + 20000,
          outcome);
  if (!outcome.ok) return;
  if (outcome.status != KGA_STATUS_DONE) fail($sformatf("%s: status %0d", label, outcome.status));

  for (int unsigned p = 0; p < length; p++) begin
    logic [11:0] codes = u_monitor.history[(outcome.first+p)%MONITOR_HISTORY];
    byte unsigned want = l5 ? {4'h0, codes[11:8]} : {codes[7:4], codes[3:0]};

    if (byte'(kgm_acq_snapshot(p)) !== want) begin
      mismatches++;
      if (mismatches <= MISMATCHES_SHOWN) begin
        fail($sformatf(
             "%s: model snapshot sample %0d is 0x%02h, ADC codes 0x%02h",
             label,
             p,
             kgm_acq_snapshot(
                 p
             ),
             want
             ));
      end
    end
  end
  acq_snapshot_out(length, label);
endtask

task automatic test_acq_raw_capture();
  acq_outcome_t outcome;
  logic [31:0] status;
  int unsigned length;

  build_sky();
  choose_sample_settings();
  acq_test_start();

  // Direct captures of both raw paths, lengths off the record size
  acq_raw_direct(1'b0, 5000 + $urandom_range(300), "raw L1/E1/G1 capture");
  acq_raw_direct(1'b1, 3000 + $urandom_range(300), "raw L5/E5a capture");

  // Decimating raw capture through the mixer
  length = 2000 + $urandom_range(100);
  acq_write(REG_ACQ_MIXER, $urandom);
  acq_write(REG_ACQ_DECIM, 32'h0001_0000 + $urandom_range(32'h0004_0000));
  acq_write(REG_ACQ_LENGTH, length);
  acq_run(acq_ctrl(KGA_JOB_CAPTURE, ACQ_SOURCE_RAW, 1'b0, 1'b0), "decimating raw capture",
          longint'(length) * 40 + 20000, outcome);
  acq_snapshot_out(length, "decimating raw capture");

  // Snapshot from memory and back
  length = 16 * (100 + $urandom_range(100)) + $urandom_range(15);
  acq_load_random_snapshot(length, "snapshot from memory");
  u_axil.read(REG_LOAD_STATUS, status);
  if (status[1:0] != 2'b00) fail($sformatf("LOAD_STATUS 0x%08h after the snapshot load", status));
  acq_snapshot_out(length, "loaded snapshot");

  acq_test_end();
endtask
