// ============================================================================
// tb_cmdq.sv : unit testbench of the channel command queue
// ============================================================================

module tb_cmdq #(
    parameter int NUM_CHANNELS = 128,
    parameter int MIX_PUSHES   = 3000,
    parameter int MID_RESET    = 1
);
  timeunit 1ns; timeprecision 1ps;

  import kg_pkg::*;

  localparam int ENTRIES = CMD_QUEUE_DEPTH;
  localparam int RESET_CYCLES = 6;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int ERRORS_SHOWN = 30;
  localparam int QUIET_CYCLES = 40;
  localparam int FILL_REFUSALS = 4;
  localparam int RESPONSE_CYCLES = 8;
  localparam int ACCEPT_CYCLES = 400;
  localparam int HELD_PUSHES = 300;
  localparam int HELD_CYCLES = 3000;
  localparam int STEP_CYCLES = 2000;
  localparam int IDLE_HOLD_CYCLES = 400;

  localparam logic [31:0] RATE_MAX = 32'h8000_0000;
  localparam logic [31:0] RATE_MAX_G1 = 32'h4000_0000;
  localparam int TAP_LIMIT = 2048;

  // ==========================================================================
  // Clock, interfaces and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.87 clk = !clk;

  kg_if_timebase timebase ();
  kg_if_command command ();
  kg_if_stage stage ();
  kg_if_record #(.BEATS(RECORD_BEATS)) records ();

  logic [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band;
  logic [             8:0]             level;
  logic [            31:0]             refused;

  kg_cmdq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .timebase    (timebase),
      .command     (command),
      .stage       (stage),
      .records     (records),
      .channel_band(channel_band),
      .level       (level),
      .refused     (refused)
  );

  assign timebase.restart     = 1'b0;
  assign timebase.open        = 1'b1;
  assign timebase.first_count = '0;
  assign timebase.count       = '0;

  // Driven signals
  logic                           push_valid = 1'b0;
  command_t                       push_command = '0;
  logic                           request_valid = 1'b0;
  stage_request_e                 request_kind = STAGE_NEXT;
  logic           [CHANNEL_W-1:0] request_channel = '0;
  logic           [  EPOCH_W-1:0] request_epoch = '0;
  logic                           stage_ready = 1'b0;
  logic                           start_ready = 1'b0;
  logic                           start_done = 1'b0;
  logic                           start_ok = 1'b0;
  int                             done_channel = 0;
  logic                           stop_queued = 1'b0;
  logic           [CHANNEL_W-1:0] stop_queued_channel = '0;
  logic                           record_ready = 1'b0;

  assign command.req_valid   = push_valid;
  assign command.req_command = push_command;
  assign stage.req_valid     = request_valid;
  assign stage.req_kind      = request_kind;
  assign stage.req_channel   = request_channel;
  assign stage.req_epoch     = request_epoch;
  assign stage.stage_ready   = stage_ready;
  assign stage.start_ready   = start_ready;
  assign stage.start_done    = start_done;
  assign stage.start_ok      = start_ok;
  assign stage.stop_queued   = stop_queued;
  assign stage.stop_queued_channel = stop_queued_channel;
  assign records.ready       = record_ready;

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  longint cycle = 0;
  int     errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_cmdq: watchdog after %0d cycles, %0d errors", cycle, errors);
      $fatal(1, "watchdog");
    end
  end

  // Stimulus controls
  typedef enum int {
    PUSH_OFF,
    PUSH_MIX,
    PUSH_FILL,
    PUSH_START_ALL,
    PUSH_SCRIPT
  } push_mode_e;

  typedef enum int {
    SCHED_RUN,
    SCHED_FREEZE,
    SCHED_STOP_ALL
  } sched_mode_e;

  push_mode_e  push_mode = PUSH_OFF;
  sched_mode_e sched_mode = SCHED_RUN;
  int          record_stall_percent = 30;
  bit          starts_always_ok = 0;
  bit          back_to_back = 0;
  bit          accept_bounded = 0;
  command_t    script[$];

  // Coverage counts
  int          status_seen               [16];
  int          refusals_seen = 0;
  int          late_at_staging = 0;
  int          ahead_checked = 0;
  int          order_restarts = 0;
  int          config_failures = 0;
  int          resets_done = 0;
  int          full_seen = 0;
  int          retired_with_entries = 0;
  int          stage_writes = 0;
  int          starts_presented = 0;
  int          starts_while_retiring = 0;

  // ==========================================================================
  // Reference of the command rules
  // ==========================================================================

  typedef struct {
    command_t cmd;
    bit       never_late;
  } queued_t;

  typedef struct {
    int          channel;
    int          band;
    int          status;
    int          opcode;
    int          tag;
    logic [31:0] epoch;
    logic [63:0] payload;
    bit          never_late;
    bit          accepted;
  } expected_record_t;

  typedef struct {
    int           channel;
    chan_update_t update;
    longint       records_before;
  } expected_stage_t;

  typedef struct {
    int                  channel;
    logic [63:0] sample;
    logic [31:0]         epoch;
  } expected_start_t;

  queued_t                 ref_list                   [NUM_CHANNELS] [$];
  int                      ref_staged                 [NUM_CHANNELS];
  bit                      ref_busy                   [NUM_CHANNELS];
  bit                      ref_active                 [NUM_CHANNELS];
  bit                      ref_known                  [NUM_CHANNELS];
  bit                      ref_retiring               [NUM_CHANNELS];
  int                      ref_old                    [NUM_CHANNELS];
  logic             [31:0] ref_start_epoch            [NUM_CHANNELS];
  logic             [31:0] ref_last                   [NUM_CHANNELS];
  logic             [31:0] ref_staged_epoch           [NUM_CHANNELS];
  bit                      ref_has_history            [NUM_CHANNELS];
  logic             [31:0] ref_history_last           [NUM_CHANNELS];
  int                      ref_used = 0;
  longint                  ref_refused = 0;

  expected_record_t        expected_records           [           $];
  expected_stage_t         expected_stages            [           $];
  bit                      expected_refused           [           $];
  expected_start_t         expected_starts            [           $];
  int                      expected_queued            [           $];
  longint                  records_expected_total = 0;
  longint                  records_seen_total = 0;
  longint                  accepted_total = 0;
  longint                  accepted_records_seen = 0;

  // Outstanding operations at the ports
  bit                      push_open = 0;
  bit                      request_open = 0;
  longint                  push_accept_cycle = 0;
  longint                  push_offer_cycle = 0;

  // Epochs count modulo 2^32: one precedes another when the 32-bit
  // difference is negative
  function automatic bit epoch_before(input logic [31:0] epoch, input logic [31:0] reference);
    logic [31:0] difference = epoch - reference;
    return difference[31];
  endfunction

  function automatic int distance(input logic [31:0] epoch, input logic [31:0] reference);
    return int'($signed(epoch - reference));
  endfunction

  // Commands count in the level until their status record is taken
  function automatic int ref_level();
    return ref_used + expected_records.size();
  endfunction

  function automatic int band_of(input int channel);
    int band = int'(channel_band[channel]);
    return (band == 3) ? 0 : band;
  endfunction

  function automatic bit is_signed_tap_bad(input logic [15:0] raw);
    int value = int'($signed(raw));
    return value < -TAP_LIMIT || value > TAP_LIMIT;
  endfunction

  function automatic bit fields_bad(input command_t c, input int channel);
    int opcode = int'(c.opcode);
    int argument = int'(c.argument);
    if (opcode < 1 || opcode > 8) return 1;
    if (opcode == 7) return argument > 3;
    if (argument != 0) return 1;
    if (opcode == 3) begin
      if (int'(channel_band[channel]) == 1) return c.payload_low > RATE_MAX_G1;
      return c.payload_low > RATE_MAX;
    end
    if (opcode == 6) begin
      return is_signed_tap_bad(c.payload_low[15:0]) || is_signed_tap_bad(c.payload_low[31:16]) ||
          is_signed_tap_bad(c.payload_high[15:0]) || is_signed_tap_bad(c.payload_high[31:16]);
    end
    if (opcode == 8) return c.payload_low[7:0] > 8'd15;
    return 0;
  endfunction

  function automatic void add_record(input int channel, input int band, input int status,
                                     input command_t c, input bit never_late, input bit accepted);
    expected_record_t r;
    r.channel    = channel;
    r.band       = band;
    r.status     = status;
    r.opcode     = int'(c.opcode);
    r.tag        = int'(c.tag);
    r.epoch      = c.epoch;
    r.payload    = {c.payload_high, c.payload_low};
    r.never_late = never_late;
    r.accepted   = accepted;
    expected_records.push_back(r);
    records_expected_total++;
  endfunction

  // Status record of a command leaving the list head
  function automatic void retire_head(input int channel, input int status);
    queued_t entry = ref_list[channel].pop_front();
    add_record(channel, band_of(channel), status, entry.cmd, entry.never_late, 1);
    ref_used--;
    if (ref_staged[channel] > 0) ref_staged[channel]--;
  endfunction

  // Current epoch of the stand-in scheduler, defined below
  logic [31:0] sched_epoch [NUM_CHANNELS];
  bit          sched_active[NUM_CHANNELS];

  function automatic void ref_push(input command_t c);
    int channel = int'(c.channel);
    int opcode = int'(c.opcode);
    queued_t entry;
    if (ref_level() == ENTRIES) begin
      expected_refused.push_back(1'b1);
      ref_refused++;
      refusals_seen++;
      return;
    end
    expected_refused.push_back(1'b0);
    if (channel >= NUM_CHANNELS) begin
      add_record(0, 0, STATUS_BAD_CHANNEL, c, 0, 0);
      return;
    end
    if (fields_bad(c, channel)) begin
      add_record(channel, band_of(channel), STATUS_BAD_FIELD, c, 0, 0);
      return;
    end
    if (opcode == int'(CMD_START)) begin
      if (ref_busy[channel]) begin
        add_record(channel, band_of(channel), STATUS_NOT_IDLE, c, 0, 0);
        return;
      end
      if (ref_list[channel].size() != ref_old[channel]) begin
        fail($sformatf("idle channel %0d has entries", channel));
      end
      if (ref_has_history[channel] && epoch_before(c.epoch, ref_history_last[channel])) order_restarts++;
      if (ref_retiring[channel]) starts_while_retiring++;
      ref_busy[channel] = 1;
      ref_known[channel] = 0;
      ref_last[channel] = c.epoch;
      ref_start_epoch[channel] = c.epoch;
      if (!ref_retiring[channel]) ref_staged[channel] = 0;
      entry.cmd = c;
      entry.never_late = 0;
      ref_list[channel].push_back(entry);
      ref_used++;
      accepted_total++;
      expected_starts.push_back('{channel, {c.payload_high, c.payload_low}, c.epoch});
      expected_queued.push_back(channel);
      return;
    end
    if (!ref_busy[channel] || epoch_before(c.epoch, ref_last[channel])) begin
      add_record(channel, band_of(channel), STATUS_OUT_OF_ORDER, c, 0, 0);
      return;
    end
    ref_last[channel] = c.epoch;
    ref_has_history[channel] = 1;
    ref_history_last[channel] = c.epoch;
    accepted_total++;
    // Epoch of the newest sample correlated: one below the start epoch before the start
    entry.never_late = (!ref_retiring[channel] && (sched_active[channel] || ref_active[channel])) ?
        (distance(c.epoch, sched_epoch[channel]) >= 2) :
        (distance(c.epoch, ref_start_epoch[channel]) >= 1);
    if (ref_known[channel] && !epoch_before(ref_staged_epoch[channel], c.epoch)) begin
      add_record(channel, band_of(channel), STATUS_LATE, c, entry.never_late, 1);
      return;
    end
    entry.cmd = c;
    ref_list[channel].push_back(entry);
    ref_used++;
  endfunction

  function automatic chan_update_t stage_for(input int channel, input logic [31:0] target);
    chan_update_t update = '0;
    int index = 0;
    update.valid = 1'b1;
    update.epoch = target;
    ref_staged[channel] = 0;
    while (index < ref_list[channel].size()) begin
      command_t c = ref_list[channel][index].cmd;
      if (epoch_before(c.epoch, target)) begin
        if (index != 0) fail("late command behind a staged one");
        late_at_staging++;
        retire_head(channel, STATUS_LATE);
        continue;
      end
      if (c.epoch != target) break;
      case (c.opcode)
        CMD_STOP: update.stop = 1'b1;
        CMD_CODE_RATE: begin
          update.code_rate_valid = 1'b1;
          update.code_rate = c.payload_low;
        end
        CMD_CARRIER: begin
          update.carrier_rate_valid = 1'b1;
          update.carrier_rate = c.payload_low;
        end
        CMD_SLEW: begin
          update.slew_valid = 1'b1;
          update.slew_value = c.payload_low;
        end
        CMD_TAP_OFFSETS: begin
          update.taps_valid = 1'b1;
          update.tap_offsets[0] = c.payload_low[15:0];
          update.tap_offsets[1] = c.payload_low[31:16];
          update.tap_offsets[2] = c.payload_high[15:0];
          update.tap_offsets[3] = c.payload_high[31:16];
        end
        CMD_LOOP_MODE: begin
          update.loop_mode_valid = 1'b1;
          update.loop_mode = loop_mode_e'(c.argument[1:0]);
        end
        CMD_BANDWIDTH: begin
          update.bandwidth_valid = 1'b1;
          update.bandwidth = c.payload_low[7:0];
        end
        default:  fail($sformatf("opcode %0d in an active list", c.opcode));
      endcase
      index++;
      ref_staged[channel] = index;
    end
    return update;
  endfunction

  function automatic void ref_request(input stage_request_e kind, input int channel,
                                      input logic [31:0] epoch);
    expected_stage_t expected;
    expected.channel = channel;
    expected.update  = '0;
    if (!ref_active[channel]) fail($sformatf("stage request for inactive channel %0d", channel));
    case (kind)
      STAGE_NEXT: begin
        // A stage asked again past a held one models a missed boundary, for
        // which the two-epoch rule does not hold
        if (ref_known[channel]) begin
          foreach (ref_list[channel][index]) ref_list[channel][index].never_late = 0;
        end
        expected.update = stage_for(channel, epoch);
        ref_known[channel] = 1;
        ref_staged_epoch[channel] = epoch;
      end
      STAGE_APPLIED: begin
        while (ref_staged[channel] > 0) retire_head(channel, STATUS_APPLIED);
        expected.update = stage_for(channel, epoch + 1);
        ref_known[channel] = 1;
        ref_staged_epoch[channel] = epoch + 1;
      end
      STAGE_FINAL: begin
        while (ref_staged[channel] > 0) retire_head(channel, STATUS_APPLIED);
        ref_known[channel] = 1;
        ref_staged_epoch[channel] = epoch;
      end
      default: begin
        // Commands pushed after the stop record belong to the next activation
        if (!ref_retiring[channel]) fail($sformatf("retire of channel %0d before its stop", channel));
        if (ref_old[channel] != 0) retired_with_entries++;
        repeat (ref_old[channel]) retire_head(channel, STATUS_STOPPED);
        ref_staged[channel]   = 0;
        ref_old[channel]      = 0;
        ref_retiring[channel] = 0;
        ref_active[channel]   = 0;
        ref_known[channel]    = 0;
      end
    endcase
    expected.records_before = records_expected_total;
    expected_stages.push_back(expected);
  endfunction

  // The channel is idle for the entry checks once its stop record is queued
  function automatic void ref_stop(input int channel);
    if (!ref_busy[channel] || !ref_active[channel] || ref_retiring[channel]) begin
      fail($sformatf("stop of channel %0d, which is not running", channel));
    end
    ref_busy[channel]     = 0;
    ref_retiring[channel] = 1;
    ref_old[channel]      = ref_list[channel].size();
  endfunction

  function automatic void ref_result(input int channel, input bit ok);
    if (ref_list[channel].size() == 0 || ref_list[channel][0].cmd.opcode != CMD_START) begin
      fail($sformatf("start result for channel %0d without a START at its head", channel));
      return;
    end
    retire_head(channel, ok ? STATUS_APPLIED : STATUS_BAD_FIELD);
    if (ok) begin
      ref_active[channel] = 1;
    end else begin
      config_failures++;
      while (ref_list[channel].size() != 0) retire_head(channel, STATUS_STOPPED);
      ref_busy[channel] = 0;
    end
  endfunction

  function automatic void ref_reset();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      ref_list[channel].delete();
      ref_staged[channel] = 0;
      ref_busy[channel] = 0;
      ref_active[channel] = 0;
      ref_known[channel] = 0;
      ref_retiring[channel] = 0;
      ref_old[channel] = 0;
      ref_has_history[channel] = 0;
    end
    ref_used = 0;
    ref_refused = 0;
    expected_records.delete();
    expected_stages.delete();
    expected_refused.delete();
    expected_starts.delete();
    expected_queued.delete();
    records_expected_total = 0;
    records_seen_total = 0;
    accepted_total = 0;
    accepted_records_seen = 0;
    push_open = 0;
    request_open = 0;
  endfunction

  function automatic logic [RECORD_BEATS*BEAT_W-1:0] record_bits(input expected_record_t r);
    logic [RECORD_BEATS*BEAT_W-1:0] bits = '0;
    bits[3:0] = 4'h2;
    bits[5:4] = 2'(r.band);
    bits[12:6] = 7'(r.channel);
    bits[23:16] = 8'(r.status);
    bits[27:24] = 4'(r.opcode);
    bits[39:32] = 8'(r.tag);
    bits[95:64] = r.epoch;
    bits[159:96] = r.payload;
    return bits;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  // Accepted pushes and requests are applied to the reference in the cycle
  // they are accepted, then a start_done of the same cycle. The queue handles
  // one push or request at a time, and takes a start result before anything
  // accepted after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      // Records and answers in flight are lost with the reset
    end else begin
      if (command.req_valid && command.req_ready) begin
        // A stage answer can wait for its records while pushes go on
        if (push_open) fail("push accepted while another push is open");
        push_open = 1;
        push_accept_cycle = cycle;
        ref_push(command.req_command);
      end

      if (stage.req_valid && stage.req_ready) begin
        if (push_open || request_open) fail("request accepted while another operation is open");
        if (command.req_valid && command.req_ready) fail("push and request in one cycle");
        request_open = 1;
        ref_request(stage.req_kind, int'(stage.req_channel), stage.req_epoch);
      end

      if (stage.start_done) begin
        ref_result(done_channel, stage.start_ok);
      end

      // A push accepted in the cycle of the pulse is checked before it
      if (stage.stop_queued) begin
        ref_stop(int'(stage.stop_queued_channel));
      end

      // The window learns of an accepted START before its push is answered
      if (stage.start_queued) begin
        if (expected_queued.size() == 0) begin
          fail("start_queued without an accepted START");
        end else begin
          automatic int queued_channel = expected_queued.pop_front();
          if (int'(stage.start_queued_channel) != queued_channel) begin
            fail($sformatf(
                 "start_queued for channel %0d, expected %0d",
                 stage.start_queued_channel,
                 queued_channel
                 ));
          end
        end
      end

      // Push response
      if (command.rsp_valid) begin
        if (expected_queued.size() != 0) fail("START answered before start_queued");
        if (!push_open) begin
          fail("response without a push");
        end else if (expected_refused.size() == 0) begin
          fail("response with nothing expected");
        end else begin
          automatic bit expected_refusal = expected_refused.pop_front();
          if (command.rsp_refused !== expected_refusal) begin
            fail($sformatf("rsp_refused %0b, expected %0b", command.rsp_refused, expected_refusal));
          end
          if (level !== 9'(ref_level())) begin
            fail($sformatf("level %0d after a push, expected %0d", level, ref_level()));
          end
          if (refused !== 32'(ref_refused)) begin
            fail($sformatf("refused %0d, expected %0d", refused, ref_refused));
          end
        end
        push_open = 0;
      end

      // Status records
      if (records.valid && records.ready) begin
        records_seen_total++;
        if (expected_records.size() == 0) begin
          fail($sformatf("unexpected record %h", records.data[159:0]));
        end else begin
          automatic expected_record_t r = expected_records.pop_front();
          automatic logic [RECORD_BEATS*BEAT_W-1:0] bits = record_bits(r);
          if (records.data !== bits) begin
            fail($sformatf("record %h, expected %h", records.data[159:0], bits[159:0]));
          end
          status_seen[r.status]++;
          if (r.accepted) accepted_records_seen++;
          if (r.status == STATUS_LATE && r.never_late) begin
            fail($sformatf(
                 "command for epoch %0d of channel %0d, two epochs ahead, was late",
                 r.epoch,
                 r.channel
                 ));
          end
          if (r.status != STATUS_LATE && r.never_late) ahead_checked++;
        end
      end

      // Stage writes
      if (stage.stage_valid && stage.stage_ready) begin
        stage_writes++;
        if (!request_open || expected_stages.size() == 0) begin
          fail("stage write without a request");
        end else begin
          automatic expected_stage_t s = expected_stages.pop_front();
          if (int'(stage.stage_channel) != s.channel) begin
            fail($sformatf("stage channel %0d, expected %0d", stage.stage_channel, s.channel));
          end
          if (stage.stage_update !== s.update) begin
            fail($sformatf(
                 "stage update of channel %0d: %h, expected %h",
                 s.channel,
                 stage.stage_update,
                 s.update
                 ));
          end
          if (records_seen_total < s.records_before) begin
            fail("stage write before its status records");
          end
        end
        request_open = 0;
      end

      // Start presentation
      if (stage.start_valid && stage.start_ready) begin
        starts_presented++;
        if (expected_starts.size() == 0) begin
          fail("unexpected start");
        end else begin
          automatic expected_start_t s = expected_starts.pop_front();
          if (int'(stage.start_channel) != s.channel || stage.start_sample !== s.sample ||
              stage.start_epoch !== s.epoch) begin
            fail($sformatf(
                 "start %0d %h %0d, expected %0d %h %0d",
                 stage.start_channel,
                 stage.start_sample,
                 stage.start_epoch,
                 s.channel,
                 s.sample,
                 s.epoch
                 ));
          end
        end
      end

      if (level == 9'(ENTRIES)) full_seen++;

      // Every push is answered in a bounded time, whatever the record sink does
      if (push_open && cycle - push_accept_cycle > RESPONSE_CYCLES) begin
        fail($sformatf("push accepted at cycle %0d not answered", push_accept_cycle));
        $fatal(1, "push not answered");
      end
      if (!(push_valid && !command.req_ready)) begin
        push_offer_cycle = cycle;
      end else if (accept_bounded && cycle - push_offer_cycle > ACCEPT_CYCLES) begin
        fail($sformatf("push offered at cycle %0d not accepted", push_offer_cycle));
        $fatal(1, "push not accepted");
      end
    end
  end

  // ==========================================================================
  // Record sink
  // ==========================================================================

  always @(posedge clk) begin
    record_ready <= rst_n && ($urandom_range(99) >= record_stall_percent);
  end

  // ==========================================================================
  // Scheduler stand-in
  // ==========================================================================

  typedef struct {
    stage_request_e kind;
    int             channel;
    logic [31:0]    epoch;
  } request_t;

  typedef struct {
    int     channel;
    longint due;
  } presented_t;

  request_t          wishes       [           $];
  presented_t        presented    [           $];
  bit                sched_pending[NUM_CHANNELS];  // a request wished or open
  bit                sched_staged [NUM_CHANNELS];
  logic       [31:0] sched_target [NUM_CHANNELS];
  bit                sched_stop   [NUM_CHANNELS];
  logic       [31:0] sched_start  [NUM_CHANNELS];
  request_t          open_request;
  request_t          answered     [           $];
  int                stops        [           $];  // stop records not yet queued

  function automatic void sched_reset();
    wishes.delete();
    presented.delete();
    answered.delete();
    stops.delete();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      sched_pending[channel] = 0;
      sched_staged[channel]  = 0;
      sched_active[channel]  = 0;
      sched_stop[channel]    = 0;
    end
  endfunction

  function automatic void wish(input stage_request_e kind, input int channel,
                               input logic [31:0] epoch);
    request_t r;
    r.kind    = kind;
    r.channel = channel;
    r.epoch   = epoch;
    wishes.push_back(r);
    sched_pending[channel] = 1;
  endfunction

  // The stop record is queued, then the retire request follows it
  function automatic void stop_later(input int channel);
    stops.push_back(channel);
    sched_pending[channel] = 1;
  endfunction

  // Epoch boundary of a channel whose stage is held: apply, or stop
  function automatic void boundary(input int channel);
    if (sched_stop[channel]) begin
      wish(STAGE_FINAL, channel, sched_target[channel]);
    end else if ($urandom_range(99) < 8) begin
      // Stage not used at the boundary: ask again for the next epoch
      wish(STAGE_NEXT, channel, sched_target[channel] + 1);
    end else begin
      wish(STAGE_APPLIED, channel, sched_target[channel]);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_reset();
      request_valid <= 1'b0;
      start_ready   <= 1'b0;
      start_done    <= 1'b0;
      stage_ready   <= 1'b0;
      stop_queued   <= 1'b0;
    end else begin
      start_done  <= 1'b0;
      stop_queued <= 1'b0;
      start_ready <= $urandom_range(99) < 60;
      stage_ready <= $urandom_range(99) < 70;

      // Starts taken, answered in order after a delay
      if (stage.start_valid && stage.start_ready) begin
        presented.push_back('{int'(stage.start_channel), cycle + $urandom_range(40, 1)});
        sched_start[int'(stage.start_channel)] = stage.start_epoch;
      end
      if (presented.size() != 0 && presented[0].due <= cycle) begin
        automatic presented_t p = presented.pop_front();
        automatic bit ok = starts_always_ok || $urandom_range(99) >= 8;
        start_done   <= 1'b1;
        start_ok     <= ok;
        done_channel <= p.channel;
        if (ok) begin
          sched_active[p.channel] = 1;
          sched_staged[p.channel] = 0;
          sched_stop[p.channel]   = 0;
          sched_epoch[p.channel]  = sched_start[p.channel] - 1;
          wish(STAGE_NEXT, p.channel, sched_start[p.channel]);
        end
      end

      // Requests
      if (request_valid && stage.req_ready) begin
        request_valid <= 1'b0;
        answered.push_back(open_request);
        case (open_request.kind)
          STAGE_NEXT: sched_epoch[open_request.channel] = open_request.epoch - 1;
          STAGE_APPLIED, STAGE_FINAL: sched_epoch[open_request.channel] = open_request.epoch;
          default: ;
        endcase
      end else if (!request_valid && wishes.size() != 0 && $urandom_range(99) < 50) begin
        open_request = wishes.pop_front();
        request_valid   <= 1'b1;
        request_kind    <= open_request.kind;
        request_channel <= CHANNEL_W'(open_request.channel);
        request_epoch   <= open_request.epoch;
      end

      // Stage writes
      if (stage.stage_valid && stage.stage_ready) begin
        automatic int channel = int'(stage.stage_channel);
        automatic request_t answer = answered.pop_front();
        sched_pending[channel] = 0;
        case (answer.kind)
          STAGE_FINAL: begin
            sched_staged[channel] = 0;
            stop_later(channel);
          end
          STAGE_RETIRE: begin
            sched_active[channel] = 0;
            sched_staged[channel] = 0;
          end
          default: begin
            sched_staged[channel] = stage.stage_update.valid;
            sched_target[channel] = stage.stage_update.epoch;
            sched_stop[channel]   = stage.stage_update.stop;
          end
        endcase
      end

      // One stop record a cycle
      if (stops.size() != 0) begin
        automatic int channel = stops.pop_front();
        stop_queued         <= 1'b1;
        stop_queued_channel <= CHANNEL_W'(channel);
        wish(STAGE_RETIRE, channel, '0);
      end

      // Boundaries and stops of other causes
      if (sched_mode != SCHED_FREEZE && $urandom_range(99) < 60) begin
        automatic int channel = $urandom_range(NUM_CHANNELS - 1);
        if (sched_active[channel] && !sched_pending[channel] && sched_staged[channel]) begin
          if (sched_mode == SCHED_STOP_ALL || $urandom_range(99) < 2) begin
            stop_later(channel);
          end else begin
            boundary(channel);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Register-side driver
  // ==========================================================================

  function automatic logic [31:0] tap_word(input bit bad);
    logic [15:0] low = 16'($urandom_range(4096)) - 16'd2048;
    logic [15:0] high = 16'($urandom_range(4096)) - 16'd2048;
    if (bad) begin
      case ($urandom_range(
          3
      ))
        0: low = 16'd2049;
        1: high = -16'sd2049;
        2: low = 16'h7FFF;
        default: high = 16'h8000;
      endcase
    end
    return {high, low};
  endfunction

  function automatic int pick_channel(input bit busy_only);
    int channel = $urandom_range(NUM_CHANNELS - 1);
    if (busy_only) begin
      for (int tries = 0; tries < 4 * NUM_CHANNELS && !ref_busy[channel]; tries++) begin
        channel = $urandom_range(NUM_CHANNELS - 1);
      end
    end
    return channel;
  endfunction

  function automatic command_t make_command(input push_mode_e mode);
    command_t c = '0;
    int channel;
    int roll = $urandom_range(99);
    int opcode;
    logic [31:0] base;
    c.tag = 8'($urandom);
    c.payload_low = $urandom;
    c.payload_high = $urandom;
    c.reserved = ($urandom_range(99) < 5) ? 9'($urandom) : '0;

    if (mode == PUSH_START_ALL) begin
      channel = $urandom_range(NUM_CHANNELS - 1);
      for (int tries = 0; tries < 4 * NUM_CHANNELS && ref_busy[channel]; tries++) begin
        channel = $urandom_range(NUM_CHANNELS - 1);
      end
    end else begin
      channel = pick_channel(mode == PUSH_FILL || roll < 70);
    end
    c.channel = CHANNEL_W'(channel);
    if (NUM_CHANNELS < CHANNELS_MAX && $urandom_range(99) < 3) begin
      c.channel = CHANNEL_W'($urandom_range(CHANNELS_MAX - 1, NUM_CHANNELS));
    end

    // Opcode
    if (mode == PUSH_START_ALL || (!ref_busy[channel] && $urandom_range(99) < 80)) begin
      opcode = 1;
    end else if (mode == PUSH_FILL) begin
      opcode = $urandom_range(8, 3);
    end else begin
      roll = $urandom_range(99);
      if (roll < 4) opcode = 1;
      else if (roll < 8) opcode = 2;
      else if (roll < 11) opcode = ($urandom_range(1)) ? 0 : $urandom_range(15, 9);
      else opcode = $urandom_range(8, 3);
    end
    c.opcode = command_e'(opcode);

    // Argument and payload
    if (opcode == 7) begin
      c.argument = ($urandom_range(99) < 90) ? 4'($urandom_range(3)) : 4'($urandom_range(15, 4));
    end else if ($urandom_range(99) < 3) begin
      c.argument = 4'($urandom_range(15, 1));
    end
    case (opcode)
      3: begin
        logic [31:0] limit = (channel_band[channel] == 2'd1) ? RATE_MAX_G1 : RATE_MAX;
        roll = $urandom_range(99);
        if (roll < 80) c.payload_low = $urandom_range(limit);
        else if (roll < 88) c.payload_low = limit;
        else if (roll < 94) c.payload_low = limit + 1;
        else c.payload_low = limit + $urandom_range(32'h3FFF_FFFF);
      end
      6: begin
        bit bad = $urandom_range(99) < 10;
        bit which = $urandom_range(1);
        c.payload_low  = tap_word(bad && which == 0);
        c.payload_high = tap_word(bad && which == 1);
      end
      8: begin
        c.payload_low[7:0] = ($urandom_range(99) < 90) ? 8'($urandom_range(15)) :
            8'($urandom_range(255, 16));
      end
      default: ;
    endcase

    // Epoch
    if (opcode == 1) begin
      if (ref_has_history[channel] && $urandom_range(99) < 60) begin
        base = ref_history_last[channel];
        c.epoch = base - $urandom_range(base < 50 ? base : 50);
      end else begin
        c.epoch = $urandom_range(5000);
      end
    end else begin
      logic [31:0] current = sched_active[channel] ? sched_epoch[channel] :
          (ref_busy[channel] ? ref_last[channel] : 32'($urandom_range(
          100
      )));
      base = ref_busy[channel] ? ref_last[channel] : current;
      if (current > base) base = current;
      roll = $urandom_range(99);
      if (mode == PUSH_FILL) begin
        c.epoch = base + 40 + $urandom_range(3);
      end else if (roll < 8 && ref_busy[channel] && ref_last[channel] > 0) begin
        c.epoch = ref_last[channel] -
            $urandom_range(ref_last[channel] < 3 ? ref_last[channel] : 3, 1);
      end else if (roll < 25) begin
        c.epoch = current + $urandom_range(1);
      end else if (roll < 85) begin
        c.epoch = base + $urandom_range(3);
      end else begin
        c.epoch = base + $urandom_range(12, 4);
      end
    end
    return c;
  endfunction

  int push_gap = 0;
  int pushes_done = 0;
  bit first_access_armed = 0;
  command_t first_access_command;

  always @(posedge clk) begin
    if (!rst_n) begin
      // A push armed in the last reset cycle is offered in the first cycle after it
      push_valid <= first_access_armed;
      push_gap   <= 0;
      if (first_access_armed) push_command <= first_access_command;
    end else begin
      if (push_valid && command.req_ready) begin
        push_valid  <= 1'b0;
        first_access_armed <= 1'b0;
        pushes_done <= pushes_done + 1;
        push_gap    <= (back_to_back || $urandom_range(99) < 30) ? 0 : $urandom_range(12);
      end else if (!push_valid && !push_open && push_mode != PUSH_OFF &&
                   (push_mode != PUSH_SCRIPT || script.size() != 0)) begin
        if (push_gap > 0) begin
          push_gap <= push_gap - 1;
        end else begin
          push_valid   <= 1'b1;
          push_command <= (push_mode == PUSH_SCRIPT) ? script.pop_front() : make_command(push_mode);
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_pushes(input int count);
    int target = pushes_done + count;
    while (pushes_done < target) @(posedge clk);
  endtask

  // No push, request or answer in flight, and the reference agrees with the ports
  task automatic quiet_check(input string where);
    push_mode_e  saved_push = push_mode;
    sched_mode_e saved_sched = sched_mode;
    $display("tb_cmdq: cycle %0d, %s, level %0d", cycle, where, level);
    push_mode  = PUSH_OFF;
    sched_mode = SCHED_FREEZE;
    while (push_valid || push_open || request_valid || request_open || wishes.size() != 0 ||
           stops.size() != 0 || presented.size() != 0 || stage.start_valid ||
           expected_starts.size() != 0)
      @(posedge clk);
    wait_cycles(QUIET_CYCLES);
    if (level !== 9'(ref_level()))
      fail($sformatf("%s: level %0d, expected %0d", where, level, ref_level()));
    if (refused !== 32'(ref_refused)) begin
      fail($sformatf("%s: refused %0d, expected %0d", where, refused, ref_refused));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%s: %0d records missing", where, expected_records.size()));
    end
    if (expected_stages.size() != 0 || expected_starts.size() != 0) begin
      fail($sformatf(
           "%s: %0d stage writes and %0d starts missing",
           where,
           expected_stages.size(),
           expected_starts.size()
           ));
    end
    push_mode  = saved_push;
    sched_mode = saved_sched;
  endtask

  // Push far-future commands with the scheduler frozen until the queue refuses
  task automatic fill_queue(input string where);
    int refusals_before = refusals_seen;
    sched_mode = SCHED_FREEZE;
    push_mode  = PUSH_FILL;
    while (refusals_seen < refusals_before + FILL_REFUSALS) @(posedge clk);
    quiet_check(where);
  endtask

  // Retire every channel, with the pushes off, until nothing is queued
  task automatic stop_all(input string where);
    push_mode  = PUSH_OFF;
    sched_mode = SCHED_STOP_ALL;
    while (any_busy() || push_open || request_valid || request_open || presented.size() != 0 ||
           expected_starts.size() != 0 || wishes.size() != 0 || stops.size() != 0 ||
           stage.start_valid)
      @(posedge clk);
    sched_mode = SCHED_RUN;
    quiet_check(where);
  endtask

  function automatic bit any_busy();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (ref_busy[channel] || sched_active[channel]) return 1;
    end
    return ref_used != 0;
  endfunction

  task automatic start_channels(input int count);
    push_mode = PUSH_START_ALL;
    wait_pushes(count);
    push_mode = PUSH_OFF;
  endtask

  task automatic reset_pulse();
    @(posedge clk);
    rst_n <= 1'b0;
    $display("tb_cmdq: cycle %0d, reset in mid-traffic, level %0d", cycle, level);
    @(posedge clk);
    ref_reset();
    resets_done++;
    first_access_command = make_command(PUSH_START_ALL);
    first_access_armed   = 1;
    wait_cycles(RESET_CYCLES - 1);
    rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  function automatic command_t scripted(input command_e opcode, input int channel,
                                        input logic [31:0] epoch, input logic [31:0] payload_low,
                                        input logic [31:0] payload_high = '0);
    command_t c = '0;
    c.opcode       = opcode;
    c.channel      = CHANNEL_W'(channel);
    c.epoch        = epoch;
    c.tag          = 8'($urandom);
    c.payload_low  = payload_low;
    c.payload_high = payload_high;
    return c;
  endfunction

  task automatic wait_script(input string where);
    while (script.size() != 0 || push_valid || push_open) @(posedge clk);
    $display("tb_cmdq: cycle %0d, %s pushed, level %0d", cycle, where, level);
  endtask

  task automatic wait_answered(input int channel, input string where);
    int waited = 0;
    while (sched_pending[channel] && waited < STEP_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (sched_pending[channel]) fail($sformatf("%s: channel %0d not answered", where, channel));
  endtask

  // One boundary of a channel whose next epoch is staged, then its stop if
  // the stage held a STOP
  task automatic step(input int channel);
    if (!sched_active[channel] || !sched_staged[channel]) begin
      fail($sformatf("step of channel %0d without a stage", channel));
      return;
    end
    if (sched_stop[channel]) begin
      wish(STAGE_FINAL, channel, sched_target[channel]);
    end else begin
      wish(STAGE_APPLIED, channel, sched_target[channel]);
    end
    wait_answered(channel, "step");
    wait_answered(channel, "retire");
  endtask

  task automatic check_status_count(input string where, input int status, input int count);
    if (status_seen[status] != count) begin
      fail($sformatf("%s: %0d records of status %0d, expected %0d", where, status_seen[status],
                     status, count));
    end
  endtask

  // Two channels start at epoch 2^32 - 2 and take commands on both sides of
  // the wrap. Channel A applies them all and stops. Channel B misses the
  // boundary of 2^32 - 1, so its command for that epoch is LATE in the walk,
  // and a second one for it is LATE on entry.
  task automatic run_epoch_wrap();
    int          a = 5;
    int          b = 9;
    logic [31:0] e0 = 32'hFFFF_FFFE;
    sched_mode       = SCHED_FREEZE;
    starts_always_ok = 1;
    back_to_back     = 1;
    push_mode        = PUSH_SCRIPT;
    for (int index = 0; index < 16; index++) status_seen[index] = 0;

    script.push_back(scripted(CMD_START, a, e0, 32'd100));
    script.push_back(scripted(CMD_START, b, e0, 32'd200));
    wait_script("starts");
    while (!sched_active[a] || !sched_active[b]) @(posedge clk);
    wait_answered(a, "first stage");
    wait_answered(b, "first stage");

    script.push_back(scripted(CMD_CODE_RATE, a, 32'hFFFF_FFFF, 32'h1000_0000));
    script.push_back(scripted(CMD_CARRIER, a, 32'h0000_0000, 32'h0000_1234));
    script.push_back(scripted(CMD_BANDWIDTH, a, 32'h0000_0000, 32'd3));
    script.push_back(scripted(CMD_TAP_OFFSETS, a, 32'h0000_0001, 32'h0040_FFC0, 32'h0080_FF80));
    script.push_back(scripted(CMD_STOP, a, 32'h0000_0002, '0));
    script.push_back(scripted(CMD_CODE_RATE, b, 32'hFFFF_FFFF, 32'h2000_0000));
    wait_script("commands across the wrap");

    // Channel B asks for epoch 0 without using the stage of 2^32 - 1
    wish(STAGE_NEXT, b, 32'h0000_0000);
    wait_answered(b, "missed boundary");
    script.push_back(scripted(CMD_CARRIER, b, 32'hFFFF_FFFF, 32'h0000_0042));
    script.push_back(scripted(CMD_SLEW, b, 32'h0000_0001, 32'h0000_0100));
    script.push_back(scripted(CMD_STOP, b, 32'h0000_0003, '0));
    wait_script("commands after the missed boundary");

    for (int boundary = 0; boundary < 8 && (sched_active[a] || sched_active[b]); boundary++) begin
      if (sched_active[a]) step(a);
      if (sched_active[b]) step(b);
    end
    push_mode = PUSH_OFF;
    record_stall_percent = 0;
    quiet_check("epoch wrap");

    if (sched_active[a] || sched_active[b] || ref_busy[a] || ref_busy[b]) begin
      fail("epoch wrap: a channel was not stopped by its STOP");
    end
    // STARTs 2, channel A 5, channel B SLEW and STOP
    check_status_count("epoch wrap", STATUS_APPLIED, 9);
    check_status_count("epoch wrap", STATUS_LATE, 2);
    check_status_count("epoch wrap", STATUS_OUT_OF_ORDER, 0);
    check_status_count("epoch wrap", STATUS_STOPPED, 0);
  endtask

  // The record sink is held while STARTs and commands that fail their entry
  // checks are pushed back to back, past a full queue. Every push must be
  // answered. The records are then released and checked in order.
  task automatic run_held_status();
    int     started = 0;
    int     idle_channel = NUM_CHANNELS - 1;
    int     refusals_before;
    longint seen_before;
    sched_mode           = SCHED_FREEZE;
    starts_always_ok     = 1;
    back_to_back         = 1;
    accept_bounded       = 1;
    record_stall_percent = 100;
    push_mode            = PUSH_SCRIPT;
    refusals_before      = refusals_seen;
    seen_before          = records_seen_total;
    for (int index = 0; index < 16; index++) status_seen[index] = 0;

    for (int index = 0; index < HELD_PUSHES; index++) begin
      case (index % 5)
        0: begin
          // STARTs of idle channels, which are not presented while the
          // stage answer after the first one waits for the sink
          script.push_back(scripted(CMD_START, started % idle_channel, 32'(index), 32'(index)));
          started++;
        end
        1: script.push_back(scripted(command_e'(9 + index % 7), index % NUM_CHANNELS, '0, '0));
        2: script.push_back(scripted(CMD_STOP, idle_channel, 32'(index), '0));
        3: script.push_back(scripted(CMD_START, 0, 32'(index), 32'(index)));
        default: begin
          if (NUM_CHANNELS < CHANNELS_MAX) begin
            script.push_back(scripted(CMD_CARRIER, NUM_CHANNELS + index % 8, '0, '0));
          end else begin
            script.push_back(scripted(CMD_CODE_RATE, index % NUM_CHANNELS, '0, 32'hFFFF_FFFF));
          end
        end
      endcase
    end
    wait_script("held pushes");
    wait_cycles(HELD_CYCLES);

    $display("tb_cmdq: cycle %0d, sink held, level %0d, %0d records waiting", cycle, level,
             expected_records.size());
    if (refusals_seen == refusals_before) fail("held status: the queue never filled");
    if (level !== 9'(ENTRIES)) fail($sformatf("held status: level %0d, expected full", level));
    if (records_seen_total != seen_before) fail("held status: a record passed the held sink");

    // Release, then retire every channel
    accept_bounded       = 0;
    record_stall_percent = 30;
    quiet_check("held status released");
    stop_all("held status stopped");
    if (status_seen[STATUS_APPLIED] == 0 || status_seen[STATUS_BAD_FIELD] == 0 ||
        status_seen[STATUS_OUT_OF_ORDER] == 0 || status_seen[STATUS_NOT_IDLE] == 0) begin
      fail("held status: a kind of record is missing");
    end
  endtask

  // Three channels run, A and C with commands queued and B with none. Their
  // stop records are queued with the record sink held, so only A's commands
  // are retired and its stage answer waits. New STARTs and other commands
  // are then pushed for all three before B and C are retired.
  task automatic run_stop_idle();
    int a = 3;
    int b = 4;
    int c = 6;
    int presented_before = starts_presented;
    sched_mode       = SCHED_FREEZE;
    starts_always_ok = 1;
    back_to_back     = 1;
    accept_bounded   = 1;
    push_mode        = PUSH_SCRIPT;
    for (int index = 0; index < 16; index++) status_seen[index] = 0;

    script.push_back(scripted(CMD_START, a, 32'd10, 32'd1000));
    script.push_back(scripted(CMD_START, b, 32'd20, 32'd2000));
    script.push_back(scripted(CMD_START, c, 32'd30, 32'd3000));
    wait_script("starts");
    while (!sched_active[a] || !sched_active[b] || !sched_active[c]) @(posedge clk);
    wait_answered(a, "first stage");
    wait_answered(b, "first stage");
    wait_answered(c, "first stage");

    script.push_back(scripted(CMD_CARRIER, a, 32'd15, 32'h0000_0100));
    script.push_back(scripted(CMD_CARRIER, a, 32'd16, 32'h0000_0200));
    script.push_back(scripted(CMD_CODE_RATE, a, 32'd17, 32'h1000_0000));
    script.push_back(scripted(CMD_CARRIER, c, 32'd40, 32'h0000_0300));
    script.push_back(scripted(CMD_STOP, c, 32'd41, '0));
    wait_script("commands");
    while (expected_records.size() != 0) @(posedge clk);

    // Stop records with the sink held
    record_stall_percent = 100;
    stop_later(a);
    stop_later(b);
    stop_later(c);
    while (stops.size() != 0) @(posedge clk);
    wait_cycles(QUIET_CYCLES);

    script.push_back(scripted(CMD_CARRIER, a, 32'd50, 32'h0000_0400));
    script.push_back(scripted(CMD_START, b, 32'd100, 32'd4000));
    script.push_back(scripted(CMD_START, b, 32'd110, 32'd5000));
    script.push_back(scripted(CMD_START, c, 32'd200, 32'd6000));
    script.push_back(scripted(CMD_CARRIER, c, 32'd201, 32'h0000_0500));
    script.push_back(scripted(CMD_START, a, 32'd300, 32'd7000));
    wait_script("pushes after the stop records");
    if (!ref_retiring[b] || !ref_retiring[c]) fail("stop idle: B or C was retired before the pushes");
    if (starts_while_retiring != 2) begin
      fail($sformatf("stop idle: %0d STARTs taken before their retirement, expected 2",
                     starts_while_retiring));
    end
    wait_cycles(IDLE_HOLD_CYCLES);
    if (starts_presented != presented_before + 3) begin
      fail("stop idle: a START was presented before its channel was retired");
    end

    // Release: the retirements, then the new STARTs
    accept_bounded       = 0;
    record_stall_percent = 30;
    quiet_check("stop idle released");
    if (!sched_active[a] || !sched_active[b] || !sched_active[c]) begin
      fail("stop idle: a new START was not applied");
    end
    check_status_count("stop idle", STATUS_STOPPED, 5);
    check_status_count("stop idle", STATUS_NOT_IDLE, 1);
    check_status_count("stop idle", STATUS_OUT_OF_ORDER, 1);
    check_status_count("stop idle", STATUS_APPLIED, 6);
    check_status_count("stop idle", STATUS_LATE, 0);
    stop_all("stop idle stopped");
  endtask

  task automatic run_random();
    // Start, then mixed traffic
    start_channels(NUM_CHANNELS);
    push_mode = PUSH_MIX;
    wait_pushes(MIX_PUSHES / 2);
    quiet_check("mixed traffic");

    // Full queue, then stops with queued commands, restarts and a refill
    fill_queue("first fill");
    stop_all("stop all");
    start_channels(NUM_CHANNELS);
    push_mode = PUSH_MIX;
    wait_pushes(NUM_CHANNELS);
    fill_queue("refill after restart");
    stop_all("second stop");

    // Reset in mid-traffic, with a push waiting in the first cycle after it
    start_channels(NUM_CHANNELS / 2);
    push_mode = PUSH_MIX;
    record_stall_percent = 60;
    wait_pushes(MIX_PUSHES / 4);
    if (MID_RESET != 0) begin
      wait_cycles($urandom_range(7));
      reset_pulse();
      start_channels(NUM_CHANNELS / 2);
      push_mode = PUSH_MIX;
    end
    record_stall_percent = 20;
    wait_pushes(MIX_PUSHES / 4);
    quiet_check("after reset");
    fill_queue("fill after reset");
    stop_all("final stop");

    if (accepted_total != accepted_records_seen + ref_used) begin
      fail($sformatf(
           "%0d commands accepted since the last reset, %0d status records",
           accepted_total,
           accepted_records_seen
           ));
    end
    if (refusals_seen == 0) fail("coverage: no refusal");
    if (status_seen[STATUS_LATE] == 0 || late_at_staging == 0) fail("coverage: no late command");
    if (status_seen[STATUS_STOPPED] == 0 || retired_with_entries == 0)
      fail("coverage: no stop with queued commands");
    if (status_seen[STATUS_OUT_OF_ORDER] == 0 || status_seen[STATUS_NOT_IDLE] == 0)
      fail("coverage: order checks");
    if (status_seen[STATUS_BAD_FIELD] == 0 || config_failures == 0)
      fail("coverage: field or configuration failure");
    if (NUM_CHANNELS < CHANNELS_MAX && status_seen[STATUS_BAD_CHANNEL] == 0)
      fail("coverage: no bad channel");
    if (order_restarts == 0) fail("coverage: no START below the previous epochs");
    if (ahead_checked == 0) fail("coverage: no command two epochs ahead");
    if (full_seen == 0) fail("coverage: queue never full");
    if (MID_RESET != 0 && resets_done == 0) fail("coverage: no reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string case_name = "random";

  initial begin
    void'($value$plusargs("test=%s", case_name));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      channel_band[channel] = BAND_W'($urandom_range(3));
      sched_epoch[channel]  = '0;
      sched_active[channel] = 0;
    end
    ref_reset();
    sched_reset();

    // A START waits at the port through the reset and is offered in the first cycle after it
    first_access_command = make_command(PUSH_START_ALL);
    first_access_armed   = 1;
    wait_cycles(RESET_CYCLES);
    rst_n <= 1'b1;

    case (case_name)
      "epoch_wrap": begin
        // The START of the first cycle is taken and stopped before the case
        wait_cycles(QUIET_CYCLES);
        stop_all("first access");
        run_epoch_wrap();
      end
      "held_status": begin
        wait_cycles(QUIET_CYCLES);
        stop_all("first access");
        run_held_status();
      end
      "stop_idle": begin
        wait_cycles(QUIET_CYCLES);
        stop_all("first access");
        run_stop_idle();
      end
      "random": run_random();
      default: fail($sformatf("unknown case %s", case_name));
    endcase

    $display("tb_cmdq: %0d stage writes, %0d starts, %0d refusals, %0d late at staging, %0d ahead",
             stage_writes, starts_presented, refusals_seen, late_at_staging, ahead_checked);
    $display("tb_cmdq: %0d STARTs taken before their channel was retired", starts_while_retiring);
    $display("tb_cmdq: applied %0d, bad channel %0d, bad field %0d, out of order %0d",
             status_seen[STATUS_APPLIED], status_seen[STATUS_BAD_CHANNEL],
             status_seen[STATUS_BAD_FIELD], status_seen[STATUS_OUT_OF_ORDER]);
    $display("tb_cmdq: late %0d, stopped %0d, not idle %0d", status_seen[STATUS_LATE],
             status_seen[STATUS_STOPPED], status_seen[STATUS_NOT_IDLE]);
    if (errors == 0) begin
      $display("PASS tb_cmdq: %0d cycles, %0d channels", cycle, NUM_CHANNELS);
      $finish;
    end else begin
      $display("FAIL tb_cmdq: %0d errors", errors);
      $fatal(1, "tb_cmdq failed");
    end
  end

endmodule
