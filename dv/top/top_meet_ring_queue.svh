// ============================================================================
// top_meet_ring_queue.svh : waits on blocks, a full queue, ring enables
// ============================================================================

localparam logic [15:0] REG_RING_NEWEST_L5 = 16'h0308;
localparam int MEET_WAITERS = 4;
localparam int MEET_FILL_CHANNEL = 4;
localparam int MEET_IDLE_CHANNEL = 10;
localparam int MEET_FILL_EPOCH = 1000;
localparam int MEET_STOP_EPOCHS = 3;
localparam int MEET_RUN_DUMPS = 2;
localparam int MEET_HOLD_CYCLES = 36000;
localparam int MEET_ENABLE_WRITES = 24;
localparam int MEET_ENABLE_GAP_MAX = 150;
localparam logic [31:0] MEET_REFUSED_EPOCH = 32'h6000_0000;

typedef enum int {
  MEET_BAD_OPCODE,
  MEET_BAD_ARGUMENT,
  MEET_BAD_RATE,
  MEET_IDLE_COMMAND,
  MEET_NOT_IDLE,
  MEET_EPOCH_BELOW,
  MEET_FAILURES
} meet_failure_e;

// ============================================================================
// Channels that start inside the block being written
// ============================================================================

// Start samples in block B + 1, where B is the newest complete block: its
// first sample, one already written, one just ahead of the newest and its
// last sample
task automatic meet_start_waiters(output int waiters[$], output bit ok);
  logic [31:0] newest;
  logic [31:0] newest_after;
  channel_words_t words;
  longint unsigned first;
  longint unsigned starts[MEET_WAITERS];

  // The partial block at the restart never completes, so the blocks after
  // the second complete one are taken
  u_axil.poll(REG_RING_NEWEST_L5, 32'hFFFF_FFFE, 32'h2, 4000, newest);
  u_axil.read(REG_RING_NEWEST_L5, newest);
  first = (longint'(newest) + 1) * BLOCK_SAMPLES;
  starts[0] = first;
  starts[1] = first + 1;
  if (feed_newest[L5_BAND] > first) starts[1] += $urandom_range(feed_newest[L5_BAND] - first - 1);
  starts[2] = feed_newest[L5_BAND] + 8;
  starts[3] = first + BLOCK_SAMPLES - 1;
  for (int channel = 0; channel < MEET_WAITERS; channel++) begin
    logic [31:0] rate = fast_code_rate(L5_BAND);

    l5_channel_words(600, rate, words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, starts[channel], $urandom_range(1 << 20), 8'd1,
             BAND_MIN_CHIPS[L5_BAND], rate);
    waiters.push_back(channel);
  end
  u_axil.read(REG_RING_NEWEST_L5, newest_after);
  $display("tb_top: newest L5/E5a block %0d at the first push and %0d after the last, starts %0d %0d %0d %0d, newest sample %0d",
           newest, newest_after, starts[0], starts[1], starts[2], starts[3],
           feed_newest[L5_BAND]);

  ok = 1'b1;
  foreach (waiters[k]) begin
    wait_dumps(waiters[k], MEET_RUN_DUMPS, band_cycles(L5_BAND, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
endtask

// ============================================================================
// Failing pushes to a full queue
// ============================================================================

task automatic meet_failing_push(input meet_failure_e failure, input int index);
  logic [7:0] tag = 8'(8'hA0 + index);
  logic [31:0] epoch = MEET_REFUSED_EPOCH + 32'(index);
  logic [1:0] resp;

  case (failure)
    MEET_BAD_OPCODE:
    fw_push(0, 4'($urandom_range(15, 9)), 0, tag, epoch, 64'd0, resp);
    MEET_BAD_ARGUMENT: fw_push(0, OPCODE_STOP, 1 + $urandom_range(14), tag, epoch, 64'd0, resp);
    MEET_BAD_RATE:
    fw_push(0, OPCODE_CODE_RATE, 0, tag, epoch, {32'd0, BAND_MAX_CODE_RATE[L5_BAND] + 32'd1}, resp);
    MEET_IDLE_COMMAND:
    fw_push(MEET_IDLE_CHANNEL, OPCODE_CARRIER_RATE, 0, tag, epoch, 64'd0, resp);
    MEET_NOT_IDLE:
    fw_push(0, OPCODE_START, 0, tag, epoch, future_start(L5_BAND, 4, 0), resp);
    default: fw_push(MEET_FILL_CHANNEL, OPCODE_CARRIER_RATE, 0, tag, 32'd1, 64'd0, resp);
  endcase
  if (resp !== 2'(RESP_SLVERR)) begin
    fail($sformatf("push of failure kind %0d to a full queue: response %0d, SLVERR expected",
                   failure, resp));
  end
endtask

task automatic meet_full_queue(output bit ok);
  channel_words_t words;
  logic [31:0] rate = fast_code_rate(L5_BAND);
  logic [31:0] refused_before;
  logic [31:0] level;
  logic [31:0] data;
  logic [1:0] resp = RESP_OKAY;
  int accepted = 1;
  int status;

  l5_channel_words(600, rate, words);
  fw_configure(MEET_FILL_CHANNEL, words);
  fw_start(MEET_FILL_CHANNEL, L5_BAND, future_start(L5_BAND, 2, 3), MEET_FILL_EPOCH, 8'd1,
           BAND_MIN_CHIPS[L5_BAND], rate);
  fw_push_okay(MEET_FILL_CHANNEL, OPCODE_STOP, 8'd2, MEET_FILL_EPOCH + MEET_STOP_EPOCHS, 64'd0);
  wait_status(MEET_FILL_CHANNEL, 1, 20000, status, ok);
  if (!ok) return;

  // Commands for epochs the channel never reaches wait in the queue
  u_axil.valid_delay_max = 0;
  for (int push = 0; resp == RESP_OKAY && push < COMMAND_QUEUE_DEPTH; push++) begin
    fw_push(MEET_FILL_CHANNEL, OPCODE_CARRIER_RATE, 0, 8'(3 + push % 200),
            MEET_FILL_EPOCH + 100 + push, {32'd0, $urandom}, resp);
    if (resp == RESP_OKAY) accepted++;
  end
  u_axil.valid_delay_max = 2;
  u_axil.read(REG_CMD_LEVEL, level);
  $display("tb_top: queue full after %0d commands, CMD_LEVEL %0d", accepted, level);
  if (level != COMMAND_QUEUE_DEPTH || resp != RESP_SLVERR) begin
    fail($sformatf("CMD_LEVEL %0d at the first refusal (response %0d), %0d expected", level, resp,
                   COMMAND_QUEUE_DEPTH));
  end

  u_axil.read(REG_CMD_REFUSED, refused_before);
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_CMD_REFUSED);
  for (int k = 0; k < MEET_FAILURES; k++) meet_failing_push(meet_failure_e'(k), k);
  u_axil.read_expect(REG_CMD_REFUSED, refused_before + MEET_FAILURES);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_CMD_REFUSED, 32'(1) << INT_CMD_REFUSED);
  u_axil.read_expect(REG_CMD_LEVEL, COMMAND_QUEUE_DEPTH);

  // The STOP retires the queued commands, and the refused pushes left nothing
  wait_stop(MEET_FILL_CHANNEL, band_cycles(L5_BAND, (MEET_STOP_EPOCHS + 4) * 2 * BLOCK_SAMPLES), ok
            );
  if (!ok) return;
  if (stop_reason[MEET_FILL_CHANNEL] != STOP_COMMAND) begin
    fail($sformatf("channel %0d: stop reason %0d", MEET_FILL_CHANNEL,
                   stop_reason[MEET_FILL_CHANNEL]));
  end
  u_axil.poll(REG_CMD_LEVEL, 32'h1FF, 32'h0, 2000, data);
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (ring_log[k]) begin
    if (record_kind(ring_log[k]) == KIND_STATUS && record_epoch(ring_log[k]) >=
        longint'(MEET_REFUSED_EPOCH) && record_epoch(ring_log[k]) <
        longint'(MEET_REFUSED_EPOCH + MEET_FAILURES)) begin
      fail($sformatf("a status record for a refused push: %s", record_text(ring_log[k])));
    end
  end
  check_dump_sequence(MEET_FILL_CHANNEL, 1'b1);
endtask

// ============================================================================
// A disabled ring with records waiting, then ENABLE writes to the enabled ring
// ============================================================================

task automatic meet_ring_enables();
  logic [31:0] write_pointer;
  logic [31:0] pointer;
  logic [31:0] status;
  int unsigned bursts;
  int unsigned records_before = ring_log.size();

  drain_paused = 1'b1;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);

  // Records taken before the write are still written, so the pointer is
  // read once those writes have had time to finish
  wait_core(300);
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  bursts = u_memory.write_bursts;
  wait_core(MEET_HOLD_CYCLES);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_STATUS), 32'h0, 32'h1);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_DISCARDED), 32'h0);
  if (u_memory.write_bursts != bursts) begin
    fail($sformatf("%0d write bursts while the dump ring was disabled", u_memory.write_bursts -
                                                                         bursts));
  end

  // Enabled again with records waiting, then ENABLE written while the
  // backlog drains
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), pointer);
  $display("tb_top: dump ring held at 0x%0h, 0x%0h just after ENABLE", write_pointer, pointer);
  drain_paused = 1'b0;
  for (int k = 0; k < MEET_ENABLE_WRITES; k++) begin
    wait_core($urandom_range(MEET_ENABLE_GAP_MAX));
    u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  end
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_DISCARDED), 32'h0);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_STATUS), 32'h0, 32'h3);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_CTRL), 32'h1, 32'h1);
  $display("tb_top: %0d records taken after the hold and %0d ENABLE writes",
           ring_log.size() - records_before, MEET_ENABLE_WRITES);
endtask

task automatic test_meet_ring_queue();
  channel_words_t words;
  int waiters[$];
  int running[$];
  bit ok;

  build_sky();
  choose_sample_settings();
  ring_log_keep = 1'b1;
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  l5_channel_words(600, fast_code_rate(L5_BAND), words);
  fw_configure(MEET_IDLE_CHANNEL, words);

  meet_start_waiters(waiters, ok);
  if (!ok) return;
  meet_full_queue(ok);
  if (!ok) return;
  meet_ring_enables();

  // An overrun in the hold is judged by the scoreboard's loss check
  foreach (waiters[k]) begin
    if (stop_reason[waiters[k]] != 0) begin
      $display("tb_top: channel %0d stopped with reason %0d", waiters[k], stop_reason[waiters[k]]);
      continue;
    end
    wait_dumps(waiters[k], dumps_received[waiters[k]] + MEET_RUN_DUMPS, band_cycles(
               L5_BAND, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
    running.push_back(waiters[k]);
  end
  stop_channels(running, 8'd3, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (waiters[k]) check_dump_sequence(waiters[k], 1'b1);
  channel_test_end();
  ring_log_keep = 1'b0;
endtask
