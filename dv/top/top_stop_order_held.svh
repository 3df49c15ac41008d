// ============================================================================
// top_stop_order_held.svh : stop records behind waiting status records
// ============================================================================

localparam int ORDER_OVERRUN_CHANNEL = 5;
localparam int ORDER_STOP_CHANNEL = 6;
localparam int ORDER_FILLER_CHANNEL = 20;
localparam int ORDER_PAST_BLOCKS = 12;
localparam int ORDER_WAIT_CYCLES = 200000;
localparam int ORDER_OVERRUN_ROUNDS = 4;
localparam int ORDER_OVERRUN_FILLERS[ORDER_OVERRUN_ROUNDS] = '{0, 96, 248, 248};
localparam int ORDER_OVERRUN_HOLD[ORDER_OVERRUN_ROUNDS] = '{2000, 2000, 2000, 12000};
localparam int ORDER_STOP_ROUNDS = 3;
localparam int ORDER_STOP_FILLERS[ORDER_STOP_ROUNDS] = '{0, 128, 248};
localparam int ORDER_STOP_HOLD[ORDER_STOP_ROUNDS] = '{30000, 50000, 55000};

typedef struct {
  int count;
  int place;
  int code;
} order_status_t;

// Status records of one tag since the channel's START
function automatic order_status_t order_status(input int channel, input int tag);
  order_status_t found = '{0, -1, -1};

  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STATUS && record_tag(r) == tag) begin
      found.count++;
      found.place = k;
      found.code  = record_code(r);
    end
  end
  return found;
endfunction

function automatic int order_stop_place(input int channel);
  int place = -1;

  for (int k = 0; k < received[channel].size(); k++) begin
    if (record_kind(received[channel][k]) == KIND_STOP) begin
      if (place >= 0) return -2;
      place = k;
    end
  end
  return place;
endfunction

// One status record of `tag` with code `code`, placed before (`side` < 0)
// or after (`side` > 0) the stop record, or on either side (0)
function automatic void order_expect(input int channel, input int tag, input int code,
                                     input int side, input int stop_place, input string what);
  order_status_t found = order_status(channel, tag);

  if (found.count != 1 || found.code != code) begin
    fail($sformatf("channel %0d, %s: tag %0d has %0d status records, last with code %0d, one of %0d expected",
                   channel, what, tag, found.count, found.code, code));
  end else if ((side < 0 && found.place > stop_place) ||
               (side > 0 && found.place < stop_place)) begin
    fail($sformatf("channel %0d, %s: status %0d of tag %0d %s the channel-stop record", channel,
                   what, code, tag, side < 0 ? "after" : "before"));
  end
endfunction

// Two commands queued behind a stop: STOPPED after the stop record in queue
// order. A push that the block checked after the channel had stopped finds
// it idle, and then comes back OUT_OF_ORDER in any place.
function automatic void order_expect_queued(input int channel, input int tags[2],
                                            input int stop_place, input string what);
  order_status_t found[2];

  foreach (tags[k]) found[k] = order_status(channel, tags[k]);
  foreach (tags[k]) begin
    if (found[k].count != 1 || (found[k].code != STATUS_STOPPED &&
                                found[k].code != STATUS_OUT_OF_ORDER)) begin
      fail($sformatf("channel %0d, %s: queued tag %0d has %0d status records, last with code %0d",
                     channel, what, tags[k], found[k].count, found[k].code));
      return;
    end
    if (found[k].code == STATUS_STOPPED && found[k].place < stop_place) begin
      fail($sformatf("channel %0d, %s: STOPPED status of tag %0d before the channel-stop record",
                     channel, what, tags[k]));
    end
  end
  if (found[0].code == STATUS_OUT_OF_ORDER && found[1].code == STATUS_STOPPED) begin
    fail($sformatf("channel %0d, %s: the first queued command came back OUT_OF_ORDER and the second STOPPED",
                   channel, what));
  end
  if (found[0].code == STATUS_STOPPED && found[1].code == STATUS_STOPPED &&
      found[1].place < found[0].place) begin
    fail($sformatf("channel %0d, %s: queued commands retired out of queue order", channel, what));
  end
endfunction

function automatic void order_no_other(input int channel, input int tags[$], input string what);
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_STATUS && !(record_tag(r) inside {tags})) begin
      fail($sformatf("channel %0d, %s: unexpected %s", channel, what, record_text(r)));
    end
  end
endfunction

task automatic order_fill(input int count);
  logic [1:0] resp;

  for (int k = 0; k < count; k++) begin
    fw_push(ORDER_FILLER_CHANNEL, 4'($urandom_range(15, 9)), 0, 8'(k), 32'(k), 64'd0, resp);
    if (resp !== 2'(RESP_OKAY)) fail($sformatf("filler push %0d: response %0d", k, resp));
  end
endtask

task automatic order_release();
  u_axil.write(ring_reg(RING_DUMP, RING_CTRL), 32'h1);
  drain_paused = 1'b0;
endtask

// ============================================================================
// OVERRUN at the first dispatch
// ============================================================================

task automatic order_overrun_round(input int round, output bit ok);
  int channel = ORDER_OVERRUN_CHANNEL;
  string what = $sformatf("OVERRUN round %0d (%0d fillers, %0d cycles held)", round,
                          ORDER_OVERRUN_FILLERS[round], ORDER_OVERRUN_HOLD[round]);
  logic [31:0] epoch = 32'($urandom_range(1 << 30));
  int queued[2] = '{13, 14};
  longint unsigned start;
  logic [31:0] overruns;
  logic [31:0] state_before;
  logic [31:0] state;
  logic [1:0] resp;
  int stop_place;
  record_t stop;

  ok = 1'b1;
  u_axil.read(REG_OVERRUN_COUNT, overruns);
  read_channel_state(channel, state_before);
  held_hold_ring(1'b1);
  u_axil.valid_delay_max = 0;
  order_fill(ORDER_OVERRUN_FILLERS[round]);

  // A command for the idle channel, then a START whose first block left the
  // ring long ago, and commands behind it
  fw_push(channel, OPCODE_CARRIER_RATE, 0, 8'd10, epoch, 64'd0, resp);
  start = ((feed_newest[L5_BAND] / BLOCK_SAMPLES) - ORDER_PAST_BLOCKS) * BLOCK_SAMPLES +
      $urandom_range(BLOCK_SAMPLES - 1);
  fw_start(channel, L5_BAND, start, epoch, 8'd11, BAND_MIN_CHIPS[L5_BAND],
           BAND_MAX_CODE_RATE[L5_BAND]);
  fw_push(channel, 4'($urandom_range(15, 9)), 0, 8'd12, epoch, 64'd0, resp);
  foreach (queued[k]) begin
    fw_push(channel, OPCODE_CARRIER_RATE, 0, 8'(queued[k]), epoch + 32'(k + 1), 64'($urandom),
            resp);
  end
  u_axil.valid_delay_max = 2;
  wait_core(ORDER_OVERRUN_HOLD[round]);
  order_release();

  wait_stop(channel, ORDER_WAIT_CYCLES, ok);
  if (!ok) return;
  for (int k = 0; k < 2; k++) begin
    int status;

    wait_status(channel, queued[k], ORDER_WAIT_CYCLES, status, ok);
    if (!ok) return;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES + 100);

  // Records against sections 4.10, 4.11 and 7.5
  stop_place = order_stop_place(channel);
  if (stop_place < 0) begin
    fail($sformatf("channel %0d, %s: %0s channel-stop record", channel, what,
                   stop_place == -1 ? "no" : "more than one"));
    ok = 1'b0;
    return;
  end
  stop = received[channel][stop_place];
  if (record_code(stop) != STOP_OVERRUN || record_epoch(stop) != longint'(epoch) ||
      stop_next_sample(stop) != start) begin
    fail($sformatf("channel %0d, %s: %s, OVERRUN at epoch %0d and sample %0d expected", channel,
                   what, record_text(stop), epoch, start));
  end
  for (int k = 0; k < received[channel].size(); k++) begin
    if (record_kind(received[channel][k]) == KIND_DUMP) begin
      fail($sformatf("channel %0d, %s: %s", channel, what, record_text(received[channel][k])));
    end
  end
  order_expect(channel, 10, STATUS_OUT_OF_ORDER, -1, stop_place, what);
  order_expect(channel, 11, STATUS_APPLIED, -1, stop_place, what);
  order_expect(channel, 12, STATUS_BAD_FIELD, 0, stop_place, what);
  order_expect_queued(channel, queued, stop_place, what);
  order_no_other(channel, '{10, 11, 12, 13, 14}, what);

  u_axil.read_expect(REG_OVERRUN_COUNT, overruns + 1);
  read_channel_state(channel, state);
  if (state[0] != 1'b0 || state[3:1] != 3'(STOP_OVERRUN) ||
      state[15:8] != ((state_before[15:8] == 8'hFF) ? 8'hFF : state_before[15:8] + 8'd1)) begin
    fail($sformatf("channel %0d, %s: CH_STATE 0x%08h after 0x%08h", channel, what, state,
                   state_before));
  end
  $display("tb_top: %s: stop record at place %0d of %0d, queued commands %0d and %0d", what,
           stop_place, received[channel].size(), order_status(channel, queued[0]).code,
           order_status(channel, queued[1]).code);
  received[ORDER_FILLER_CHANNEL].delete();
  status_of[ORDER_FILLER_CHANNEL].delete();
endtask

// ============================================================================
// STOP
// ============================================================================

task automatic order_stop_round(input int round, output bit ok);
  int channel = ORDER_STOP_CHANNEL;
  string what = $sformatf("STOP round %0d (%0d fillers, %0d cycles held)", round,
                          ORDER_STOP_FILLERS[round], ORDER_STOP_HOLD[round]);
  logic [31:0] rate = fast_code_rate(L5_BAND);
  int queued[2] = '{23, 24};
  channel_words_t words;
  logic [31:0] stop_epoch;
  logic [1:0] resp;
  int stop_place;
  int final_place = -1;
  record_t stop;
  int status;

  ok = 1'b1;
  l5_channel_words(600, rate, words);
  fw_configure(channel, words);
  fw_start(channel, L5_BAND, future_start(L5_BAND, 2, $urandom_range(7)), $urandom_range(1 << 20),
           8'd1, BAND_MIN_CHIPS[L5_BAND], rate);
  wait_status(channel, 1, 20000, status, ok);
  if (!ok) return;
  wait_dumps(channel, 2, band_cycles(L5_BAND, 6 * BLOCK_SAMPLES), ok);
  if (!ok) return;

  held_hold_ring(1'b1);
  u_axil.valid_delay_max = 0;
  order_fill(ORDER_STOP_FILLERS[round]);
  stop_epoch = 32'(epoch_bound(channel) + 2);
  fw_push(channel, 4'($urandom_range(15, 9)), 0, 8'd20, stop_epoch, 64'd0, resp);
  fw_push(channel, OPCODE_STOP, 0, 8'd21, stop_epoch, 64'd0, resp);
  fw_push(channel, OPCODE_CARRIER_RATE, 0, 8'd22, stop_epoch, 64'($urandom), resp);
  foreach (queued[k]) begin
    fw_push(channel, OPCODE_CARRIER_RATE, 0, 8'(queued[k]), stop_epoch + 32'(k + 1),
            64'($urandom), resp);
  end
  fw_push(channel, 4'($urandom_range(15, 9)), 0, 8'd25, stop_epoch, 64'd0, resp);
  u_axil.valid_delay_max = 2;
  wait_core(ORDER_STOP_HOLD[round]);
  order_release();

  wait_stop(channel, ORDER_WAIT_CYCLES, ok);
  if (!ok) return;
  for (int k = 0; k < 2; k++) begin
    wait_status(channel, queued[k], ORDER_WAIT_CYCLES, status, ok);
    if (!ok) return;
  end
  wait_core(2 * DRAIN_INTERVAL_CYCLES + 100);

  stop_place = order_stop_place(channel);
  if (stop_place < 0) begin
    fail($sformatf("channel %0d, %s: %0s channel-stop record", channel, what,
                   stop_place == -1 ? "no" : "more than one"));
    ok = 1'b0;
    return;
  end
  stop = received[channel][stop_place];
  check_dump_sequence(channel, 1'b1);
  order_expect(channel, 20, STATUS_BAD_FIELD, -1, stop_place, what);
  order_expect(channel, 25, STATUS_BAD_FIELD, -1, stop_place, what);
  order_no_other(channel, '{1, 20, 21, 22, 23, 24, 25}, what);
  if (record_code(stop) == STOP_OVERRUN) begin

    // A hold past the intact window is allowed to end the channel, and then
    // every command still queued is retired
    $display("tb_top: %s: the channel overran", what);
    order_expect(channel, 21, STATUS_STOPPED, 1, stop_place, what);
    order_expect(channel, 22, STATUS_STOPPED, 1, stop_place, what);
    order_expect_queued(channel, queued, stop_place, what);
    return;
  end
  if (record_code(stop) != STOP_COMMAND || record_epoch(stop) != longint'(stop_epoch)) begin
    fail($sformatf("channel %0d, %s: %s, COMMAND at epoch %0d expected", channel, what,
                   record_text(stop), stop_epoch));
  end
  for (int k = 0; k < received[channel].size(); k++) begin
    record_t r = received[channel][k];

    if (record_kind(r) == KIND_DUMP && record_epoch(r) == longint'(stop_epoch - 1)) final_place = k;
  end
  if (final_place < 0 || final_place > stop_place) begin
    fail($sformatf("channel %0d, %s: dump of epoch %0d at place %0d, stop record at %0d", channel,
                   what, stop_epoch - 1, final_place, stop_place));
  end
  order_expect(channel, 21, STATUS_APPLIED, -1, stop_place, what);
  order_expect(channel, 22, STATUS_APPLIED, -1, stop_place, what);
  if (order_status(channel, 21).place < final_place ||
      order_status(channel, 22).place < final_place) begin
    fail($sformatf("channel %0d, %s: an APPLIED status for epoch %0d before the dump of epoch %0d",
                   channel, what, stop_epoch, stop_epoch - 1));
  end
  order_expect_queued(channel, queued, stop_place, what);
  $display("tb_top: %s: stop record at place %0d of %0d, final dump at %0d", what, stop_place,
           received[channel].size(), final_place);
  received[ORDER_FILLER_CHANNEL].delete();
  status_of[ORDER_FILLER_CHANNEL].delete();
endtask

task automatic test_stop_order_held();
  channel_words_t words;
  bit ok;

  build_sky();
  choose_sample_settings();
  channel_test_start();
  compare_model = 1'b0;
  fw_load_random_code(CODE_WORDS_RANDOM);
  for (int channel = ORDER_OVERRUN_CHANNEL; channel <= ORDER_FILLER_CHANNEL; channel++) begin
    l5_channel_words(600, fast_code_rate(L5_BAND), words);
    fw_configure(channel, words);
  end

  for (int round = 0; round < ORDER_STOP_ROUNDS; round++) begin
    order_stop_round(round, ok);
    if (!ok) return;
  end

  // The START of an overrun names a block that left the ring long ago
  while (feed_newest[L5_BAND] < (ORDER_PAST_BLOCKS + 2) * BLOCK_SAMPLES) wait_core(1000);
  for (int round = 0; round < ORDER_OVERRUN_ROUNDS; round++) begin
    order_overrun_round(round, ok);
    if (!ok) return;
  end
  channel_test_end();
  compare_model = 1'b1;
endtask
