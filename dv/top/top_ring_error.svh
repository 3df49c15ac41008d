// ============================================================================
// top_ring_error.svh : SLVERR and DECERR on ring writes and code loads
// ============================================================================

localparam int ERROR_IDLE_CHANNEL = 120;
localparam int ERROR_PUSHES_AFTER = 3;
localparam int ERROR_PUSHES_RESUMED = 4;
localparam int ERROR_SETTLE_CYCLES = 3000;
localparam int ERROR_RUN_CHANNELS = 4;
localparam int ERROR_RUN_DUMPS = 4;
localparam int ERROR_LOAD_WORDS = 256;
localparam int ERROR_LOAD_WORD = 150;
localparam logic [AXI_ADDR_W-1:0] ERROR_STAGING_BASE = 40'h00_2100_0000;

typedef struct {
  logic [7:0]  tag;
  int unsigned epoch;
} error_push_t;

// A command refused on entry writes its status record at once, so each push
// puts exactly one record into the dump ring, in push order.
task automatic push_entry_failure(input logic [7:0] tag, inout error_push_t pushes[$]);
  error_push_t entry;

  entry.tag   = tag;
  entry.epoch = 32'(tag);
  fw_push_okay(ERROR_IDLE_CHANNEL, OPCODE_CODE_RATE, tag, entry.epoch, 64'd0);
  pushes.push_back(entry);
endtask

task automatic read_ring_state(output logic [31:0] control, output logic [31:0] status,
                               output logic [31:0] write_pointer, output logic [31:0] discarded);
  u_axil.read(ring_reg(RING_DUMP, RING_CTRL), control);
  u_axil.read(ring_reg(RING_DUMP, RING_STATUS), status);
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  u_axil.read(ring_reg(RING_DUMP, RING_DISCARDED), discarded);
endtask

// Error flag, response code, interrupt and output after an error
task automatic check_ring_error(input logic [1:0] resp, input string what);
  logic [31:0] status;
  logic [31:0] control;
  logic [31:0] interrupts;

  u_axil.read(ring_reg(RING_DUMP, RING_CTRL), control);
  u_axil.read(ring_reg(RING_DUMP, RING_STATUS), status);
  u_axil.read(REG_INT_STATUS, interrupts);
  if (control[0] || !status[0] || status[3:2] != resp || !interrupts[INT_RING_ERROR]) begin
    fail($sformatf(
         "%s: RING_CTRL 0x%0h, RING_STATUS 0x%0h, INT_STATUS 0x%04h after a response %0d",
         what,
         control,
         status,
         interrupts,
         resp
         ));
  end
  if (irq_error !== 1'b1) fail($sformatf("%s: irq_error low with RING_ERROR enabled", what));
endtask

// Firmware clears the error and sets ENABLE again. Writes go on from the
// write pointer, where the slot check of the testbench starts again.
task automatic resume_ring(input string what);
  logic [31:0] status;
  logic [31:0] write_pointer;

  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  dump_ring_next_slot = write_pointer / RECORD_BYTES;
  dump_ring_watch = 1'b1;
  u_axil.write(ring_reg(RING_DUMP, RING_STATUS), 32'h1);
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_RING_ERROR);
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_CTRL), 32'h1, 32'h1);
  u_axil.read(ring_reg(RING_DUMP, RING_STATUS), status);
  if (status[0]) fail($sformatf("%s: RING_STATUS 0x%0h after the clear", what, status));
  wait_core(IRQ_SETTLE_CYCLES);
  if (irq_error !== 1'b0) fail($sformatf("%s: irq_error high after the clear", what));
endtask

task automatic test_ring_error();
  error_push_t pushes[$];
  logic [31:0] control;
  logic [31:0] status;
  logic [31:0] write_pointer;
  logic [31:0] discarded;
  int unsigned discarded_total = 0;
  int unsigned tag = 0;
  channel_words_t words;
  int channel_list[$];
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  u_axil.write(REG_INT_MASK, 32'(1) << INT_RING_ERROR);

  // ==========================================================================
  // Status records only: a failed write, records in flight and later ones
  // ==========================================================================

  for (int round = 0; round < 2; round++) begin
    logic [1:0] resp = (round == 0) ? RESP_SLVERR : RESP_DECERR;
    string what = (round == 0) ? "SLVERR on a status record" : "DECERR on a status record";
    int unsigned slot;
    int unsigned first_lost;
    int unsigned lost;
    logic [AXI_ADDR_W-1:0] address;

    read_ring_state(control, status, write_pointer, discarded);
    slot = write_pointer / RECORD_BYTES + 4 + $urandom_range(8);
    address = DUMP_RING_BASE + AXI_ADDR_W'(RECORD_BYTES * slot);
    u_memory.add_error_range(address, address + RECORD_BYTES - 1, resp, 1'b0, 1'b1);
    dump_ring_watch = 1'b0;

    pushes.delete();
    first_lost = slot - write_pointer / RECORD_BYTES;
    for (int push = 0; push < first_lost + 4; push++) begin
      push_entry_failure(8'(tag), pushes);
      tag++;
    end
    wait_core(ERROR_SETTLE_CYCLES);
    check_ring_error(resp, what);
    read_ring_state(control, status, write_pointer, discarded);
    lost = pushes.size() - first_lost;
    if (write_pointer != RECORD_BYTES * slot || discarded != discarded_total + lost) begin
      fail($sformatf(
           "%s: RING_WRITE 0x%0h and RING_DISCARDED %0d, expected 0x%0h and %0d",
           what,
           write_pointer,
           discarded,
           RECORD_BYTES * slot,
           discarded_total + lost
           ));
    end

    // Records made while the ring is disabled are discarded as well
    for (int push = 0; push < ERROR_PUSHES_AFTER; push++) begin
      push_entry_failure(8'(tag), pushes);
      tag++;
    end
    wait_core(ERROR_SETTLE_CYCLES);
    lost += ERROR_PUSHES_AFTER;
    discarded_total += lost;
    u_axil.read_expect(ring_reg(RING_DUMP, RING_DISCARDED), discarded_total);
    u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), RECORD_BYTES * slot);
    $display("tb_top: %s in slot %0d: %0d records discarded", what, slot, lost);

    // The model drops the statuses that never landed
    for (int k = first_lost; k < pushes.size(); k++) begin
      int unsigned dropped[KGC_RECORD_WORDS];
      int ahead_kind;
      int unsigned ahead_epoch;

      if (kgm_chan_take_status(
              ERROR_IDLE_CHANNEL,
              OPCODE_CODE_RATE,
              pushes[k].tag,
              pushes[k].epoch,
              dropped,
              ahead_kind,
              ahead_epoch
          ) == 0) begin
        fail($sformatf("%s: the model has no status for tag %0d", what, pushes[k].tag));
      end
    end

    // Resumed at the write pointer
    u_memory.clear_error_ranges();
    resume_ring(what);
    u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), RECORD_BYTES * slot);
    for (int push = 0; push < ERROR_PUSHES_RESUMED; push++) begin
      push_entry_failure(8'(tag), pushes);
      tag++;
    end
    wait_core(ERROR_SETTLE_CYCLES);
    u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), RECORD_BYTES * (slot +
                                                                        ERROR_PUSHES_RESUMED));
    u_axil.read_expect(ring_reg(RING_DUMP, RING_DISCARDED), discarded_total);
  end

  // ==========================================================================
  // Dumps of running channels
  // ==========================================================================

  for (int channel = 0; channel < ERROR_RUN_CHANNELS; channel++) begin
    logic [31:0] rate = fast_code_rate(L5_BAND);

    l5_channel_words(600, rate, words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 3, channel), 0, 8'd1, BAND_MIN_CHIPS[L5_BAND],
             rate);
    channel_list.push_back(channel);
  end
  foreach (channel_list[k]) begin
    wait_dumps(k, ERROR_RUN_DUMPS, band_cycles(L5_BAND, (ERROR_RUN_DUMPS + 3) * 2 * BLOCK_SAMPLES),
               ok);
    if (!ok) return;
  end

  // The dumps lost to the error are known to the scoreboard only by the
  // gap in each channel's epochs.
  ring_gaps_allowed = 1'b1;
  begin
    int unsigned slot;
    logic [AXI_ADDR_W-1:0] address;

    read_ring_state(control, status, write_pointer, discarded);
    slot = (write_pointer / RECORD_BYTES + 3) % ((1 << DUMP_RING_LOG2) / RECORD_BYTES);
    address = DUMP_RING_BASE + AXI_ADDR_W'(RECORD_BYTES * slot);
    u_memory.add_error_range(address, address + RECORD_BYTES - 1, RESP_DECERR, 1'b0, 1'b1);
    dump_ring_watch = 1'b0;
    u_axil.poll(ring_reg(RING_DUMP, RING_CTRL), 32'h1, 32'h0, 2000, control);
    check_ring_error(RESP_DECERR, "DECERR on a dump");
    u_memory.clear_error_ranges();
    wait_core(band_cycles(L5_BAND, 2 * BLOCK_SAMPLES));
    u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), RECORD_BYTES * slot);
    resume_ring("DECERR on a dump");
  end
  foreach (channel_list[k]) begin
    wait_dumps(k, dumps_received[k] + ERROR_RUN_DUMPS, band_cycles(
               L5_BAND, (ERROR_RUN_DUMPS + 3) * 2 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  stop_channels(channel_list, 8'd2, ok);
  if (!ok) return;
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  foreach (channel_list[k]) match_channel(k);
  u_axil.read(ring_reg(RING_DUMP, RING_DISCARDED), discarded);
  $display("tb_top: DECERR on a dump: %0d dumps missing from the ring, RING_DISCARDED %0d in all",
           ring_gap_records, discarded);
  if (ring_gap_records == 0 || discarded != discarded_total + ring_gap_records) begin
    fail($sformatf(
         "RING_DISCARDED %0d, with %0d status records and %0d dumps missing from the ring",
         discarded,
         discarded_total,
         ring_gap_records
         ));
  end
  ring_gaps_allowed = 1'b0;

  // ==========================================================================
  // A code-memory load that meets SLVERR
  // ==========================================================================

  begin
    logic [127:0] image[$];
    logic [AXI_ADDR_W-1:0] error_address;
    logic [AXI_ADDR_W-1:0] failed_burst;
    int unsigned written;
    int channel = ERROR_RUN_CHANNELS;

    repeat (ERROR_LOAD_WORDS) image.push_back({$urandom, $urandom, $urandom, $urandom});
    foreach (image[w]) u_memory.poke(ERROR_STAGING_BASE + AXI_ADDR_W'(16 * w), image[w]);
    error_address = ERROR_STAGING_BASE + AXI_ADDR_W'(16 * ERROR_LOAD_WORD);
    u_memory.add_error_range(error_address, error_address + 15, RESP_SLVERR, 1'b1, 1'b0);
    u_axil.write(REG_INT_MASK, 32'(1) << INT_LOAD_ERROR);
    run_load(ERROR_STAGING_BASE, ERROR_LOAD_WORDS, 0, "load with SLVERR", status);
    u_memory.clear_error_ranges();
    if (status[1:0] != 2'b10) fail($sformatf("load with SLVERR: LOAD_STATUS 0x%0h", status));
    u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_LOAD_ERROR, 32'(1) << INT_LOAD_ERROR);
    if (irq_error !== 1'b1) fail("load with SLVERR: irq_error low with LOAD_ERROR enabled");
    check_load_error_cleared("load with SLVERR");

    // Words before the failed burst were read with OKAY and stay written.
    failed_burst = ERROR_STAGING_BASE + AXI_ADDR_W'(16 * ERROR_LOAD_WORDS);
    foreach (load_bursts[k]) begin
      logic [AXI_ADDR_W-1:0] last = load_bursts[k].addr + AXI_ADDR_W'(16 * load_bursts[k].beats - 1);

      if (load_bursts[k].addr <= error_address && error_address <= last &&
          load_bursts[k].addr < failed_burst) begin
        failed_burst = load_bursts[k].addr;
      end
    end
    written = int'((failed_burst - ERROR_STAGING_BASE) / 16);
    $display("tb_top: load with SLVERR at word %0d: words 0 to %0d read before the failed burst",
             ERROR_LOAD_WORD, written - 1);
    if (written < 16) begin
      fail($sformatf("load with SLVERR: only %0d words read before the failed burst", written));
    end else begin
      for (int w = 0; w < written; w++) begin
        kgm_codemem_write(w, image[w][31:0], image[w][63:32], image[w][95:64], image[w][127:96]);
      end

      // A channel whose codes lie in those words correlates against them
      random_channel_words(L5_BAND, 600, 1, fast_code_rate(L5_BAND), written, words);
      words[CH_CTRL][3:2] = 2'b11;
      fw_configure(channel, words);
      fw_start(channel, L5_BAND, future_start(L5_BAND, 3, 5), 0, 8'd1, BAND_MIN_CHIPS[L5_BAND],
               words[CH_START_CODE_RATE]);
      wait_dumps(channel, ERROR_RUN_DUMPS, band_cycles(
                 L5_BAND, (ERROR_RUN_DUMPS + 3) * 2 * BLOCK_SAMPLES), ok);
      if (!ok) return;
      channel_list.delete();
      channel_list.push_back(channel);
      stop_channels(channel_list, 8'd2, ok);
      if (!ok) return;
      wait_core(2 * DRAIN_INTERVAL_CYCLES);
      check_dump_sequence(channel, 1'b1);
    end
  end
  u_axil.write(REG_INT_MASK, 32'h0);
  channel_test_end();
endtask
