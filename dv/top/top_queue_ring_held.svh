// ============================================================================
// top_queue_ring_held.svh : command pushes while the dump ring is held
// ============================================================================

localparam int HELD_RING_LOG2 = 8;
localparam int HELD_STARTS_MAX = 24;
localparam int HELD_FAILURES = 48;
localparam int HELD_MIXED = 48;
localparam int HELD_START_LEAD_BLOCKS = 40;
localparam int HELD_FIRST_EPOCH = 1000;
localparam int HELD_FAR_EPOCH = 100000;
localparam int HELD_READ_INTERVAL = 37;
localparam int HELD_READ_PUSHES = 6;
localparam int HELD_CYCLES = 60000;

typedef enum int {
  HELD_START,
  HELD_NOT_IDLE,
  HELD_BAD_OPCODE,
  HELD_BAD_ARGUMENT,
  HELD_BAD_RATE,
  HELD_IDLE_COMMAND,
  HELD_EPOCH_BELOW,
  HELD_BAD_CHANNEL,
  HELD_QUEUED,
  HELD_KINDS
} held_kind_e;

typedef struct {
  held_kind_e  kind;
  int          channel;
  logic [3:0]  opcode;
  int          argument;
  logic [7:0]  tag;
  logic [31:0] epoch;
  logic [63:0] payload;
  int          want;
} held_push_t;

held_push_t held_pushes[$];
int         held_idle_channels[$];
int         held_active_channels[$];
int         held_next_start = 0;
bit         held_reading = 1'b0;
int unsigned held_reads = 0;

function automatic held_push_t held_command(input held_kind_e kind);
  held_push_t push;
  int active = held_active_channels.size();

  push.kind = kind;
  push.argument = 0;
  push.tag = 8'(held_pushes.size());
  push.epoch = HELD_FAR_EPOCH + held_pushes.size();
  push.payload = {32'd0, 32'($urandom)};
  push.opcode = OPCODE_CARRIER_RATE;
  push.channel = (active != 0) ? held_active_channels[$urandom_range(active - 1)] :
      held_idle_channels[0];
  case (kind)
    HELD_START: begin
      push.channel = held_next_start++;
      push.opcode = OPCODE_START;
      push.epoch = HELD_FIRST_EPOCH + $urandom_range(1000);
      push.payload = future_start(L5_BAND, HELD_START_LEAD_BLOCKS, $urandom_range(7));
      push.want = STATUS_APPLIED;
    end
    HELD_NOT_IDLE: begin
      push.opcode = OPCODE_START;
      push.payload = future_start(L5_BAND, HELD_START_LEAD_BLOCKS, 0);
      push.want = STATUS_NOT_IDLE;
    end
    HELD_BAD_OPCODE: begin
      push.opcode = 4'($urandom_range(15, 9));
      push.want = STATUS_BAD_FIELD;
    end
    HELD_BAD_ARGUMENT: begin
      push.opcode = OPCODE_STOP;
      push.argument = 1 + $urandom_range(14);
      push.payload = 64'd0;
      push.want = STATUS_BAD_FIELD;
    end
    HELD_BAD_RATE: begin
      push.opcode = OPCODE_CODE_RATE;
      push.payload = {32'd0, BAND_MAX_CODE_RATE[L5_BAND] + 32'($urandom_range(1000, 1))};
      push.want = STATUS_BAD_FIELD;
    end
    HELD_IDLE_COMMAND: begin
      push.channel = held_idle_channels[$urandom_range(held_idle_channels.size() - 1)];
      push.want = STATUS_OUT_OF_ORDER;
    end
    HELD_EPOCH_BELOW: begin
      push.epoch = HELD_FIRST_EPOCH - 1 - $urandom_range(500);
      push.want = STATUS_OUT_OF_ORDER;
    end
    HELD_BAD_CHANNEL: begin
      push.channel = $urandom_range(127, NUM_CHANNELS);
      push.want = STATUS_BAD_CHANNEL;
    end
    default: begin
      push.want = STATUS_STOPPED;
    end
  endcase
  return push;
endfunction

// One push, issued as soon as the previous response came. A push that
// gets no response within the driver's limit ends the test.
task automatic held_push(input held_kind_e kind, output bit ok);
  held_push_t push = held_command(kind);
  logic [1:0] resp;
  int unsigned errors = u_axil.errors;

  if (push.channel < NUM_CHANNELS) begin
    if (kind == HELD_START) begin
      channel_plan_t plan;

      plan.band = L5_BAND;
      plan.start = push.payload;
      plan.first_epoch = push.epoch;
      plan.min_chips = BAND_MIN_CHIPS[L5_BAND];
      plan.max_rate = BAND_MAX_CODE_RATE[L5_BAND];
      plans[push.channel] = plan;
    end
    fw_push(push.channel, push.opcode, push.argument, push.tag, push.epoch, push.payload, resp);
  end else begin
    u_axil.write(REG_CMD_WORD0, {push.tag, 9'd0, 7'(push.channel), 4'(push.argument), push.opcode});
    u_axil.write(REG_CMD_WORD0 + 16'h4, push.epoch);
    u_axil.write(REG_CMD_WORD0 + 16'h8, push.payload[31:0]);
    u_axil.check_bresp = 1'b0;
    u_axil.write(REG_CMD_WORD3, push.payload[63:32]);
    u_axil.check_bresp = 1'b1;
    resp = u_axil.last_bresp;
  end
  held_pushes.push_back(push);
  ok = u_axil.errors == errors && resp === 2'(RESP_OKAY);
  if (!ok) begin
    fail($sformatf("push %0d (kind %0d, opcode %0d, channel %0d) with %0d commands pushed: %s",
                   push.tag, kind, push.opcode, push.channel, held_pushes.size() - 1,
                   u_axil.errors != errors ? "no response" : $sformatf("response %0d", resp)));
    return;
  end
  if (kind == HELD_START) held_active_channels.push_back(push.channel);
endtask

// Register reads issued while the pushes go on
task automatic held_reader();
  while (held_reading) begin
    u_axil.read_expect(REG_ID, ID_VALUE);
    held_reads++;
    wait_core(HELD_READ_INTERVAL);
  end
endtask

// Pushes `count` commands of the kinds in `kinds`, in turn. Writes win
// over a read presented in the same cycle, so the reader in parallel may
// wait to the end of the batch, and a read between pushes every few
// pushes is served at once.
task automatic held_batch(input held_kind_e kinds[$], input int count, output bit ok);
  ok = 1'b1;
  u_axil.valid_delay_max = 0;
  u_axil.ready_delay_max = 0;
  held_reading = 1'b1;
  fork
    held_reader();
  join_none
  for (int k = 0; k < count && ok; k++) begin
    held_kind_e kind = kinds[k%kinds.size()];

    if (k % HELD_READ_PUSHES == HELD_READ_PUSHES - 1) u_axil.read_expect(REG_ID, ID_VALUE);

    if (kind == HELD_BAD_CHANNEL && NUM_CHANNELS == 128) kind = HELD_BAD_OPCODE;
    if (kind == HELD_START && held_next_start >= held_idle_channels[0]) kind = HELD_NOT_IDLE;
    if (held_active_channels.size() == 0 && (kind == HELD_NOT_IDLE || kind == HELD_EPOCH_BELOW ||
                                             kind == HELD_QUEUED)) begin
      kind = HELD_IDLE_COMMAND;
    end
    held_push(kind, ok);
  end
  held_reading = 1'b0;
  wait_core(4 * HELD_READ_INTERVAL);
  u_axil.valid_delay_max = 2;
  u_axil.ready_delay_max = 2;
endtask

// Status record of a push in the log, -1 if none, -2 if more than one
function automatic int held_status_place(input held_push_t push);
  int place = -1;

  foreach (ring_log[k]) begin
    record_t r = ring_log[k];

    if (record_kind(r) != KIND_STATUS || record_tag(r) != int'(push.tag) ||
        record_opcode(r) != int'(push.opcode) || record_epoch(r) != longint'(push.epoch)) begin
      continue;
    end
    if (push.kind != HELD_BAD_CHANNEL && record_channel(r) != push.channel) continue;
    if (place >= 0) return -2;
    place = k;
  end
  return place;
endfunction

// Every push from `first` on has one status record of the expected code,
// and entry failures and STARTs each keep push order in the ring
task automatic held_check(input int first, input string what);
  int last_failure = -1;
  int last_start = -1;
  int limit = held_pushes.size();
  longint unsigned deadline = u_watchdog.cycles + HELD_CYCLES;

  for (int k = first; k < limit; k++) begin
    held_push_t push = held_pushes[k];
    int place;

    if (push.kind == HELD_QUEUED) continue;
    place = held_status_place(push);
    while (place == -1 && u_watchdog.cycles < deadline) begin
      wait_core(64);
      place = held_status_place(push);
    end
    if (place < 0) begin
      fail($sformatf("%s: push %0d (kind %0d, channel %0d): %s", what, k, push.kind, push.channel,
                     place == -1 ? "no status record" : "more than one status record"));
      continue;
    end
    if (record_code(ring_log[place]) != push.want) begin
      fail($sformatf("%s: push %0d (kind %0d, channel %0d): %s, status %0d expected", what, k,
                     push.kind, push.channel, record_text(ring_log[place]), push.want));
    end
    if (push.kind == HELD_START) begin
      if (place < last_start) fail($sformatf("%s: START push %0d out of order in the ring", what, k));
      last_start = place;
    end else begin
      if (place < last_failure) begin
        fail($sformatf("%s: status of push %0d out of push order in the ring", what, k));
      end
      last_failure = place;
    end
  end
  $display("tb_top: %s: %0d pushes answered, %0d register reads meanwhile, %0d records in the ring log",
           what, limit - first, held_reads, ring_log.size());
endtask

task automatic held_hold_ring(input bit disable_ring);
  drain_paused = 1'b1;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  if (disable_ring) u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);
endtask

task automatic held_release_ring(input bit enable_ring);
  logic [31:0] status;

  u_axil.read(ring_reg(RING_DUMP, RING_STATUS), status);
  $display("tb_top: RING_STATUS 0x%08h before the release", status);
  if (enable_ring) u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  drain_paused = 1'b0;
endtask

// Back-to-back pushes of STARTs, entry failures and a mix, first into a
// full ring of three usable slots and then into a disabled ring. The
// channels start 40 blocks ahead, so none dumps before the final restart.
task automatic test_queue_ring_held();
  int starts = (NUM_CHANNELS / 4 < HELD_STARTS_MAX) ? NUM_CHANNELS / 4 : HELD_STARTS_MAX;
  held_kind_e failures[$] = '{
      HELD_NOT_IDLE,
      HELD_BAD_OPCODE,
      HELD_IDLE_COMMAND,
      HELD_BAD_ARGUMENT,
      HELD_EPOCH_BELOW,
      HELD_BAD_CHANNEL,
      HELD_BAD_RATE
  };
  held_kind_e mix[$] = '{HELD_START, HELD_BAD_OPCODE, HELD_QUEUED, HELD_NOT_IDLE, HELD_START,
                         HELD_IDLE_COMMAND, HELD_BAD_CHANNEL, HELD_EPOCH_BELOW};
  held_kind_e start_only[$] = '{HELD_START};
  logic [31:0] write_pointer;
  channel_words_t words;
  int first;
  bit ok;

  build_sky();
  choose_sample_settings();
  dump_ring_log2 = HELD_RING_LOG2;
  channel_test_start();
  fw_load_random_code(CODE_WORDS_RANDOM);
  ring_log_keep = 1'b1;

  for (int channel = 0; channel < 3 * starts; channel++) begin
    l5_channel_words(600, fast_code_rate(L5_BAND), words);
    fw_configure(channel, words);
  end

  // Idle channels get a window too, because the sub-band of their status
  // records comes from it
  for (int channel = 3 * starts; channel < 3 * starts + 4; channel++) begin
    l5_channel_words(600, fast_code_rate(L5_BAND), words);
    fw_configure(channel, words);
    held_idle_channels.push_back(channel);
  end

  // ==========================================================================
  // Full ring
  // ==========================================================================

  held_hold_ring(1'b0);
  first = held_pushes.size();
  held_batch(start_only, starts, ok);
  if (ok) held_batch(failures, HELD_FAILURES, ok);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_STATUS), 32'h2, 32'h3);
  held_release_ring(1'b0);
  if (!ok) return;
  held_check(first, "full ring");

  // ==========================================================================
  // Disabled ring
  // ==========================================================================

  held_hold_ring(1'b1);
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  first = held_pushes.size();
  held_batch(start_only, starts, ok);
  if (ok) held_batch(failures, HELD_FAILURES, ok);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  held_release_ring(1'b1);
  if (!ok) return;
  held_check(first, "disabled ring");

  held_hold_ring(1'b1);
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  first = held_pushes.size();
  held_batch(mix, HELD_MIXED, ok);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  held_release_ring(1'b1);
  if (!ok) return;
  held_check(first, "mix, disabled ring");

  // ==========================================================================
  // Stop by a restart, which retires the queued commands
  // ==========================================================================

  channel_restart_timebase(held_active_channels, ok);
  if (!ok) return;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  foreach (held_pushes[k]) begin
    held_push_t push = held_pushes[k];

    if (push.kind != HELD_QUEUED) continue;
    if (!status_of[push.channel].exists(push.tag) ||
        status_of[push.channel][push.tag] != STATUS_STOPPED) begin
      fail($sformatf("channel %0d: queued command tag %0d not retired STOPPED", push.channel,
                     push.tag));
    end
  end
  channel_test_end();
  ring_log_keep = 1'b0;
  dump_ring_log2 = DUMP_RING_LOG2;
endtask
