// ============================================================================
// top_acq_snapshot_loads.svh : direct snapshot loads, loads meeting jobs
// ============================================================================

localparam logic [AXI_ADDR_W-1:0] DIRECT_STAGING_BASE = 40'h00_7800_0000;
localparam logic [AXI_ADDR_W-1:0] ABORTED_STAGING_BASE = 40'h00_7400_0000;
localparam int SNAPSHOT_WORD_SAMPLES = 8;
localparam int SNAPSHOT_BEAT_SAMPLES = 16;
localparam int DIRECT_LOAD_POLLS = 4000;

// Random beats in memory for a direct load
task automatic direct_image(input logic [AXI_ADDR_W-1:0] base, input int unsigned beats,
                            output logic [127:0] image[$]);
  image.delete();
  repeat (beats) image.push_back({$urandom, $urandom, $urandom, $urandom});
  foreach (image[t]) u_memory.poke(base + AXI_ADDR_W'(16 * t), image[t]);
endtask

task automatic direct_load_start(input logic [AXI_ADDR_W-1:0] base, input int unsigned beats,
                                 input int unsigned target);
  u_axil.write(REG_LOAD_ADDR_LO, base[31:0]);
  u_axil.write(REG_LOAD_ADDR_HI, {24'd0, base[39:32]});
  u_axil.write(REG_LOAD_WORDS, 32'(beats));
  u_axil.write(REG_LOAD_TARGET, 32'(target));
  clear_load_monitor();
  u_axil.write(REG_LOAD_CTRL, 32'h3);
endtask

task automatic direct_load_wait(input string what);
  logic [31:0] status = 32'h1;

  for (int poll = 0; poll < DIRECT_LOAD_POLLS && status[LOAD_STATUS_BUSY]; poll++) begin
    wait_core(16);
    u_axil.read(REG_LOAD_STATUS, status);
  end
  if (status[1:0] != 2'b00) fail($sformatf("%s: LOAD_STATUS 0x%0h", what, status));
endtask

// Beats of a direct load into the model, those past the snapshot dropped
function automatic void direct_image_to_model(input logic [127:0] image[$],
                                              input int unsigned target);
  foreach (image[t]) begin
    kgm_acq_snapshot_beat(target + t, image[t][31:0], image[t][63:32], image[t][95:64],
                          image[t][127:96]);
  end
endfunction

function automatic byte unsigned image_sample(input logic [127:0] image[$], input int unsigned p);
  return image[p/SNAPSHOT_BEAT_SAMPLES][8*(p%SNAPSHOT_BEAT_SAMPLES)+:8];
endfunction

// Snapshot ring bytes from `start`, word by word: each 8-sample word must be
// the model's word before the load (`old_model`) or the loaded one. Counts
// the words of each kind.
function automatic void check_words_either(
    input int unsigned start, input byte unsigned old_model[$], input logic [127:0] image[$],
    input int unsigned length, input string label, output int unsigned old_words,
    output int unsigned new_words);
  int unsigned bad = 0;

  old_words = 0;
  new_words = 0;
  for (int unsigned w = 0; w < length / SNAPSHOT_WORD_SAMPLES; w++) begin
    bit is_old = 1'b1;
    bit is_new = 1'b1;

    for (int unsigned s = 0; s < SNAPSHOT_WORD_SAMPLES; s++) begin
      int unsigned p = SNAPSHOT_WORD_SAMPLES * w + s;

      if (snapshot_ring[start+p] !== old_model[p]) is_old = 1'b0;
      if (snapshot_ring[start+p] !== image_sample(image, p)) is_new = 1'b0;
    end
    if (is_old) old_words++;
    else if (is_new) new_words++;
    else begin
      bad++;
      if (bad <= MISMATCHES_SHOWN) begin
        fail($sformatf("%s: snapshot word %0d is neither the job's nor the load's", label, w));
      end
    end
  end
  $display(
      "tb_top: %s: %0d words as before the load or from the job, %0d from the load, %0d neither",
      label, old_words, new_words, bad);
endfunction

// The model's snapshot from the bytes the ring showed, once they have been
// checked against both candidates
function automatic void snapshot_from_ring(input int unsigned start, input int unsigned length);
  for (int unsigned beat = 0; beat < length / SNAPSHOT_BEAT_SAMPLES; beat++) begin
    logic [127:0] data;

    for (int s = 0; s < SNAPSHOT_BEAT_SAMPLES; s++) begin
      data[8*s+:8] = snapshot_ring[start+SNAPSHOT_BEAT_SAMPLES*beat+s];
    end
    kgm_acq_snapshot_beat(beat, data[31:0], data[63:32], data[95:64], data[127:96]);
  end
endfunction

task automatic test_acq_snapshot_loads();
  int unsigned snapshot_size = 4 * FFT_MAX_POINTS;
  int unsigned snapshot_beats = snapshot_size / SNAPSHOT_BEAT_SAMPLES;
  logic [127:0] image[$];
  byte unsigned previous[$];
  acq_outcome_t outcome;
  logic [31:0] data;
  logic [31:0] first_low;
  logic [31:0] first_high;
  int unsigned start;
  int unsigned old_words;
  int unsigned new_words;
  int unsigned length;

  build_sky();
  choose_sample_settings();
  acq_test_start();

  // ==========================================================================
  // Direct loads into a captured snapshot
  // ==========================================================================

  // The snapshot RAM is undefined after the core reset, so it is filled
  // first. The capture then sets a first count that the loads must leave
  // alone.
  acq_load_random_snapshot(snapshot_size, "whole snapshot from memory");
  acq_raw_direct(1'b0, 4096, "raw capture");
  direct_image(DIRECT_STAGING_BASE, 40, image);
  direct_load_start(DIRECT_STAGING_BASE, 40, 100);
  direct_load_wait("direct load");
  check_load_bursts(DIRECT_STAGING_BASE, 40, 1'b1, "direct load", READ_ID_SNAPSHOT_LOAD);
  direct_image_to_model(image, 100);
  u_axil.read(REG_ACQ_FIRST_LO, first_low);
  u_axil.read(REG_ACQ_FIRST_HI, first_high);
  if ({first_high, first_low} !== kgm_acq_first() || kgm_acq_first() == 0) begin
    fail($sformatf(
         "ACQ_FIRST %0d after a direct load, the capture's %0d",
         {
           first_high, first_low
         },
         kgm_acq_first()
         ));
  end
  acq_snapshot_out(4096, "capture after a direct load");

  // Beats past the end of the snapshot RAM are discarded, not wrapped
  direct_image(DIRECT_STAGING_BASE, 16, image);
  direct_load_start(DIRECT_STAGING_BASE, 16, snapshot_beats - 8);
  direct_load_wait("direct load past the end");
  direct_image_to_model(image, snapshot_beats - 8);
  acq_snapshot_out(snapshot_size, "whole snapshot after a load past its end");

  // ==========================================================================
  // A direct load meeting a job that reads the same samples
  // ==========================================================================

  length = 16384;
  previous.delete();
  for (int unsigned p = 0; p < length; p++) previous.push_back(byte'(kgm_acq_snapshot(p)));
  direct_image(DIRECT_STAGING_BASE, length / SNAPSHOT_BEAT_SAMPLES, image);
  acq_write(REG_ACQ_LENGTH, length);
  start = snapshot_ring.size();
  fork
    acq_run(acq_ctrl(KGA_JOB_SNAPSHOT_OUT, 0, 1'b0, 1'b0), "snapshot to memory meeting a load",
            longint'(length) + 40000, outcome);
    begin
      wait_core(200);
      u_axil.read(REG_ACQ_STATUS, data);
      if (!data[0]) fail("the snapshot-to-memory job ended before the load started");
      direct_load_start(DIRECT_STAGING_BASE, length / SNAPSHOT_BEAT_SAMPLES, 0);
      direct_load_wait("direct load meeting snapshot to memory");
    end
  join
  wait_core(4 * ACQ_DRAIN_INTERVAL_CYCLES);
  if (snapshot_ring.size() != start + length) begin
    fail($sformatf(
         "snapshot to memory meeting a load: %0d bytes in the ring", snapshot_ring.size() - start));
  end else begin
    check_words_either(start, previous, image, length, "snapshot to memory meeting a load",
                       old_words, new_words);
  end
  direct_image_to_model(image, 0);
  acq_snapshot_out(length, "snapshot after the load that met a job");

  // ==========================================================================
  // A direct load meeting a capture into the same samples
  // ==========================================================================

  length = 8192;
  direct_image(DIRECT_STAGING_BASE, length / SNAPSHOT_BEAT_SAMPLES, image);
  acq_write(REG_ACQ_DECIM, 32'h0);
  acq_write(REG_ACQ_LENGTH, length);
  fork
    acq_run(acq_ctrl(KGA_JOB_CAPTURE, ACQ_SOURCE_RAW, 1'b0, 1'b0), "capture meeting a load",
            longint'(length) * 8 + 20000, outcome);
    begin
      wait_core(2000);
      u_axil.read(REG_ACQ_STATUS, data);
      if (!data[0]) fail("the capture ended before the load started");
      direct_load_start(DIRECT_STAGING_BASE, length / SNAPSHOT_BEAT_SAMPLES, 0);
      direct_load_wait("direct load meeting a capture");
    end
  join

  // The model now holds the capture. The snapshot goes out once, each word
  // is checked to be the capture's or the load's, and the model takes it.
  previous.delete();
  for (int unsigned p = 0; p < length; p++) previous.push_back(byte'(kgm_acq_snapshot(p)));
  start = snapshot_ring.size();
  acq_run(acq_ctrl(KGA_JOB_SNAPSHOT_OUT, 0, 1'b0, 1'b0), "snapshot after a capture met a load",
          longint'(length) + 40000, outcome);
  wait_core(4 * ACQ_DRAIN_INTERVAL_CYCLES);
  if (snapshot_ring.size() != start + length) begin
    fail($sformatf("capture meeting a load: %0d bytes in the ring", snapshot_ring.size() - start));
  end else begin
    check_words_either(start, previous, image, length, "capture meeting a load", old_words,
                       new_words);
    snapshot_from_ring(start, length);
  end

  // ==========================================================================
  // An aborted snapshot-from-memory job, and another that waits for its load
  // ==========================================================================

  begin
    record_t records[$];
    logic [31:0] ctrl = acq_ctrl(KGA_JOB_SNAPSHOT_IN, 0, 1'b0, 1'b0);
    logic [31:0] load_status;

    direct_image(ABORTED_STAGING_BASE, snapshot_beats, image);
    acq_write(REG_ACQ_ADDR_LO, ABORTED_STAGING_BASE[31:0]);
    acq_write(REG_ACQ_ADDR_HI, {24'd0, ABORTED_STAGING_BASE[39:32]});
    acq_write(REG_ACQ_LENGTH, snapshot_size);
    acq_write(REG_ACQ_CTRL, ctrl | (32'(1) << ACQ_START));
    wait_core(300);
    acq_write(REG_ACQ_CTRL, ctrl | (32'(1) << ACQ_ABORT));
    acq_wait_final(kgm_acq_job_number(), 400000, records, outcome.ok);
    if (outcome.ok) begin
      acq_settle("aborted snapshot from memory", records, 1'b0, outcome);
      u_axil.read(REG_LOAD_STATUS, load_status);
      $display("tb_top: aborted snapshot from memory: %s, LOAD_STATUS 0x%0h at the record",
               acq_record_text(outcome.final_record), load_status);
      if (outcome.status != KGA_STATUS_ABORTED || outcome.count >= snapshot_size) begin
        fail($sformatf(
             "aborted snapshot from memory: status %0d after %0d samples",
             outcome.status,
             outcome.count
             ));
      end
    end

    // Its load runs to the end, and the next job's load follows it
    for (int t = 0; t < snapshot_beats; t++) begin
      kgm_acq_load_beat(t, image[t][31:0], image[t][63:32], image[t][95:64], image[t][127:96]);
    end
    acq_load_random_snapshot(2048 + 16 * $urandom_range(64), "snapshot from memory after an abort");
    acq_snapshot_out(snapshot_size, "whole snapshot after both loads");
  end

  acq_test_end();
endtask
