// ============================================================================
// top_queue_status_drain.svh : 256 waiting status records drain
// ============================================================================

localparam int DRAIN_RUNNING = 8;
localparam int DRAIN_IDLE = 4;
localparam int DRAIN_PUSH_LIMIT = 320;
localparam int DRAIN_START_EVERY = 10;
localparam int DRAIN_LEVEL_CYCLES = 20000;
localparam int DRAIN_RUN_DUMPS = 2;
localparam logic [31:0] DRAIN_REFUSED_EPOCH = 32'h7000_0000;
localparam logic [7:0] DRAIN_REFUSED_TAG = 8'hEE;

// Dump-ring bursts and responses, in ring order from the set-up on
bit              drain_bus_watch = 1'b0;
longint unsigned drain_cycle = 0;
longint unsigned drain_issue_cycle[$];
longint unsigned drain_response_cycle[$];

always @(posedge core_clk) begin
  drain_cycle++;
  if (drain_bus_watch && core_rst_n) begin
    if (m_axi_awvalid && m_axi_awready && m_axi_awid == AXI_ID_W'(RING_DUMP)) begin
      drain_issue_cycle.push_back(drain_cycle);
    end
    if (m_axi_bvalid && m_axi_bready && m_axi_bid == AXI_ID_W'(RING_DUMP)) begin
      drain_response_cycle.push_back(drain_cycle);
    end
  end
end

// Running channels dump while the ring is held and entry failures and STARTs
// are pushed until CMD_LEVEL reads 256. One push more is refused. Once the
// ring is enabled, every status record lands once, failures in push order
// and STARTs in push order, and CMD_LEVEL returns to 0.
task automatic test_queue_status_drain();
  held_kind_e kinds[$] = '{
      HELD_BAD_OPCODE,
      HELD_NOT_IDLE,
      HELD_IDLE_COMMAND,
      HELD_BAD_ARGUMENT,
      HELD_EPOCH_BELOW,
      HELD_BAD_RATE
  };
  int running[$];
  int active[$];
  channel_words_t words;
  logic [31:0] level = 0;
  logic [31:0] refused_before;
  logic [31:0] overruns;
  logic [31:0] write_pointer;
  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned enabled_at;
  int first_log;
  int last_place = -1;
  int pushes = 0;
  int status;
  bit ok = 1'b1;

  build_sky();
  choose_sample_settings();
  ring_log_keep = 1'b1;
  drain_bus_watch = 1'b1;
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);

  // ==========================================================================
  // Channels
  // ==========================================================================

  for (int channel = 0; channel < DRAIN_RUNNING; channel++) begin
    logic [31:0] rate = fast_code_rate(L5_BAND);

    l5_channel_words(600, rate, words);
    fw_configure(channel, words);
    fw_start(channel, L5_BAND, future_start(L5_BAND, 2, channel), HELD_FIRST_EPOCH +
             $urandom_range(1000), 8'd1, BAND_MIN_CHIPS[L5_BAND], rate);
    running.push_back(channel);
    held_active_channels.push_back(channel);
  end

  // STARTs pushed in the hold take the channels above the running ones
  held_next_start = DRAIN_RUNNING;
  for (int channel = DRAIN_RUNNING; channel < NUM_CHANNELS; channel++) begin
    l5_channel_words(600, fast_code_rate(L5_BAND), words);
    fw_configure(channel, words);
    if (channel >= NUM_CHANNELS - DRAIN_IDLE) held_idle_channels.push_back(channel);
  end
  foreach (running[k]) begin
    wait_status(running[k], 1, 20000, status, ok);
    if (!ok) return;
    wait_dumps(running[k], 1, band_cycles(L5_BAND, 6 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end

  // ==========================================================================
  // Hold the ring and fill the status FIFO
  // ==========================================================================

  held_hold_ring(1'b1);
  u_axil.read(REG_CMD_REFUSED, refused_before);
  u_axil.read(REG_CMD_LEVEL, level);
  if (level != 0) fail($sformatf("CMD_LEVEL %0d before the pushes, 0 expected", level));
  first_log = held_pushes.size();
  u_axil.valid_delay_max = 0;
  u_axil.ready_delay_max = 0;
  while (level < COMMAND_QUEUE_DEPTH && pushes < DRAIN_PUSH_LIMIT && ok) begin
    held_kind_e kind = kinds[pushes%kinds.size()];

    if (pushes % DRAIN_START_EVERY == 0 && held_next_start < held_idle_channels[0]) begin
      kind = HELD_START;
    end
    held_push(kind, ok);
    pushes++;
    u_axil.read(REG_CMD_LEVEL, level);
  end
  u_axil.valid_delay_max = 2;
  u_axil.ready_delay_max = 2;
  $display("tb_top: CMD_LEVEL %0d after %0d pushes with the dump ring disabled", level, pushes);
  if (!ok) return;
  if (level != COMMAND_QUEUE_DEPTH) begin
    fail($sformatf("CMD_LEVEL %0d after %0d accepted pushes, %0d expected", level, pushes,
                   COMMAND_QUEUE_DEPTH));
    return;
  end

  // One push more is refused and writes nothing
  fw_push(running[0], OPCODE_CARRIER_RATE, 0, DRAIN_REFUSED_TAG, DRAIN_REFUSED_EPOCH,
          {32'd0, $urandom}, resp);
  if (resp !== 2'(RESP_SLVERR)) fail($sformatf("push to a full queue: response %0d", resp));
  u_axil.read_expect(REG_CMD_REFUSED, refused_before + 1);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_CMD_REFUSED, 32'(1) << INT_CMD_REFUSED);
  u_axil.read_expect(REG_CMD_LEVEL, COMMAND_QUEUE_DEPTH);

  // ==========================================================================
  // Enable the ring and time the drain
  // ==========================================================================

  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  u_axil.read(ring_reg(RING_DUMP, RING_STATUS), data);
  $display("tb_top: RING_STATUS 0x%08h and write pointer 0x%0h before the enable", data,
           write_pointer);
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  enabled_at = drain_cycle;
  drain_paused = 1'b0;
  held_check(first_log, "drain");
  u_axil.poll(REG_CMD_LEVEL, 32'h1FF, 32'h0, DRAIN_LEVEL_CYCLES / 16, data);

  foreach (ring_log[k]) begin
    if (record_kind(ring_log[k]) == KIND_STATUS && record_epoch(ring_log[k]) ==
        longint'(DRAIN_REFUSED_EPOCH)) begin
      fail($sformatf("a status record for the refused push: %s", record_text(ring_log[k])));
    end
  end
  for (int k = first_log; k < held_pushes.size(); k++) begin
    int place = held_status_place(held_pushes[k]);

    if (place > last_place) last_place = place;
  end
  if (last_place < 0 || last_place >= drain_response_cycle.size()) begin
    fail($sformatf("last status record at ring place %0d, %0d write responses seen", last_place,
                   drain_response_cycle.size()));
  end else begin
    int unsigned after = 0;

    for (int k = 0; k <= last_place; k++) begin
      if (drain_issue_cycle[k] > enabled_at) after++;
    end
    $display("tb_top: drain of %0d status records: %0d cycles from the enable response to the write response of the last, %0d records written meanwhile",
             pushes, drain_response_cycle[last_place] - enabled_at, after);
  end

  // ==========================================================================
  // Running channels carry on, then a restart ends every channel
  // ==========================================================================

  foreach (running[k]) begin
    if (stop_reason[running[k]] != 0) begin
      $display("tb_top: channel %0d stopped with reason %0d during the drain", running[k],
               stop_reason[running[k]]);
      continue;
    end
    wait_dumps(running[k], dumps_received[running[k]] + DRAIN_RUN_DUMPS, band_cycles(
               L5_BAND, 4 * BLOCK_SAMPLES), ok);
    if (!ok) return;
  end
  u_axil.read(REG_OVERRUN_COUNT, overruns);
  $display("tb_top: OVERRUN_COUNT %0d after the drain", overruns);

  foreach (held_active_channels[k]) begin
    if (stop_reason[held_active_channels[k]] == 0) active.push_back(held_active_channels[k]);
  end
  channel_restart_timebase(active, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (running[k]) check_dump_sequence(running[k], 1'b1);
  channel_test_end();
  ring_log_keep = 1'b0;
  drain_bus_watch = 1'b0;
endtask
