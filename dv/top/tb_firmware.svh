// ============================================================================
// tb_firmware.svh : channel firmware routines and dump-ring scoreboard
// ============================================================================

localparam logic [AXI_ADDR_W-1:0] DUMP_RING_BASE = 40'h00_4000_0000;
localparam int DUMP_RING_LOG2 = 16;
localparam logic [AXI_ADDR_W-1:0] CODE_STAGING_BASE = 40'h00_2000_0000;
localparam int DRAIN_INTERVAL_CYCLES = 200;
localparam int MONITOR_HISTORY = 1 << 20;
localparam int MISMATCHES_SHOWN = 20;
localparam int RING_BLOCK_SLOTS = 8;

typedef logic [RECORD_WORDS-1:0][31:0] record_t;
typedef logic [31:0] channel_words_t[CH_CONFIG_WORDS];

typedef struct {
  record_t words;
  real     prompt_i;
  real     prompt_q;
} model_record_t;

typedef struct {
  int              band;
  longint unsigned start;
  int unsigned     first_epoch;
  int unsigned     min_chips;
  logic [31:0]     max_rate;
  longint unsigned longest_epoch_samples;
} channel_plan_t;

// ============================================================================
// State
// ============================================================================

// +model_only runs a channel test against the channel model alone, with the
// model's records standing in for the ring, to check the test's own set-up.
bit              model_only = 1'b0;

// A test that clears compare_model leaves the channel model idle and does
// its own checks on the ring records.
bit              compare_model = 1'b1;

bit              feed_running = 1'b0;
// Acquisition tests also give every sub-band sample to the acquisition model.
bit              acq_feed = 1'b0;
longint unsigned feed_count = 0;
longint unsigned feed_newest           [       BANDS];
bit              feed_have             [       BANDS];
longint          sig_offset = 0;
longint unsigned timebase_count = 0;

channel_plan_t   plans                 [int];
bit              hold_matching         [NUM_CHANNELS];

record_t         hw_pending            [NUM_CHANNELS] [$];
model_record_t   model_buffer          [NUM_CHANNELS] [$];
record_t         received              [NUM_CHANNELS] [$];
model_record_t   matched_dumps         [NUM_CHANNELS] [$];
int              status_of             [NUM_CHANNELS] [int];
int              stop_reason           [NUM_CHANNELS];
int unsigned     dumps_received        [NUM_CHANNELS];
longint          last_dump_epoch       [NUM_CHANNELS];
longint unsigned last_dump_sample      [NUM_CHANNELS];

int              dump_ring_log2 = DUMP_RING_LOG2;
bit              drain_paused = 1'b0;
int unsigned     drain_interval = DRAIN_INTERVAL_CYCLES;
bit              dump_ring_watch = 1'b0;
int unsigned     dump_ring_next_slot = 0;
int unsigned     ring_read_pointer = 0;
int unsigned     ring_peak_records = 0;
int unsigned     records_compared = 0;
int unsigned     record_mismatches = 0;
int unsigned     pushes_accepted = 0;
int unsigned     pushes_refused = 0;
bit              ring_gaps_allowed = 1'b0;
int unsigned     ring_gap_records = 0;

// Every record in ring order, kept while ring_log_keep is set
bit              ring_log_keep = 1'b0;
record_t         ring_log              [$];

// ============================================================================
// Record fields
// ============================================================================

// Fields are read through the record layouts of the design package, whose
// bit 0 is bit 0 of word 0.
function automatic kg_pkg::ring_record_t as_record(input record_t r);
  return kg_pkg::ring_record_t'(r);
endfunction

function automatic int record_kind(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return int'(rec.dump.header.kind);
endfunction

function automatic int record_channel(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return int'(rec.dump.header.channel);
endfunction

// Dump flags, status code or stop reason
function automatic int record_code(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  case (record_kind(r))
    KIND_DUMP:   return int'(rec.dump.flags);
    KIND_STATUS: return int'(rec.command.status);
    default:     return int'(rec.channel_stop.reason);
  endcase
endfunction

function automatic int record_opcode(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return int'(rec.command.opcode);
endfunction

function automatic int record_tag(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return int'(rec.command.tag);
endfunction

// Epoch of a dump, the epoch a command names, or the epoch of a stop
function automatic longint unsigned record_epoch(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  case (record_kind(r))
    KIND_DUMP:   return longint'(rec.dump.epoch);
    KIND_STATUS: return longint'(rec.command.epoch);
    default:     return longint'(rec.channel_stop.epoch);
  endcase
endfunction

function automatic kg_pkg::dump_flags_t dump_flags(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return rec.dump.flags;
endfunction

function automatic longint unsigned dump_last_sample(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return longint'(rec.dump.last_sample);
endfunction

function automatic int unsigned dump_count(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return int'(rec.dump.sample_count);
endfunction

function automatic longint unsigned stop_next_sample(input record_t r);
  kg_pkg::ring_record_t rec = as_record(r);

  return rec.channel_stop.next_sample;
endfunction

function automatic real tap_power(input record_t r, input int tap);
  kg_pkg::ring_record_t rec = as_record(r);
  real i = real'($signed(rec.dump.sums[tap][0]));
  real q = real'($signed(rec.dump.sums[tap][1]));

  return i * i + q * q;
endfunction

function automatic string record_text(input record_t r);
  int code = record_code(r);
  int tag = record_tag(r);
  int opcode = record_opcode(r);
  int unsigned count = dump_count(r);
  longint unsigned last = dump_last_sample(r);
  longint unsigned next = stop_next_sample(r);

  case (record_kind(
      r
  ))
    KIND_DUMP:
    return $sformatf(
        "dump of epoch %0d (flags 0x%02h, %0d samples to %0d)", record_epoch(r), code, count, last
    );
    KIND_STATUS:
    return $sformatf(
        "status %0d of opcode %0d tag %0d epoch %0d", code, opcode, tag, record_epoch(r)
    );
    KIND_STOP:
    return $sformatf("stop reason %0d epoch %0d next sample %0d", code, record_epoch(r), next);
    default: return $sformatf("record of kind %0d", record_kind(r));
  endcase
endfunction

// ============================================================================
// Sample feed
// ============================================================================

// The model takes every sub-band sample from the ADC codes the monitor kept,
// from the restart count on, so it never falls behind the engines.
function automatic void feed_sample(input longint unsigned count);
  logic [11:0] codes = u_monitor.history[count%MONITOR_HISTORY];
  int mask;

  mask = kgm_fe_push(count, byte'(codes[3:0]), byte'(codes[7:4]), byte'(codes[11:8]));
  for (int band = 0; band < BANDS; band++) begin
    if (mask[band]) begin
      longint unsigned index;
      shortint value_i;
      shortint value_q;
      byte out_i;
      byte out_q;
      byte blanked;

      kgm_fe_output(band, index, value_i, value_q);
      void'(kgm_mit_push(band, index, value_i, value_q, out_i, out_q, blanked));
      kgm_band_sample_blanked(band, index, out_i, out_q, blanked);
      if (acq_feed) kgm_acq_band_sample(band, index, out_i, out_q);
      feed_newest[band] = index;
      feed_have[band]   = 1'b1;
    end
  end
endfunction

always @(posedge core_clk) begin
  if (feed_running) begin
    while (feed_count < u_monitor.count) begin
      feed_sample(feed_count);
      feed_count++;
    end
  end
  if (core_rst_n && dump_ring_watch && m_axi_awvalid && m_axi_awready &&
      m_axi_awid == AXI_ID_W'(RING_DUMP)) begin
    watch_dump_ring_write();
  end
end

// Dump-ring writes go to one slot after another and never to the slot
// before the read pointer. The block sees firmware's read pointer later
// than the testbench, so the check is on the safe side.
function automatic void watch_dump_ring_write();
  int unsigned slots = (1 << dump_ring_log2) / RECORD_BYTES;
  longint unsigned offset = longint'(m_axi_awaddr) - longint'(DUMP_RING_BASE);
  int unsigned slot = int'(offset / RECORD_BYTES);

  if (m_axi_awaddr < DUMP_RING_BASE || offset >= (longint'(1) << dump_ring_log2) ||
      offset % RECORD_BYTES != 0) begin
    fail($sformatf("dump-ring write to 0x%010h, outside the ring", m_axi_awaddr));
  end else if (slot != dump_ring_next_slot) begin
    fail($sformatf("dump-ring write to slot %0d, slot %0d was next", slot, dump_ring_next_slot));
  end else if ((slot + 1) % slots == ring_read_pointer / RECORD_BYTES) begin
    fail($sformatf(
         "dump-ring write to slot %0d with the read pointer at slot %0d, so the ring was full",
         slot,
         ring_read_pointer / RECORD_BYTES
         ));
  end
  dump_ring_next_slot = (slot + 1) % slots;
endfunction

// Synthesis time of a receiver count
function automatic longint unsigned synthesis_time(input longint unsigned count);
  return longint'(count) + sig_offset;
endfunction

// ============================================================================
// Firmware: set-up
// ============================================================================

task automatic fw_ring_setup();
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h0);
  u_axil.write(ring_reg(RING_DUMP, RING_BASE_LO), DUMP_RING_BASE[31:0]);
  u_axil.write(ring_reg(RING_DUMP, RING_BASE_HI), {24'd0, DUMP_RING_BASE[39:32]});
  u_axil.write(ring_reg(RING_DUMP, RING_SIZE), 32'(dump_ring_log2));
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), 32'h0);
  ring_read_pointer = 0;
  dump_ring_next_slot = 0;
  u_axil.write(ring_reg(RING_DUMP, RING_READ), 32'h0);
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
endtask

// Code-memory load
task automatic fw_load_code(input int unsigned first_word, input logic [127:0] image[$]);
  logic [31:0] status;

  foreach (image[w]) begin
    u_memory.poke(CODE_STAGING_BASE + AXI_ADDR_W'(16 * w), image[w]);
    kgm_codemem_write(first_word + w, image[w][31:0], image[w][63:32], image[w][95:64],
                      image[w][127:96]);
  end
  run_load(CODE_STAGING_BASE, image.size(), first_word, "code load", status);
  if (status[1:0] != 2'b00) fail($sformatf("code load ended with LOAD_STATUS 0x%0h", status));
endtask

task automatic fw_load_random_code(input int unsigned words);
  logic [127:0] image[$];

  repeat (words) image.push_back({$urandom, $urandom, $urandom, $urandom});
  fw_load_code(0, image);
endtask

// Channel window
task automatic fw_configure(input int channel, input channel_words_t words);
  int unsigned refused = 0;

  u_axil.write(REG_CH_SELECT, 32'(channel));
  u_axil.write(REG_CH_WORD, 32'h0);
  u_axil.check_bresp = 1'b0;
  for (int word = 0; word < CH_CONFIG_WORDS; word++) begin
    u_axil.write(REG_CH_DATA, words[word]);
    if (u_axil.last_bresp != RESP_OKAY) refused++;
    kgm_chan_config(channel, word, words[word]);
  end
  u_axil.check_bresp = 1'b1;
  if (refused != 0) begin
    fail($sformatf(
         "channel %0d: %0d of %0d window writes refused while the channel is idle",
         channel,
         refused,
         CH_CONFIG_WORDS
         ));
  end
endtask

// Opens the timebase and reads its restart count. After an ADC reset the
// timebase opens again by itself, so ENABLE is left as it is.
task automatic fw_open_timebase(output longint unsigned c0, input bit set_enable = 1'b1);
  logic [31:0] data;
  logic [31:0] count_low;
  logic [31:0] count_high;

  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  if (set_enable) u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  u_axil.poll(REG_SAMPLE_STATUS, 32'h1, 32'h1, 200, data);
  u_axil.read(REG_RESTART_COUNT_LO, count_low);
  u_axil.read(REG_RESTART_COUNT_HI, count_high);
  c0 = {count_high, count_low};
  if (c0 > u_monitor.count || u_monitor.count - c0 > 4096) begin
    fail($sformatf("restart count %0d against ADC count %0d", c0, u_monitor.count));
  end
endtask

// Feeds the models from the restart count on
task automatic feed_from(input longint unsigned c0);
  kgm_fe_restart(c0, sample_settings.nco[0], sample_settings.nco[1], sample_settings.nco[2]);
  kgm_mit_restart();
  for (int band = 0; band < BANDS; band++) feed_have[band] = 1'b0;
  feed_count   = c0;
  feed_running = 1'b1;

  // Count C is sampled one edge after the driver made synthesis sample T - 1.
  @(negedge adc_clk);
  sig_offset = longint'(kgm_sig_time()) - 1 - longint'(u_monitor.count);
  $display("tb_top: timebase open at restart count %0d", c0);
endtask

// Timebase and model start
task automatic channel_open_timebase();
  fw_open_timebase(timebase_count);
  feed_from(timebase_count);
endtask

// Restart of the timebase by ENABLE while channels run. Every channel stops
// with TIMEBASE, and the model takes the new timebase once it has every
// stop. The feed runs on past the clear, so the model holds every sample
// that reached the rings.
task automatic channel_restart_timebase(input int active[$], output bit ok);
  ok = 1'b1;
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  wait_core(200);
  feed_running = 1'b0;
  fw_open_timebase(timebase_count);
  foreach (active[k]) begin
    bit stopped;

    wait_stop(active[k], 40000, stopped);
    if (!stopped) ok = 1'b0;
    else if (stop_reason[active[k]] != STOP_TIMEBASE) begin
      fail($sformatf("channel %0d: stop reason %0d at a restart", active[k],
                     stop_reason[active[k]]));
    end
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  kgm_chan_timebase();
  feed_from(timebase_count);
endtask

task automatic channel_test_start();
  model_only = $test$plusargs("model_only");
  if (model_only) $display("tb_top: model_only: records come from the channel model alone");

  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    last_dump_epoch[channel] = -1;
    stop_reason[channel] = 0;
  end
  u_adc.enable = 1'b1;
  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);

  configure_sample_path();
  kgm_chan_reset();
  kgm_chan_channels(NUM_CHANNELS);
  fw_ring_setup();
  dump_ring_watch = 1'b1;
  channel_open_timebase();
  fork
    drain_dump_ring();
  join_none
endtask

// After a core reset every channel is gone without records, so the
// scoreboard and the channel model start again.
function automatic void scoreboard_reset();
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    hw_pending[channel].delete();
    model_buffer[channel].delete();
    received[channel].delete();
    matched_dumps[channel].delete();
    status_of[channel].delete();
    stop_reason[channel] = 0;
    dumps_received[channel] = 0;
    last_dump_epoch[channel] = -1;
    hold_matching[channel] = 1'b0;
  end
  plans.delete();
  kgm_chan_reset();
  kgm_chan_channels(NUM_CHANNELS);
endfunction

// Start sample on a lane, blocks ahead
function automatic longint unsigned future_start(input int band, input int blocks, input int lane);
  return ((feed_newest[band] + longint'(blocks * BLOCK_SAMPLES)) & ~longint'(7)) + longint'(lane);
endfunction

// ============================================================================
// Firmware: commands
// ============================================================================

// Pushes a command and mirrors it into the model once the block took it.
// Matching of the channel's records waits while the push is under way,
// because a command for an epoch the model has begun takes the model back.
task automatic fw_push(input int channel, input logic [3:0] opcode, input int argument,
                       input logic [7:0] tag, input int unsigned epoch, input logic [63:0] payload,
                       output logic [1:0] resp, input bit near = 1'b0);
  bit held = hold_matching[channel];

  hold_matching[channel] = 1'b1;
  u_axil.write(REG_CMD_WORD0, {tag, 9'd0, 7'(channel), 4'(argument), opcode});
  u_axil.write(REG_CMD_WORD0 + 16'h4, epoch);
  u_axil.write(REG_CMD_WORD0 + 16'h8, payload[31:0]);
  u_axil.check_bresp = 1'b0;
  u_axil.write(REG_CMD_WORD3, payload[63:32]);
  u_axil.check_bresp = 1'b1;
  resp = u_axil.last_bresp;

  if (resp == RESP_OKAY) begin
    pushes_accepted++;
    if (compare_model)
      void'(kgm_chan_push(
          channel, int'(opcode), argument, int'(tag), epoch, payload[31:0], payload[63:32]
      ));
    if (model_only && near) kgm_chan_resolve(channel, int'(tag), 1);
  end else if (resp == RESP_SLVERR) begin
    pushes_refused++;
  end else begin
    fail($sformatf("push of opcode %0d for channel %0d got response %0d", opcode, channel, resp));
  end
  hold_matching[channel] = held;
endtask

task automatic fw_push_okay(input int channel, input logic [3:0] opcode, input logic [7:0] tag,
                            input int unsigned epoch, input logic [63:0] payload,
                            input bit near = 1'b0);
  logic [1:0] resp;

  fw_push(channel, opcode, 0, tag, epoch, payload, resp, near);
  if (resp != RESP_OKAY) begin
    fail($sformatf("push of opcode %0d tag %0d for channel %0d refused", opcode, tag, channel));
  end
endtask

task automatic fw_start(input int channel, input int band, input longint unsigned start,
                        input int unsigned epoch, input logic [7:0] tag,
                        input int unsigned min_chips, input logic [31:0] max_rate);
  channel_plan_t plan;

  plan.band = band;
  plan.start = start;
  plan.first_epoch = epoch;
  plan.min_chips = min_chips;
  plan.max_rate = max_rate;
  plan.longest_epoch_samples = 0;
  plans[channel] = plan;
  dumps_received[channel] = 0;
  last_dump_epoch[channel] = -1;
  stop_reason[channel] = 0;
  status_of[channel].delete();
  received[channel].delete();
  fw_push_okay(channel, OPCODE_START, tag, epoch, start);
endtask

// An epoch that the channel cannot have reached yet: one past the newest
// dump, plus every epoch that could have begun in the samples since, at
// the shortest epoch the test can make.
function automatic longint unsigned epoch_bound(input int channel);
  channel_plan_t   plan = plans[channel];
  longint unsigned newest = feed_newest[plan.band];
  longint unsigned epoch;
  longint unsigned from;

  if (last_dump_epoch[channel] >= 0) begin
    epoch = longint'(last_dump_epoch[channel]) + 1;
    from  = last_dump_sample[channel] + 1;
  end else begin
    epoch = plan.first_epoch;
    from  = plan.start;
  end
  if (newest < from) return epoch + 1;
  return epoch + 1 + ((newest - from + 1) * plan.max_rate) / (longint'(plan.min_chips) << 32);
endfunction

// ============================================================================
// Waiting
// ============================================================================

task automatic wait_status(input int channel, input int tag, input longint unsigned cycles,
                           output int status, output bit ok);
  longint unsigned limit = u_watchdog.cycles + cycles;

  while (!status_of[channel].exists(tag) && u_watchdog.cycles < limit) wait_core(64);
  ok = status_of[channel].exists(tag);
  status = ok ? status_of[channel][tag] : -1;
  if (!ok) begin
    fail($sformatf("channel %0d: no status record for tag %0d in %0d cycles", channel, tag, cycles
         ));
  end
endtask

task automatic wait_dumps(input int channel, input int unsigned count,
                          input longint unsigned cycles, output bit ok);
  longint unsigned limit = u_watchdog.cycles + cycles;

  while (dumps_received[channel] < count && stop_reason[channel] == 0 &&
         u_watchdog.cycles < limit) begin
    wait_core(64);
  end
  ok = dumps_received[channel] >= count;
  if (!ok) begin
    fail($sformatf(
         "channel %0d: %0d of %0d dumps in %0d cycles%s",
         channel,
         dumps_received[channel],
         count,
         cycles,
         stop_reason[channel] != 0 ? $sformatf(
             ", stopped with reason %0d", stop_reason[channel]
         ) : ""
         ));
  end
endtask

task automatic wait_stop(input int channel, input longint unsigned cycles, output bit ok);
  longint unsigned limit = u_watchdog.cycles + cycles;

  while (stop_reason[channel] == 0 && u_watchdog.cycles < limit) wait_core(64);
  ok = stop_reason[channel] != 0;
  if (!ok) fail($sformatf("channel %0d: no channel-stop record in %0d cycles", channel, cycles));
endtask

// Cycles for samples to reach the engines
function automatic longint unsigned band_cycles(input int band, input longint unsigned samples);
  longint unsigned adc = (samples + 2 * BLOCK_SAMPLES) * longint'(BAND_DECIMATION[band]);

  return adc * ADC_PERIOD_PS / CORE_PERIOD_PS + 2000;
endfunction

// Samples per epoch
function automatic longint unsigned epoch_samples(input longint unsigned chips,
                                                  input logic [31:0] rate);
  return ((chips << 32) + longint'(rate) - 1) / longint'(rate);
endfunction

// ============================================================================
// Scoreboard
// ============================================================================

function automatic bit pull_model(input int channel);
  int unsigned   words [KGC_RECORD_WORDS];
  model_record_t entry;

  if (hold_matching[channel]) return 1'b0;
  if (kgm_chan_record_pop(channel, words) == 0) return 1'b0;
  foreach (words[w]) entry.words[w] = words[w];
  entry.prompt_i = 0.0;
  entry.prompt_q = 0.0;
  if (record_kind(entry.words) == KIND_DUMP)
    kgm_chan_prompt_double(channel, entry.prompt_i, entry.prompt_q);
  model_buffer[channel].push_back(entry);
  return 1'b1;
endfunction

function automatic bit is_applied_status(input record_t r);
  return record_kind(r) == KIND_STATUS && record_code(r) == STATUS_APPLIED &&
      record_opcode(r) != OPCODE_START;
endfunction

function automatic void compare_record(input int channel, input record_t hw, input record_t want);
  records_compared++;
  if (hw === want) return;
  record_mismatches++;
  if (record_mismatches > MISMATCHES_SHOWN) return;
  fail($sformatf("channel %0d: ring holds %s, model %s", channel, record_text(hw), record_text(want)
       ));
  for (int w = 0; w < RECORD_WORDS; w++) begin
    if (hw[w] !== want[w]) $display("tb_top:   word %0d: 0x%08h, model 0x%08h", w, hw[w], want[w]);
  end
endfunction

// Matches the channel's records in ring order. Dumps and stop records
// follow the model's order exactly. A status record is taken from among the
// model's records, because only APPLIED statuses have a stated place: after
// the dump before the epoch they name and before the dump of that epoch.
function automatic void match_channel(input int channel);
  while (hw_pending[channel].size() != 0 && !hold_matching[channel]) begin
    record_t hw = hw_pending[channel][0];
    string text = record_text(hw);
    int unsigned words[KGC_RECORD_WORDS];
    model_record_t entry;

    if (record_kind(hw) == KIND_STATUS) begin
      int ahead_kind;
      int unsigned ahead_epoch;

      if (kgm_chan_take_status(
              channel, record_opcode(hw), record_tag(hw), 32'(record_epoch(hw)), words, ahead_kind, ahead_epoch
          ) == 0)
        return;
      if (record_code(hw) == STATUS_STOPPED && ahead_kind == KIND_STOP) begin
        fail($sformatf("channel %0d: %s came before the stop record", channel, text));
      end
      if (is_applied_status(hw) && ahead_kind == KIND_DUMP) begin
        fail($sformatf(
             "channel %0d: %s came before the dump of epoch %0d", channel, text, ahead_epoch));
      end
    end else begin
      int applied_tag;

      if (kgm_chan_take_next(channel, words, applied_tag) == 0) return;
      if (applied_tag >= 0) begin
        fail($sformatf(
             "channel %0d: %s came before the APPLIED status of tag %0d", channel, text, applied_tag
             ));
      end

      // Dumps the model made that the ring lacks: before a stop they are
      // lost, and while ring_gaps_allowed is set they are taken as
      // discarded by a ring error.
      foreach (words[w]) entry.words[w] = words[w];
      while (record_kind(entry.words) == KIND_DUMP && (record_kind(hw) == KIND_STOP ||
             (ring_gaps_allowed && record_kind(hw) == KIND_DUMP &&
              record_epoch(entry.words) < record_epoch(hw)))) begin
        if (ring_gaps_allowed) begin
          ring_gap_records++;
        end else begin
          records_compared++;
          record_mismatches++;
          fail($sformatf(
               "channel %0d: model %s is missing from the ring before %s",
               channel,
               record_text(
                   entry.words
               ),
               text
               ));
        end
        if (kgm_chan_take_next(channel, words, applied_tag) == 0) return;
        foreach (words[w]) entry.words[w] = words[w];
      end
    end

    foreach (words[w]) entry.words[w] = words[w];
    compare_record(channel, hw, entry.words);
    if (record_kind(hw) == KIND_DUMP) begin
      kgm_chan_prompt_double(channel, entry.prompt_i, entry.prompt_q);
      matched_dumps[channel].push_back(entry);
    end
    void'(hw_pending[channel].pop_front());
  end
endfunction

// An overrun needs the channel's next block, or the block it was reading, to
// have left the intact window. Block k can have been written over only once
// block k + 8 was fed, and the samples fed by the time the record is read can
// only be ahead of the ring at the overrun. A block whose first sample came
// before the restart count was never complete in the timebase. A record read
// after a later restart is judged against that restart, which only widens
// what is taken as lost.
function automatic void check_overrun_loss(input int channel, input record_t stop);
  int              band = plans[channel].band;
  longint unsigned fed = feed_newest[band];
  longint unsigned next = stop_next_sample(stop);
  longint unsigned first_sample;
  longint unsigned first_block;

  if (next == 0) return;

  // First complete block of the timebase
  first_sample = (timebase_count + BAND_DECIMATION[band] - 1) / BAND_DECIMATION[band];
  first_block  = (first_sample + BLOCK_SAMPLES - 1) / BLOCK_SAMPLES;
  if (next / BLOCK_SAMPLES < first_block) return;

  if (longint'((next - 1) / BLOCK_SAMPLES) > longint'(fed / BLOCK_SAMPLES) - RING_BLOCK_SLOTS) begin
    fail($sformatf(
         "channel %0d: %s, while sample %0d was the newest fed, so no block it reads was lost",
         channel,
         record_text(
             stop
         ),
         fed
         ));
  end
endfunction

// Takes a record from the ring: reports free outcomes and hardware stops to
// the model, then queues the record for matching.
function automatic void route_record(input record_t r);
  int channel = record_channel(r);
  int kind = record_kind(r);

  if (ring_log_keep) ring_log.push_back(r);
  if (kind != KIND_DUMP && kind != KIND_STATUS && kind != KIND_STOP) begin
    fail($sformatf("dump ring holds a record of kind %0d", kind));
    return;
  end

  // A BAD_CHANNEL status names no channel of the build, so it stays in the log alone
  if (kind == KIND_STATUS && record_code(r) == STATUS_BAD_CHANNEL) return;
  if (channel >= NUM_CHANNELS) begin
    fail($sformatf("%s for channel %0d, beyond the build", record_text(r), channel));
    return;
  end
  if (!model_only && compare_model && kind == KIND_STATUS && record_opcode(
          r
      ) != OPCODE_START && (record_code(
          r
      ) == STATUS_APPLIED || record_code(
          r
      ) == STATUS_LATE)) begin
    kgm_chan_resolve(channel, record_tag(r), record_code(r) == STATUS_APPLIED);
  end
  if (!model_only && compare_model && kind == KIND_STOP && (record_code(
          r
      ) == STOP_OVERRUN || record_code(
          r
      ) == STOP_TIMEBASE)) begin
    kgm_chan_stop(channel, record_code(r), stop_next_sample(r));
  end

  received[channel].push_back(r);
  case (kind)
    KIND_DUMP: begin
      dumps_received[channel]++;
      last_dump_epoch[channel]  = longint'(record_epoch(r));
      last_dump_sample[channel] = dump_last_sample(r);
    end
    KIND_STATUS: status_of[channel][record_tag(r)] = record_code(r);
    default: begin
      stop_reason[channel] = record_code(r);
      if (!model_only && record_code(r) == STOP_OVERRUN && plans.exists(channel)) begin
        check_overrun_loss(channel, r);
      end
    end
  endcase
  if (!model_only && compare_model) hw_pending[channel].push_back(r);
endfunction

task automatic read_ring_record(input int unsigned offset, output record_t r);
  kg_pkg::ring_record_t rec;

  for (int beat = 0; beat < RECORD_BYTES / AXI_BEAT_BYTES; beat++) begin
    rec.bits[AXI_DATA_W*beat+:AXI_DATA_W] =
        u_memory.peek(DUMP_RING_BASE + AXI_ADDR_W'(offset + AXI_BEAT_BYTES * beat));
  end
  r = record_t'(rec);
endtask

// Ring service
task automatic drain_dump_ring();
  int unsigned size;
  logic [31:0] write_pointer;
  record_t r;

  forever begin
    wait_core(drain_interval);
    size = 1 << dump_ring_log2;
    if (model_only) begin
      foreach (plans[channel]) begin
        while (!hold_matching[channel] && pull_model(
            channel
        )) begin
          model_record_t entry = model_buffer[channel].pop_front();

          route_record(entry.words);
          records_compared++;
          if (record_kind(entry.words) == KIND_DUMP) matched_dumps[channel].push_back(entry);
        end
      end
      continue;
    end

    if (drain_paused) continue;
    u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
    if (write_pointer >= size || write_pointer % RECORD_BYTES != 0) begin
      fail($sformatf("dump ring write pointer 0x%08h", write_pointer));
      continue;
    end
    if (write_pointer != ring_read_pointer) begin
      int unsigned waiting = ((write_pointer - ring_read_pointer) % size) / RECORD_BYTES;

      if (waiting > ring_peak_records) ring_peak_records = waiting;
      while (ring_read_pointer != write_pointer) begin
        read_ring_record(ring_read_pointer, r);
        route_record(r);
        ring_read_pointer = (ring_read_pointer + RECORD_BYTES) % size;
      end
      u_axil.write(ring_reg(RING_DUMP, RING_READ), ring_read_pointer);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (hw_pending[channel].size() != 0) match_channel(channel);
    end
  end
endtask

// ============================================================================
// Engine counters
// ============================================================================

// Reading ENG_BUSY_LO latches the other three words of the engine.
task automatic fw_read_engine(input int engine, output longint unsigned busy,
                              output longint unsigned total);
  logic [15:0] base = REG_ENG_BASE + ENG_STRIDE * 16'(engine);
  logic [31:0] busy_low;
  logic [31:0] busy_high;
  logic [31:0] total_low;
  logic [31:0] total_high;

  u_axil.read(base + ENG_BUSY_LO, busy_low);
  u_axil.read(base + ENG_BUSY_HI, busy_high);
  u_axil.read(base + ENG_TOTAL_LO, total_low);
  u_axil.read(base + ENG_TOTAL_HI, total_high);
  busy  = {busy_high[15:0], busy_low};
  total = {total_high[15:0], total_low};
endtask

// Newest sample of the channel's band minus the end of its newest dump, or
// its start sample before the first dump
function automatic longint channel_lag(input int channel);
  channel_plan_t plan = plans[channel];
  longint unsigned done = (dumps_received[channel] != 0) ? last_dump_sample[channel] + 1 :
      plan.start;

  return longint'(feed_newest[plan.band]) - longint'(done);
endfunction

// ============================================================================
// End of a channel test
// ============================================================================

// Leftover records
task automatic channel_test_end();
  wait_core(4 * DRAIN_INTERVAL_CYCLES);
  foreach (plans[channel]) begin
    match_channel(channel);
    if (hw_pending[channel].size() != 0) begin
      int unsigned left = hw_pending[channel].size();
      string text = record_text(hw_pending[channel][0]);

      fail($sformatf("channel %0d: %0d ring records not matched, first %s", channel, left, text));
    end
    if (stop_reason[channel] != 0 && !model_only) begin
      while (pull_model(channel));
      for (int k = 0; k < model_buffer[channel].size(); k++) begin
        string text = record_text(model_buffer[channel][k].words);

        fail($sformatf("channel %0d: model %s never reached the ring", channel, text));
      end
    end
  end
  if (kgm_chan_errors() != 0)
    fail($sformatf("channel model reported %0d errors", kgm_chan_errors()));
  if (kgm_fe_errors() != 0 || kgm_mit_errors() != 0) fail("the model saw samples out of order");
  if (model_only) begin
    $display("tb_top: model_only: %0d records taken from the channel model, none compared",
             records_compared);
  end else if (!compare_model) begin
    $display("tb_top: ring records not compared with the channel model in this test");
  end else begin
    $display("tb_top: %0d records compared with the channel model, %0d differed", records_compared,
             record_mismatches);
  end
  $display("tb_top: %0d pushes accepted, %0d refused", pushes_accepted, pushes_refused);
endtask

// ============================================================================
// Channel configurations
// ============================================================================

function automatic logic [31:0] random_lfsr_word();
  return {2'd0, 14'($urandom), 2'd0, 1'b1, 13'($urandom)};
endfunction

// Random codes and start phase within the loaded words
function automatic void random_channel_words(
    input int band, input int length, input int periods, input logic [31:0] code_rate,
    input int unsigned code_words, output channel_words_t words);
  int pilot_length = (($urandom_range(3) == 0) ? 1 : 1 + $urandom_range(SECONDARY_MAX - 1));
  int data_length = (($urandom_range(3) == 0) ? 1 : 1 + $urandom_range(SECONDARY_MAX - 1));
  int unsigned code_bits = 128 * code_words;
  int modulation = $urandom_range(MOD_CBOC);

  foreach (words[w]) words[w] = 32'h0;
  words[CH_CTRL] = {
    8'd0,
    8'd0,
    6'd0,
    1'b1,  // DUMP_ENABLE
    2'd0,  // open loop
    2'(modulation),
    1'($urandom),  // DATA_ENABLE
    1'($urandom),  // DATA_SOURCE
    1'($urandom),  // PILOT_SOURCE
    2'(band)
  };
  words[CH_CODE] = {8'd0, 8'(periods), 2'd0, 14'(length)};
  words[CH_SECONDARY] = {
    4'd0, 12'($urandom_range(code_words - 1)), 8'(data_length), 8'(pilot_length)
  };
  words[CH_SECONDARY_DATA] = 32'($urandom_range(code_words - 1));
  for (int w = CH_PILOT_LFSR1; w <= CH_DATA_INIT2; w += 2) begin
    words[w]   = random_lfsr_word();
    words[w+1] = {18'd0, 14'($urandom_range(16383, 1))};
  end
  words[CH_PILOT_BASE] = $urandom_range(code_bits - length);
  words[CH_DATA_BASE] = $urandom_range(code_bits - length);
  words[CH_TAPS_EARLY] = {16'(-$urandom_range(256, 32)), 16'(-$urandom_range(2048, 512))};
  words[CH_TAPS_LATE] = {16'($urandom_range(2048, 512)), 16'($urandom_range(256, 32))};
  words[CH_START_FRACTION] = $urandom;
  words[CH_START_CHIP] = {
    8'($urandom_range(periods - 1)),
    1'b0,
    7'($urandom_range(pilot_length - 1)),
    2'd0,
    14'($urandom_range(length - 1))
  };
  words[CH_START_CARRIER] = $urandom;
  words[CH_START_CYCLES] = $urandom;
  words[CH_START_CODE_RATE] = code_rate;
  words[CH_START_CARRIER_RATE] = 32'($signed(32'($urandom_range(400_000_000))) - 200_000_000);
endfunction

// Start phase and rates of a channel that follows a synthesized satellite.
// The sub-band sample n stands for the ADC input at receiver count n D_b
// less the group delay of the chain.
function automatic void follow_satellite(
    input int sat, input int band, input longint unsigned start, input int length,
    input int periods, input int pilot_secondary_length, inout channel_words_t words);
  longint unsigned time_now = synthesis_time(
      start * longint'(BAND_DECIMATION[band]) - longint'(BAND_GROUP_DELAY[band])
  );
  real phase = kgm_sig_sat_code_phase(sat, time_now);
  real code_per_adc = (kgm_sig_sat_code_phase(sat, time_now + 1_000_000) - phase) / 1.0e6;
  real carrier_per_adc = (kgm_sig_sat_carrier_phase(
      sat, time_now + 1_000_000
  ) - kgm_sig_sat_carrier_phase(
      sat, time_now
  )) / 1.0e6;
  real mixer = real'(sample_settings.nco[band]) / 4294967296.0;
  real carrier;
  real offset_chips;
  longint period;
  int chip;
  longint unsigned fraction;

  period = longint'($floor(phase / real'(length)));
  offset_chips = phase - real'(period) * real'(length);
  chip = int'($floor(offset_chips));
  fraction = longint'($floor((offset_chips - real'(chip)) * 4294967296.0));
  if (fraction > 64'hFFFF_FFFF) fraction = 64'hFFFF_FFFF;

  carrier = carrier_per_adc - mixer;
  carrier = carrier - $floor(carrier + 0.5);
  carrier = carrier * real'(BAND_DECIMATION[band]);
  carrier = carrier - $floor(carrier + 0.5);

  words[CH_START_FRACTION] = fraction[31:0];
  words[CH_START_CHIP] = {
    8'(period % periods), 1'b0, 7'(period % pilot_secondary_length), 2'd0, 14'(chip)
  };
  words[CH_START_CARRIER] = 32'h0;
  words[CH_START_CYCLES] = 32'h0;
  words[CH_START_CODE_RATE] =
      32'(longint'($floor(code_per_adc * real'(BAND_DECIMATION[band]) * 4294967296.0 + 0.5)));
  words[CH_START_CARRIER_RATE] = 32'(longint'($floor(carrier * 4294967296.0 + 0.5)));
endfunction

// ============================================================================
// Checks on a channel's dumps
// ============================================================================

// Epoch numbers follow one another, FIRST marks only the first dump and
// FINAL only the last, and the sample counts add up to the samples from the
// start sample to the end of the last dump.
function automatic void check_dump_sequence(input int channel, input bit stopped);
  longint unsigned total = 0;
  longint expected_epoch = plans[channel].first_epoch;
  int unsigned dumps = 0;
  longint unsigned last = 0;
  int unsigned count = 0;

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) != KIND_DUMP) continue;
    if (longint'(record_epoch(r)) != expected_epoch) begin
      fail($sformatf(
           "channel %0d: dump of epoch %0d where %0d was due", channel, record_epoch(r),
           expected_epoch));
    end
    expected_epoch = (longint'(record_epoch(r)) + 1) & longint'(32'hFFFF_FFFF);
    if (dump_flags(r).first != (dumps == 0)) begin
      fail($sformatf("channel %0d: FIRST flag %0b on dump %0d", channel, dump_flags(r).first, dumps
           ));
    end
    total += dump_count(r);
    last = dump_last_sample(r);
    dumps++;
  end
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) != KIND_DUMP) continue;
    count++;
    if (dump_flags(r).final_dump != (stopped && stop_reason[channel] == STOP_COMMAND &&
                                      count == dumps)) begin
      fail($sformatf(
           "channel %0d: FINAL flag %0b on dump of epoch %0d", channel, dump_flags(r).final_dump,
           record_epoch(r)));
    end
  end
  if (dumps != 0 && total != last + 1 - plans[channel].start) begin
    fail($sformatf(
         "channel %0d: sample counts add up to %0d, %0d samples from %0d to %0d",
         channel,
         total,
         last + 1 - plans[channel].start,
         plans[channel].start,
         last
         ));
  end
endfunction

// Dump of an epoch, kind 0 if none
function automatic record_t dump_of(input int channel, input longint unsigned epoch);
  for (int k = 0; k < received[channel].size(); k++) begin
    if (record_kind(
            received[channel][k]
        ) == KIND_DUMP && record_epoch(received[channel][k]) == longint'(epoch[31:0])) begin
      return received[channel][k];
    end
  end
  return '0;
endfunction

// Samples to wait for the stop record of a STOP at an epoch. The STOP epoch
// is counted at the shortest epoch, so it can lie several of the channel's
// own epochs ahead. Where the longest epoch is known, the wait runs to the
// end of the epoch before the STOP's at that length.
function automatic longint unsigned stop_wait_samples(input int channel,
                                                      input logic [31:0] stop_epoch);
  channel_plan_t   plan = plans[channel];
  longint unsigned newest = feed_newest[plan.band];
  longint unsigned shortest = 4 * (longint'(plan.min_chips) << 32) / plan.max_rate;
  logic [31:0]     epoch;
  longint unsigned from;
  longint unsigned last;
  int              left;

  if (last_dump_epoch[channel] >= 0) begin
    epoch = 32'(last_dump_epoch[channel] + 1);
    from  = last_dump_sample[channel] + 1;
  end else begin
    epoch = plan.first_epoch;
    from  = plan.start;
  end
  left = int'(stop_epoch - epoch);
  if (plan.longest_epoch_samples == 0 || left <= 0) return shortest + 8192;

  last = from + longint'(left) * plan.longest_epoch_samples;
  if (last <= newest || last - newest < shortest) return shortest + 8192;
  return last - newest + 8192;
endfunction

// Stop at a never-late epoch
task automatic stop_channels(input int channels[$], input logic [7:0] tag, output bit ok);
  logic [31:0] stop_epoch[$];

  ok = 1'b1;
  foreach (channels[k]) begin
    stop_epoch.push_back(32'(epoch_bound(channels[k]) + 2));
    fw_push_okay(channels[k], OPCODE_STOP, tag, stop_epoch[k], 64'd0);
  end
  foreach (channels[k]) begin
    bit stopped;
    channel_plan_t plan = plans[channels[k]];

    wait_stop(channels[k], band_cycles(plan.band, stop_wait_samples(channels[k], stop_epoch[k])),
              stopped);
    if (!stopped) ok = 1'b0;
    else if (stop_reason[channels[k]] != STOP_COMMAND) begin
      fail($sformatf("channel %0d: stop reason %0d", channels[k], stop_reason[channels[k]]));
    end
  end
endtask
