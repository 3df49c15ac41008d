// ============================================================================
// top_acq_firmware.svh : acquisition firmware routines and ring scoreboards
// ============================================================================

localparam logic [AXI_ADDR_W-1:0] ACQ_RING_BASE = 40'h00_5000_0000;
localparam logic [AXI_ADDR_W-1:0] SNAPSHOT_RING_BASE = 40'h00_6000_0000;
localparam logic [AXI_ADDR_W-1:0] SNAPSHOT_STAGING_BASE = 40'h00_7000_0000;
localparam int ACQ_RING_LOG2 = 14;
localparam int SNAPSHOT_RING_LOG2 = 18;
localparam int RING_ACQ = 2;
localparam int RING_SNAPSHOT = 3;
localparam int SNAPSHOT_RECORD_BYTES = 256;
localparam int ACQ_DRAIN_INTERVAL_CYCLES = 128;

localparam logic [15:0] REG_ACQ_SIZE = 16'h0708;
localparam logic [15:0] REG_ACQ_MIXER = 16'h070C;
localparam logic [15:0] REG_ACQ_DECIM = 16'h0710;
localparam logic [15:0] REG_ACQ_LENGTH = 16'h0714;
localparam logic [15:0] REG_ACQ_CACHE = 16'h0718;
localparam logic [15:0] REG_ACQ_WINDOW = 16'h071C;
localparam logic [15:0] REG_ACQ_ADDR_LO = 16'h0720;
localparam logic [15:0] REG_ACQ_ADDR_HI = 16'h0724;
localparam logic [15:0] REG_ACQ_CYCLES = 16'h072C;
localparam logic [15:0] REG_ACQ_FIRST_LO = 16'h0730;
localparam logic [15:0] REG_ACQ_FIRST_HI = 16'h0734;
localparam logic [15:0] REG_ACQ_CODE = 16'h0760;

localparam int ACQ_START = 0;
localparam int ACQ_ABORT = 1;
localparam int ACQ_BIN_RECORDS = 2;
localparam int ACQ_SOURCE_RAW = 3;
localparam int ACQ_DECIM_ONE = 65536;

// Decimated snapshot samples per millisecond of each sub-band, at the
// ACQ_DECIM that puts N samples in 1 ms
localparam real BAND_RATE_HZ[3] = '{20.46e6, 10.23e6, 40.92e6};

typedef struct {
  int              status;
  int              kind;
  longint unsigned first;
  int unsigned     count;
  int unsigned     bin_count;
  longint unsigned cycles;
  record_t         final_record;
  bit              ok;
} acq_outcome_t;

// ============================================================================
// State
// ============================================================================

record_t acq_ring[$];
int unsigned acq_ring_taken = 0;
byte unsigned snapshot_ring[$];
int unsigned acq_ring_pointer = 0;
int acq_ring_log2 = ACQ_RING_LOG2;
int unsigned snapshot_ring_pointer = 0;
bit acq_drain_running = 1'b0;
bit acq_drain_hold = 1'b0;
bit acq_drain_busy = 1'b0;
int unsigned acq_records_compared = 0;
int unsigned acq_record_mismatches = 0;
int unsigned acq_jobs_run = 0;

// ============================================================================
// Record fields
// ============================================================================

function automatic int acq_record_status(input record_t r);
  return int'(r[0][23:16]);
endfunction

function automatic int acq_record_job_number(input record_t r);
  return int'(r[0][31:24]);
endfunction

function automatic longint unsigned acq_record_first(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return rec.acq.first_count;
endfunction

function automatic string acq_record_text(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  case (record_kind(
      r
  ))
    KGA_KIND_BIN, KGA_KIND_SUMMARY:
    return $sformatf(
        "%s of job %0d: status %0d, Doppler %0d, code phase %0d, peak %0d, second %0d, floor %0d, exponent %0d, first %0d",
        record_kind(
            r
        ) == KGA_KIND_BIN ? "bin record" : "summary",
        rec.acq.job_number,
        rec.acq.status,
        rec.acq.doppler_index,
        rec.acq.code_phase,
        rec.acq.peak,
        rec.acq.second_peak,
        rec.acq.noise_floor,
        rec.acq.exponent,
        rec.acq.first_count
    );
    KGA_KIND_JOB:
    return $sformatf(
        "job record of job %0d: code %0d, band %0d, status %0d, %0d samples, first %0d",
        rec.acq_job.job_number,
        rec.acq_job.job,
        rec.acq_job.header.band,
        rec.acq_job.status,
        rec.acq_job.samples,
        rec.acq_job.first_count
    );
    default: return $sformatf("record of kind %0d", record_kind(r));
  endcase
endfunction

// ============================================================================
// Ring service
// ============================================================================

task automatic acq_ring_enable(input int ring, input logic [AXI_ADDR_W-1:0] base, input int log2);
  u_axil.write(ring_reg(ring, RING_CTRL), 32'h0);
  u_axil.write(ring_reg(ring, RING_BASE_LO), base[31:0]);
  u_axil.write(ring_reg(ring, RING_BASE_HI), {24'd0, base[39:32]});
  u_axil.write(ring_reg(ring, RING_SIZE), 32'(log2));
  u_axil.write(ring_reg(ring, RING_READ), 32'h0);
  u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
endtask

// Both acquisition rings from empty, and the drain process once
task automatic acq_rings_setup();
  acq_ring_enable(RING_ACQ, ACQ_RING_BASE, acq_ring_log2);
  acq_ring_enable(RING_SNAPSHOT, SNAPSHOT_RING_BASE, SNAPSHOT_RING_LOG2);
  acq_ring_pointer = 0;
  snapshot_ring_pointer = 0;
  acq_ring.delete();
  acq_ring_taken = 0;
  snapshot_ring.delete();
  if (!acq_drain_running) begin
    acq_drain_running = 1'b1;
    fork
      acq_drain();
    join_none
  end
endtask

task automatic acq_drain_ring(input int ring);
  int unsigned size = 1 << ((ring == RING_ACQ) ? acq_ring_log2 : SNAPSHOT_RING_LOG2);
  int unsigned record_bytes = (ring == RING_ACQ) ? RECORD_BYTES : SNAPSHOT_RECORD_BYTES;
  logic [AXI_ADDR_W-1:0] base = (ring == RING_ACQ) ? ACQ_RING_BASE : SNAPSHOT_RING_BASE;
  int unsigned pointer = (ring == RING_ACQ) ? acq_ring_pointer : snapshot_ring_pointer;
  logic [31:0] write_pointer;

  u_axil.read(ring_reg(ring, RING_WRITE), write_pointer);
  if (write_pointer >= size || write_pointer % record_bytes != 0) begin
    fail($sformatf("ring %0d write pointer 0x%08h", ring, write_pointer));
    return;
  end
  while (pointer != write_pointer) begin
    if (ring == RING_ACQ) begin
      kg_pkg::ring_record_t rec;

      for (int beat = 0; beat < RECORD_BYTES / AXI_BEAT_BYTES; beat++) begin
        rec.bits[AXI_DATA_W*beat+:AXI_DATA_W] =
            u_memory.peek(base + AXI_ADDR_W'(pointer + AXI_BEAT_BYTES * beat));
      end
      acq_ring.push_back(record_t'(rec));
    end else begin
      for (int beat = 0; beat < SNAPSHOT_RECORD_BYTES / AXI_BEAT_BYTES; beat++) begin
        logic [AXI_DATA_W-1:0] data = u_memory.peek(
            base + AXI_ADDR_W'(pointer + AXI_BEAT_BYTES * beat)
        );

        for (int p = 0; p < AXI_BEAT_BYTES; p++) snapshot_ring.push_back(data[8*p+:8]);
      end
    end
    pointer = (pointer + record_bytes) % size;
  end
  if (ring == RING_ACQ) acq_ring_pointer = pointer;
  else snapshot_ring_pointer = pointer;
  u_axil.write(ring_reg(ring, RING_READ), pointer);
endtask

task automatic acq_drain();
  forever begin
    wait_core(ACQ_DRAIN_INTERVAL_CYCLES);
    if (acq_drain_hold || !core_rst_n) continue;
    acq_drain_busy = 1'b1;
    acq_drain_ring(RING_ACQ);
    acq_drain_ring(RING_SNAPSHOT);
    acq_drain_busy = 1'b0;
  end
endtask

// ============================================================================
// Register mirror
// ============================================================================

// Every write the block took with OKAY goes to the model as well.
task automatic acq_write(input logic [15:0] address, input logic [31:0] value);
  u_axil.write(address, value);
  if (u_axil.last_bresp == RESP_OKAY) void'(kgm_acq_write(32'(address), value));
endtask

task automatic acq_settings(input int log2, input int blocks, input int doppler_bins,
                            input logic [31:0] mixer, input logic [31:0] decim,
                            input int unsigned length, input int slot, input int window);
  acq_write(REG_ACQ_SIZE, {10'd0, 6'(doppler_bins), 4'd0, 4'(blocks), 4'd0, 4'(log2)});
  acq_write(REG_ACQ_MIXER, mixer);
  acq_write(REG_ACQ_DECIM, decim);
  acq_write(REG_ACQ_LENGTH, 32'(length));
  acq_write(REG_ACQ_CACHE, 32'(slot));
  acq_write(REG_ACQ_WINDOW, 32'(window));
endtask

task automatic acq_doppler_list(input logic [31:0] words[$]);
  acq_write(REG_DOPPLER_INDEX, 32'h0);
  foreach (words[k]) acq_write(REG_DOPPLER_DATA, words[k]);
endtask

task automatic acq_code(input logic [31:0] words[8]);
  for (int w = 0; w < 8; w++) acq_write(REG_ACQ_CODE + 16'(4 * w), words[w]);
endtask

function automatic logic [31:0] acq_ctrl(input int job, input int source, input bit raw_l5,
                                         input bit bin_records);
  return {21'd0, raw_l5, 2'(source), 1'b0, 3'(job), 1'b0, bin_records, 2'b00};
endfunction

// Frequency word of a Doppler in Hz at a decimated rate
function automatic logic [31:0] acq_frequency_word(input real hz, input real rate_hz);
  return 32'(longint'($floor(hz / rate_hz * 4294967296.0 + 0.5)));
endfunction

// ACQ_DECIM that puts `points` decimated samples in `seconds` of a band
function automatic logic [31:0] acq_decimation(input int band, input int points,
                                               input real seconds);
  return 32'(longint'($floor(BAND_RATE_HZ[band] * seconds / real'(points) * 65536.0 + 0.5)));
endfunction

// Code memory load mirrored into both models
task automatic acq_load_code(input int unsigned first_word, input logic [127:0] image[$]);
  foreach (image[w]) begin
    kgm_acq_codemem_write(first_word + w, image[w][31:0], image[w][63:32], image[w][95:64],
                          image[w][127:96]);
  end
  fw_load_code(first_word, image);
endtask

// ============================================================================
// Jobs
// ============================================================================

// Raw codes a raw capture took, from the monitor's history
function automatic void acq_feed_raw(input longint unsigned first, input longint unsigned inputs);
  for (longint unsigned count = first; count < first + inputs; count++) begin
    logic [11:0] codes = u_monitor.history[count%MONITOR_HISTORY];

    kgm_acq_raw_sample(count, int'(codes[3:0]), int'(codes[7:4]), int'(codes[11:8]));
  end
endfunction

function automatic void acq_compare(input record_t hw, input record_t want, input string label);
  acq_records_compared++;
  if (hw === want) return;
  acq_record_mismatches++;
  fail($sformatf("%s: ring holds %s", label, acq_record_text(hw)));
  $display("tb_top:   model wants %s", acq_record_text(want));
  for (int w = 0; w < RECORD_WORDS; w++) begin
    if (hw[w] !== want[w]) $display("tb_top:   word %0d: 0x%08h, model 0x%08h", w, hw[w], want[w]);
  end
endfunction

// Waits for the final record of the job just started and returns the
// records of the job.
task automatic acq_wait_final(input int job_number, input longint unsigned cycles,
                              output record_t records[$], output bit ok);
  longint unsigned limit = u_watchdog.cycles + cycles;

  records.delete();
  ok = 1'b0;
  while (u_watchdog.cycles < limit && !ok) begin
    while (acq_ring_taken < acq_ring.size()) begin
      record_t r = acq_ring[acq_ring_taken++];

      records.push_back(r);
      if (record_kind(r) == KGA_KIND_SUMMARY || record_kind(r) == KGA_KIND_JOB) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) wait_core(64);
  end
  if (!ok) fail($sformatf("job %0d: no final record in %0d cycles", job_number, cycles));
endtask

// Settles the finished job in the model and compares its records
task automatic acq_settle(input string label, input record_t records[$], input bit raw,
                          inout acq_outcome_t outcome);
  int unsigned words[KGA_RECORD_WORDS];
  record_t want;
  record_t final_record = records[$];
  kg_pkg::ring_record_t rec = as_record(final_record);
  logic [31:0] status_word;
  logic [31:0] cycles;
  logic [31:0] first_low;
  logic [31:0] first_high;
  int job = kgm_acq_job();

  outcome.final_record = final_record;
  outcome.kind = record_kind(final_record);
  outcome.status = acq_record_status(final_record);
  outcome.first = acq_record_first(final_record);
  outcome.bin_count = records.size() - 1;
  outcome.count = (outcome.kind == KGA_KIND_JOB) ? int'(rec.acq_job.samples) : outcome.bin_count;

  if (job == KGA_JOB_CAPTURE && raw && outcome.kind == KGA_KIND_JOB) begin
    logic [31:0] decim = kgm_acq_read(32'(REG_ACQ_DECIM));
    longint unsigned inputs = (decim == 0) ? longint'(outcome.count) :
        (longint'(outcome.count) * longint'(decim) + ACQ_DECIM_ONE - 1) / ACQ_DECIM_ONE;

    acq_feed_raw(outcome.first, inputs);
  end
  if (kgm_acq_finish(outcome.status, outcome.first, outcome.count) != 0) begin
    fail($sformatf("%s: the model refuses the outcome %s", label, acq_record_text(final_record)));
  end

  foreach (records[k]) begin
    if (kgm_acq_record_pop(words) == 0) begin
      fail($sformatf(
           "%s: ring holds %s, the model has no more records", label, acq_record_text(records[k])));
      continue;
    end
    foreach (words[w]) want[w] = words[w];
    acq_compare(records[k], want, label);
  end
  while (kgm_acq_record_pop(
      words
  ) != 0) begin
    foreach (words[w]) want[w] = words[w];
    fail($sformatf("%s: model %s never reached the ring", label, acq_record_text(want)));
  end

  // Registers of the finished job
  u_axil.read(REG_ACQ_STATUS, status_word);
  u_axil.read(REG_ACQ_CYCLES, cycles);
  u_axil.read(REG_ACQ_FIRST_LO, first_low);
  u_axil.read(REG_ACQ_FIRST_HI, first_high);
  outcome.cycles = cycles;
  if (status_word[0] !== 1'b0 || status_word[15:8] !== 8'(kgm_acq_job_number()) ||
      status_word[23:16] !== 8'(outcome.status)) begin
    fail($sformatf(
         "%s: ACQ_STATUS 0x%08h after the job, want job %0d and result %0d",
         label,
         status_word,
         kgm_acq_job_number(),
         outcome.status
         ));
  end
  if ({first_high, first_low} !== kgm_acq_first()) begin
    fail($sformatf("%s: ACQ_FIRST %0d, model %0d", label, {first_high, first_low}, kgm_acq_first()
         ));
  end
  if (cycles == 0) fail($sformatf("%s: ACQ_CYCLES reads 0", label));
  acq_jobs_run++;
endtask

// Starts a job with ACQ_CTRL `ctrl` and settles it once its final record is in
task automatic acq_run(input logic [31:0] ctrl, input string label, input longint unsigned cycles,
                       output acq_outcome_t outcome);
  record_t records[$];
  logic [31:0] interrupts;

  outcome = '{default: 0};
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_ACQ_DONE);
  acq_write(REG_ACQ_CTRL, ctrl | (32'(1) << ACQ_START));
  acq_wait_final(kgm_acq_job_number(), cycles, records, outcome.ok);
  if (!outcome.ok) return;
  acq_settle(label, records, ctrl[9:8] == 2'(ACQ_SOURCE_RAW), outcome);
  u_axil.read(REG_INT_STATUS, interrupts);
  if (!interrupts[INT_ACQ_DONE]) fail($sformatf("%s: INT_STATUS.ACQ_DONE not raised", label));
  $display("tb_top: %s: %s, %0d cycles", label, acq_record_text(outcome.final_record),
           outcome.cycles);
endtask

// Loads a random snapshot of `samples` samples from memory. With
// `error_beat` at 0 or above, memory answers SLVERR from that beat on, and
// the model takes the beats that the job record counts as written.
task automatic acq_load_random_snapshot(input int unsigned samples, input string label,
                                        input int error_beat = -1);
  logic [127:0] image[$];
  acq_outcome_t outcome;
  int unsigned beats;

  repeat ((samples + 15) / 16) image.push_back({$urandom, $urandom, $urandom, $urandom});
  foreach (image[t]) u_memory.poke(SNAPSHOT_STAGING_BASE + AXI_ADDR_W'(16 * t), image[t]);
  if (error_beat >= 0) begin
    u_memory.add_error_range(SNAPSHOT_STAGING_BASE + AXI_ADDR_W'(16 * error_beat),
                             SNAPSHOT_STAGING_BASE + AXI_ADDR_W'(16 * image.size() - 1),
                             RESP_SLVERR, 1'b1, 1'b0);
  end
  acq_write(REG_ACQ_ADDR_LO, SNAPSHOT_STAGING_BASE[31:0]);
  acq_write(REG_ACQ_ADDR_HI, {24'd0, SNAPSHOT_STAGING_BASE[39:32]});
  acq_write(REG_ACQ_LENGTH, samples);
  acq_run(acq_ctrl(KGA_JOB_SNAPSHOT_IN, 0, 1'b0, 1'b0), label, longint'(samples) + 20000, outcome);
  u_memory.clear_error_ranges();

  // An aborted load still runs to its end, and a failed one stops at the
  // failing beat.
  beats = (outcome.status == KGA_STATUS_LOAD_ERROR) ? outcome.count / 16 : image.size();
  for (int t = 0; t < beats; t++) begin
    kgm_acq_load_beat(t, image[t][31:0], image[t][63:32], image[t][95:64], image[t][127:96]);
  end
  if (error_beat >= 0 && (outcome.status != KGA_STATUS_LOAD_ERROR ||
                          outcome.count > 16 * error_beat)) begin
    fail($sformatf(
         "%s: status %0d after %0d samples, with SLVERR from beat %0d",
         label,
         outcome.status,
         outcome.count,
         error_beat
         ));
  end
endtask

// ============================================================================
// Set-up of a test
// ============================================================================

// Timebase, rings and models, with the given sky already built
task automatic acq_test_start();
  acq_feed = 1'b1;
  channel_test_start();
  kgm_acq_reset(FFT_MAX_POINTS);
  acq_rings_setup();
endtask

task automatic acq_checks_end();
  wait_core(4 * ACQ_DRAIN_INTERVAL_CYCLES);
  if (acq_ring_taken != acq_ring.size()) begin
    fail($sformatf(
         "%0d acquisition records arrived after the last job", acq_ring.size() - acq_ring_taken));
  end
  if (kgm_acq_errors() != 0)
    fail($sformatf("acquisition model reported %0d errors", kgm_acq_errors()));
  $display("tb_top: %0d acquisition jobs, %0d records compared with the model, %0d differed",
           acq_jobs_run, acq_records_compared, acq_record_mismatches);
endtask

task automatic acq_test_end();
  acq_checks_end();
  channel_test_end();
endtask

// ============================================================================
// Satellites and spectra
// ============================================================================

typedef struct {
  int sat;
  int band;
  real doppler_hz;
  real cn0_dbhz;
  int length;
  logic [31:0] code[8];
} acq_sat_t;

// Two-register LFSR code of a satellite
typedef struct {
  int          stages;
  int          length;
  int unsigned feedback1;
  int unsigned output1;
  int unsigned feedback2;
  int unsigned output2;
  int unsigned init;
} acq_lfsr_t;

// GPS C/A code from a random pair of G2 phase-selector taps
function automatic acq_lfsr_t acq_ca_code();
  int first = $urandom_range(9);
  int second = (first + 1 + $urandom_range(8)) % 10;

  return '{10, 1023, 32'h204, 32'h200, 32'h3A6, (32'd1 << first) | (32'd1 << second), 32'h3FF};
endfunction

// GLONASS-like 511-chip m-sequence (1 + x^5 + x^9). Both registers run the
// same sequence, and the sum of two of its taps is the sequence shifted.
function automatic acq_lfsr_t acq_g1_code();
  return '{9, 511, 32'h110, 32'h040, 32'h110, 32'(1) << $urandom_range(5), 32'h1FF};
endfunction

// ACQ_CODE words of an LFSR pilot code with BPSK, one period per replica
function automatic void acq_code_words(input acq_lfsr_t code, output logic [31:0] words[8]);
  words[0] = 32'h0;
  words[1] = {8'd0, 8'd1, 2'd0, 14'(code.length)};
  words[2] = {2'd0, 14'(code.output1), 2'd0, 14'(code.feedback1)};
  words[3] = code.init;
  words[4] = {2'd0, 14'(code.output2), 2'd0, 14'(code.feedback2)};
  words[5] = code.init;
  words[6] = 32'h0;
  words[7] = 32'h1;
endfunction

// Satellite on the L1/E1/G1 path with BPSK data bits every 20 code periods
task automatic acq_add_sat(input real if_hz, input real doppler_hz, input real rate_hz_s,
                           input real rf_hz, input real chip_hz, input acq_lfsr_t code,
                           input real cn0_dbhz, input int band, output acq_sat_t sat);
  sat.sat = kgm_sig_add_sat(
      KGM_PATH_L1,
      if_hz,
      doppler_hz,
      rate_hz_s,
      rf_hz,
      chip_hz,
      uniform(
          0.0, real'(code.length)
      ),
      cn0_dbhz,
      KGM_MOD_BPSK
  );
  kgm_sig_sat_lfsr(sat.sat, KGM_COMP_DATA, code.stages, code.feedback1, code.output1, code.init,
                   code.feedback2, code.output2, code.init, code.length);
  kgm_sig_sat_data(sat.sat, 20);
  sat.band = band;
  sat.doppler_hz = doppler_hz;
  sat.cn0_dbhz = cn0_dbhz;
  sat.length = code.length;
  acq_code_words(code, sat.code);
endtask

// Code position at which the satellite's chip 0 falls in block 0 of a
// decimated capture. A decimated sample spans ring samples [0, D / 2^16)
// on average, so its code phase is taken at the middle of that span.
function automatic real acq_true_cell(input acq_sat_t sat, input longint unsigned first,
                                      input logic [31:0] decim, input int points);
  int  band = sat.band;
  real inputs_per_output = real'(decim) / 65536.0;
  real ring_index = real'(first / BAND_DECIMATION[band]) + inputs_per_output / 2.0;
  real count = ring_index * real'(BAND_DECIMATION[band]) - real'(BAND_GROUP_DELAY[band]);
  real phase = kgm_sig_sat_code_phase(sat.sat, longint'($floor(count)) + sig_offset);
  real position = -phase * real'(points) / real'(sat.length);

  position = position - real'(points) * $floor(position / real'(points));
  return position;
endfunction

// Circular distance of two cells
function automatic real acq_cell_distance(input real a, input real b, input int points);
  real d = a - b;

  d = d - real'(points) * $floor(d / real'(points) + 0.5);
  return d < 0.0 ? -d : d;
endfunction
