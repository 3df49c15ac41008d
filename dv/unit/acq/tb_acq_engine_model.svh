// ============================================================================
// tb_acq_engine_model.svh : job mirror and record check against the model
// ============================================================================

localparam int unsigned MODEL_REG_ADDR_LO = 32'h0720;
localparam int unsigned MODEL_REG_ADDR_HI = 32'h0724;

int model_jobs = 0;
int model_records = 0;

// The code memory stand-in answers word a, part p with mix32(4a + p)
task automatic model_reset();
  kgm_acq_reset(FFT_MAX_POINTS);
  for (int word = 0; word < (1 << CODEMEM_ADDR_W); word++) begin
    kgm_acq_codemem_write(word, mix32(4 * word), mix32(4 * word + 1), mix32(4 * word + 2),
                          mix32(4 * word + 3));
  end
endtask

// Writes the job's settings and START as firmware would
task automatic model_start();
  logic [31:0] control;

  void'(kgm_acq_write(KGA_REG_SIZE, {
                      10'd0, cfg.doppler_bins, 4'd0, cfg.blocks, 4'd0, cfg.size_log2}));
  void'(kgm_acq_write(KGA_REG_MIXER, cfg.mixer));
  void'(kgm_acq_write(KGA_REG_DECIM, cfg.decimation));
  void'(kgm_acq_write(KGA_REG_LENGTH, 32'(cfg.length)));
  void'(kgm_acq_write(KGA_REG_CACHE, 32'(cfg.cache_slot)));
  void'(kgm_acq_write(KGA_REG_WINDOW, 32'(cfg.window)));
  void'(kgm_acq_write(MODEL_REG_ADDR_LO, cfg.address[31:0]));
  void'(kgm_acq_write(MODEL_REG_ADDR_HI, 32'(cfg.address[AXI_ADDR_W-1:32])));
  for (int word = 0; word < 8; word++) begin
    void'(kgm_acq_write(KGA_REG_CODE + 4 * word, cfg.code[word]));
  end
  void'(kgm_acq_write(KGA_REG_DOPPLER_INDEX, 0));
  for (int entry = 0; entry < DOPPLER_BINS_MAX; entry++) begin
    void'(kgm_acq_write(KGA_REG_DOPPLER_DATA, doppler_list[entry]));
  end

  control = '0;
  control[0] = 1'b1;
  control[2] = cfg.bin_records;
  control[6:4] = cfg.job;
  control[9:8] = cfg.source;
  control[10] = cfg.raw_l5;
  void'(kgm_acq_write(KGA_REG_CTRL, control));
endtask

// Ends the job in the model with the outcome at the port and compares every
// record of the job with the model's
task automatic model_settle(input string label, input record_t records[$]);
  int unsigned words[KGA_RECORD_WORDS];
  record_t final_record = records[$];
  record_t want;
  int count;

  count = (final_record[3:0] == 4'hC) ? int'(final_record[80:64]) : records.size() - 1;
  if (kgm_acq_finish(int'(final_record[23:16]), final_record[231:168], count) != 0) begin
    fail($sformatf("%s: the model refuses status %0d with count %0d", label,
                   final_record[23:16], count));
  end
  foreach (records[k]) begin
    if (kgm_acq_record_pop(words) == 0) begin
      fail($sformatf("%s: record %0d (kind %0h) has none in the model", label, k,
                     records[k][3:0]));
      continue;
    end
    foreach (words[w]) want[32*w+:32] = words[w];
    model_records++;
    if (records[k] !== want) begin
      fail($sformatf("%s: record %0d (kind %0h, bin %0d) differs from the model", label, k,
                     records[k][3:0], records[k][39:32]));
      for (int w = 0; w < KGA_RECORD_WORDS; w++) begin
        if (records[k][32*w+:32] !== want[32*w+:32]) begin
          $display("tb_acq_engine:   word %0d: 0x%08h, model 0x%08h", w, records[k][32*w+:32],
                   want[32*w+:32]);
        end
      end
    end
  end
  while (kgm_acq_record_pop(words) != 0) begin
    fail($sformatf("%s: the model has a record of kind %0d that never came", label, words[0] & 15));
  end
  if (kgm_acq_errors() != 0) fail($sformatf("%s: the model reports errors", label));
  model_jobs++;
endtask
