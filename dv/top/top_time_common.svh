// ============================================================================
// top_time_common.svh : measurement ring, TIC, event and PPS helpers
// ============================================================================

`include "top_time_dpi.svh"

localparam int RING_MEASURE = 1;
localparam logic [AXI_ADDR_W-1:0] MEASURE_RING_BASE = 40'h00_6000_0000;
localparam int MEASURE_RING_LOG2 = 14;
localparam int TIME_DRAIN_CYCLES = 150;
localparam int TIME_SERVICE_CYCLES = 24;

localparam logic [15:0] REG_TIC_PERIOD = 16'h0804;
localparam logic [15:0] REG_TIC_NEXT_LO = 16'h0808;
localparam logic [15:0] REG_TIC_NEXT_HI = 16'h080C;
localparam logic [15:0] REG_EVENT_CTRL = 16'h0820;
localparam logic [15:0] REG_EVENT_STATUS = 16'h0828;
localparam logic [15:0] REG_PPS_CTRL = 16'h0830;
localparam logic [15:0] REG_PPS_PERIOD = 16'h0834;
localparam logic [15:0] REG_PPS_FRACTION = 16'h0838;
localparam logic [15:0] REG_PPS_STEP = 16'h083C;
localparam logic [15:0] REG_PPS_WIDTH = 16'h0840;
localparam logic [15:0] REG_PPS_START_LO = 16'h0844;
localparam logic [15:0] REG_PPS_START_HI = 16'h0848;

localparam int TIC_CTRL_PERIODIC = 0;
localparam int TIC_CTRL_NOW = 1;
localparam int TIC_STATUS_ARMED = 2;
localparam int TIC_STATUS_REFUSED = 16;

// Latest count trails the ADC input by at most 8 counts, plus one for the
// monitor's update at the same edge
localparam int LATEST_TRAIL = 10;
localparam int TIC_NOW_CYCLES = 8;
localparam int SETTLE_PERIODS = 20;
localparam int EVENT_EDGE_SLACK_PS = 2000;

localparam int PPS_REG_CTRL = 0;
localparam int PPS_REG_PERIOD = 1;
localparam int PPS_REG_FRACTION = 2;
localparam int PPS_REG_STEP = 3;
localparam int PPS_REG_WIDTH = 4;
localparam int PPS_REG_START_LO = 5;
localparam int PPS_REG_START_HI = 6;

localparam int KIND_TIC_LATCH = 4;
localparam int KIND_TIC_DONE = 5;
localparam int KIND_EVENT = 6;
localparam int KIND_PPS = 7;
localparam int KIND_TIMEBASE = 11;

localparam int KGT_TIC_REFUSED = 0;
localparam int KGT_TIC_SET = 1;
localparam int KGT_TIC_OPEN = 2;

// ============================================================================
// State
// ============================================================================

bit              time_drain_on = 1'b0;
bit              time_drain_hold = 1'b0;
bit              time_tic_watch = 1'b0;
bit              time_adc_watch = 1'b0;
bit              time_periodic = 1'b0;
int unsigned     time_ring_read_pointer = 0;
int unsigned     time_ring_peak = 0;
int unsigned     time_port_errors = 0;
bit              time_stop_reported[NUM_CHANNELS];
int unsigned     time_tics_refused = 0;

// Notch settings written while the timebase is closed, and the window
// sequence of each sub-band before the timebase opens
bit              time_notch_on = 1'b0;
logic [31:0]     time_notch_setting[BANDS];
logic [15:0]     time_window_base[BANDS];

// ADC edges as the design counts them
longint unsigned time_count = 0;
longint unsigned time_next_count = 0;
realtime         time_edge_at = 0;
bit              time_adc_in_reset = 1'b1;

// ============================================================================
// ADC edges and ports
// ============================================================================

always @(posedge adc_clk) begin
  time_edge_at = $realtime;
  if (!adc_rst_n) begin
    if (!time_adc_in_reset && time_adc_watch) kgt_pps_adc_reset();
    time_adc_in_reset = 1'b1;
    time_next_count   = 0;
  end else begin
    if (time_adc_in_reset && time_adc_watch) kgt_event_adc_reset(int'(event_in === 1'b1));
    time_adc_in_reset = 1'b0;
    time_count = time_next_count;
    time_next_count++;
  end
end

// Ports as they stand after the edge, against the PPS model
always @(negedge adc_clk) begin
  if (time_adc_watch && !time_adc_in_reset) begin
    time_port_errors += kgt_pps_port(time_count, int'(pps_out === 1'b1),
                                     int'(pps_qerr_valid === 1'b1), pps_qerr);
  end
end

// ============================================================================
// Latest count
// ============================================================================

function automatic longint unsigned latest_low();
  longint unsigned count = u_monitor.count;

  return (count > LATEST_TRAIL) ? count - LATEST_TRAIL : 0;
endfunction

function automatic longint unsigned latest_high();
  return u_monitor.count;
endfunction

// ============================================================================
// Measurement ring
// ============================================================================

task automatic time_ring_setup();
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h0);
  u_axil.write(ring_reg(RING_MEASURE, RING_BASE_LO), MEASURE_RING_BASE[31:0]);
  u_axil.write(ring_reg(RING_MEASURE, RING_BASE_HI), {24'd0, MEASURE_RING_BASE[39:32]});
  u_axil.write(ring_reg(RING_MEASURE, RING_SIZE), 32'(MEASURE_RING_LOG2));
  time_ring_read_pointer = 0;
  u_axil.write(ring_reg(RING_MEASURE, RING_READ), 32'h0);
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h1);
endtask

task automatic time_read_record(input int unsigned offset, output int unsigned words[16]);
  logic [AXI_DATA_W-1:0] beat;

  for (int b = 0; b < RECORD_BYTES / AXI_BEAT_BYTES; b++) begin
    beat = u_memory.peek(MEASURE_RING_BASE + AXI_ADDR_W'(offset + AXI_BEAT_BYTES * b));
    for (int w = 0; w < 4; w++) words[4*b+w] = beat[32*w+:32];
  end
endtask

// Takes every record the ring holds, in order, into the model
task automatic time_drain_once();
  int unsigned size = 1 << MEASURE_RING_LOG2;
  logic [31:0] write_pointer;
  int unsigned words[16];

  u_axil.read(ring_reg(RING_MEASURE, RING_WRITE), write_pointer);
  if (write_pointer >= size || write_pointer % RECORD_BYTES != 0) begin
    fail($sformatf("measurement ring write pointer 0x%08h", write_pointer));
    return;
  end
  if (write_pointer != time_ring_read_pointer) begin
    int unsigned waiting = ((write_pointer - time_ring_read_pointer) % size) / RECORD_BYTES;

    if (waiting > time_ring_peak) time_ring_peak = waiting;
    while (time_ring_read_pointer != write_pointer) begin
      time_read_record(time_ring_read_pointer, words);
      void'(kgt_record(words));
      time_ring_read_pointer = (time_ring_read_pointer + RECORD_BYTES) % size;
    end
    u_axil.write(ring_reg(RING_MEASURE, RING_READ), time_ring_read_pointer);
  end
  kgt_service();
endtask

// Stops taken from the dump ring tell the model which channels are idle
function automatic void time_note_stops();
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    if (stop_reason[channel] != 0 && !time_stop_reported[channel]) begin
      kgt_channel_stop_seen(channel, u_monitor.count);
      time_stop_reported[channel] = 1'b1;
    end
  end
endfunction

task automatic time_drain();
  forever begin
    wait_core(TIME_DRAIN_CYCLES);
    time_note_stops();
    if (time_drain_on && !time_drain_hold && core_rst_n) time_drain_once();
  end
endtask

// ============================================================================
// TIC
// ============================================================================

// Settles a TIC whose refusal hung on a completion, from TIC_STATUS
task automatic time_tic_settle();
  logic [31:0] status;

  u_axil.read(REG_TIC_STATUS, status);
  if (int'(status[15:8]) == kgt_tic_open_number()) begin
    kgt_tic_outcome(1);
  end else if (status[TIC_STATUS_REFUSED]) begin
    kgt_tic_outcome(0);
    time_tics_refused++;
    u_axil.write(REG_TIC_STATUS, 32'(1) << TIC_STATUS_REFUSED);
  end else begin
    fail($sformatf("TIC_STATUS 0x%08h: the TIC due is neither set as %0d nor refused", status,
                   kgt_tic_open_number()));
    kgt_tic_outcome(0);
  end
endtask

task automatic time_tic_latest();
  int outcome = kgt_tic_latest(latest_low(), latest_high());

  if (outcome == KGT_TIC_OPEN) time_tic_settle();
endtask

task automatic time_service();
  forever begin
    wait_core(TIME_SERVICE_CYCLES);
    if (time_tic_watch && core_rst_n) time_tic_latest();
  end
endtask

task automatic time_tic_ctrl(input bit periodic);
  time_periodic = periodic;
  u_axil.write(REG_TIC_CTRL, 32'(periodic) << TIC_CTRL_PERIODIC);
  kgt_tic_periodic(int'(periodic));
endtask

task automatic time_tic_period(input int unsigned period);
  u_axil.write(REG_TIC_PERIOD, period);
  kgt_tic_period(period);
endtask

// TIC_NOW. Returns the outcome, settled from TIC_STATUS where it is open.
task automatic time_tic_now(output int outcome);
  longint unsigned low;

  time_tic_latest();
  low = latest_low();
  u_axil.write(REG_TIC_CTRL, (32'(time_periodic) << TIC_CTRL_PERIODIC) |
               (32'(1) << TIC_CTRL_NOW));
  wait_core(TIC_NOW_CYCLES);
  outcome = kgt_tic_now(low, latest_high());
  if (outcome == KGT_TIC_OPEN) begin
    time_tic_settle();
    outcome = (kgt_tic_number() == kgt_tic_open_number() - 1) ? KGT_TIC_SET : KGT_TIC_REFUSED;
  end else if (outcome == KGT_TIC_REFUSED) begin
    time_tics_refused++;
  end
endtask

task automatic time_tic_arm(input longint unsigned next);
  longint unsigned low;

  time_tic_latest();
  low = latest_low();
  u_axil.write(REG_TIC_NEXT_LO, next[31:0]);
  u_axil.write(REG_TIC_NEXT_HI, next[63:32]);
  wait_core(TIC_NOW_CYCLES);
  kgt_tic_arm(next, low, latest_high());
endtask

// TIC_STATUS against the model, once nothing is on its way
task automatic time_tic_status_check(input string what);
  logic [31:0] status;
  int armed;
  int number;
  int pending_low;
  int pending_high;

  kgt_tic_status(armed, number, pending_low, pending_high);
  u_axil.read(REG_TIC_STATUS, status);
  if (int'(status[15:8]) != number || int'(status[TIC_STATUS_ARMED]) != armed ||
      int'(status[1:0]) < pending_low || int'(status[1:0]) > pending_high) begin
    fail($sformatf(
         "%s: TIC_STATUS 0x%08h, model NUMBER %0d ARMED %0d PENDING %0d to %0d",
         what,
         status,
         number,
         armed,
         pending_low,
         pending_high
         ));
  end
endtask

// Waits for a number of completions in all
task automatic time_wait_done(input int done, input longint unsigned cycles, output bit ok);
  longint unsigned limit = u_watchdog.cycles + cycles;

  while (kgt_records(KIND_TIC_DONE) < done && u_watchdog.cycles < limit) wait_core(64);
  ok = kgt_records(KIND_TIC_DONE) >= done;
  if (!ok) begin
    fail($sformatf("%0d of %0d TIC completions in %0d cycles", kgt_records(KIND_TIC_DONE), done,
                   cycles));
  end
endtask

// Waits until L has passed a count
task automatic time_wait_count(input longint unsigned count);
  while (latest_low() < count) wait_core(16);
endtask

// ============================================================================
// Channels
// ============================================================================

task automatic time_start(input int channel, input int band, input longint unsigned start,
                          input int unsigned epoch, input logic [7:0] tag,
                          input int unsigned min_chips, input logic [31:0] max_rate);
  time_stop_reported[channel] = 1'b0;
  fw_start(channel, band, start, epoch, tag, min_chips, max_rate);
  kgt_channel_start(channel, u_monitor.count);
endtask

// ============================================================================
// Event input
// ============================================================================

// Raises event_in `offset_ps` after the next ADC edge, holds it for `high`
// periods and low for `low` periods, and gives the model the counts it can
// be tagged with.
task automatic time_event(input int unsigned offset_ps, input int unsigned high,
                          input int unsigned low);
  realtime rise;
  realtime previous_edge;
  longint unsigned first;
  longint unsigned low_count;
  longint unsigned high_count;
  bit in_reset;

  @(posedge adc_clk);
  #(offset_ps);
  event_in = 1'b1;
  rise = $realtime;
  previous_edge = time_edge_at;
  @(posedge adc_clk);
  #1;
  in_reset = time_adc_in_reset;
  first = time_count;
  low_count = first;
  high_count = first;
  if (time_edge_at - rise < EVENT_EDGE_SLACK_PS) high_count = first + 1;
  if (rise - previous_edge < EVENT_EDGE_SLACK_PS && first > 0) low_count = first - 1;
  if (!in_reset) kgt_event_edge(low_count, high_count);
  repeat (high - 1) @(posedge adc_clk);
  #($urandom_range(ADC_PERIOD_PS / 2, 1));
  event_in = 1'b0;
  repeat (low) @(posedge adc_clk);
endtask

task automatic time_event_enable(input bit on);
  u_axil.write(REG_EVENT_CTRL, 32'(on));
  kgt_event_enable(int'(on), u_monitor.count);
  wait_adc(8);
endtask

// Dropped counts of EVENT_STATUS against the model, once the ring is drained
task automatic time_dropped_check(input string what);
  logic [31:0] status;

  u_axil.read(REG_EVENT_STATUS, status);
  $display("tb_top: %s: EVENT_STATUS dropped %0d events and %0d PPS records", what,
           status[15:0], status[31:16]);
  if (!kgt_event_dropped_check(int'(status[15:0])))
    fail($sformatf("%s: event dropped count %0d", what, status[15:0]));
  if (!kgt_pps_dropped_check(int'(status[31:16])))
    fail($sformatf("%s: PPS dropped count %0d", what, status[31:16]));
endtask

// ============================================================================
// PPS
// ============================================================================

function automatic logic [15:0] pps_address(input int index);
  case (index)
    PPS_REG_CTRL:     return REG_PPS_CTRL;
    PPS_REG_PERIOD:   return REG_PPS_PERIOD;
    PPS_REG_FRACTION: return REG_PPS_FRACTION;
    PPS_REG_STEP:     return REG_PPS_STEP;
    PPS_REG_WIDTH:    return REG_PPS_WIDTH;
    PPS_REG_START_LO: return REG_PPS_START_LO;
    default:          return REG_PPS_START_HI;
  endcase
endfunction

task automatic time_pps_write(input int index, input logic [31:0] value);
  u_axil.write(pps_address(index), value);
  kgt_pps_write(index, value, time_count);
endtask

task automatic time_pps_arm(input longint unsigned start);
  time_pps_write(PPS_REG_START_LO, start[31:0]);
  time_pps_write(PPS_REG_START_HI, start[63:32]);
endtask

// Waits until the next PPS edge is at most `ahead` counts away
task automatic time_pps_wait_before(input int unsigned ahead);
  longint unsigned edge_count;
  int unsigned qerr;

  forever begin
    void'(kgt_pps_next(edge_count, qerr));
    if (edge_count <= time_count + ahead && edge_count > time_count + 2) return;
    @(posedge adc_clk);
    #1;
  end
endtask

task automatic time_pps_wait_edges(input int edges);
  int target = kgt_pps_edges() + edges;

  while (kgt_pps_edges() < target) @(posedge adc_clk);
  #1;
endtask

// ============================================================================
// Start, restart and end
// ============================================================================

// Restart count and restart number now in force, to the model
task automatic time_note_restart();
  logic [31:0] status;

  u_axil.read(REG_SAMPLE_STATUS, status);
  kgt_timebase_restart(timebase_count, int'(status[31:16]));
  $display("tb_top: restart %0d at count %0d", status[31:16], timebase_count);
endtask

// Opens the timebase by ENABLE after a core reset, with the measurement
// ring set up. A restart counted before ENABLE has its own record, which
// the next restart may replace while it waits for the ring.
task automatic time_timebase_open();
  logic [31:0] status;

  u_axil.read(REG_SAMPLE_STATUS, status);
  if (status[31:16] != 0) begin
    logic [31:0] count_low;
    logic [31:0] count_high;

    u_axil.read(REG_RESTART_COUNT_LO, count_low);
    u_axil.read(REG_RESTART_COUNT_HI, count_high);
    kgt_timebase_restart({count_high, count_low}, int'(status[31:16]));
    kgt_tic_close();
    $display("tb_top: %0d restarts counted before ENABLE", status[31:16]);
  end
  for (int band = 0; band < BANDS; band++) begin
    u_axil.read(mit_reg(band, MIT_SEQUENCE), status);
    time_window_base[band] = status[15:0];
  end
  channel_open_timebase();
  time_note_restart();
  time_tic_watch = 1'b1;
endtask

// As channel_test_start, with the measurement ring ready before the
// timebase opens, so that the first timebase record lands
task automatic time_test_start();
  model_only = 1'b0;
  for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
    last_dump_epoch[channel] = -1;
    stop_reason[channel] = 0;
    time_stop_reported[channel] = 1'b0;
  end
  u_adc.enable = 1'b1;
  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);

  configure_sample_path();
  if (time_notch_on) begin
    kgn_reset();
    for (int band = 0; band < BANDS; band++) begin
      u_axil.write(mit_reg(band, MIT_NOTCH), time_notch_setting[band]);
      kgn_config(band, time_notch_setting[band]);
    end
  end
  kgm_chan_reset();
  kgm_chan_channels(NUM_CHANNELS);
  kgt_reset(NUM_CHANNELS);
  time_adc_watch = 1'b1;
  fw_ring_setup();
  dump_ring_watch = 1'b1;
  time_ring_setup();
  time_drain_on = 1'b1;
  time_timebase_open();
  fork
    drain_dump_ring();
    time_drain();
    time_service();
  join_none
endtask

// A restart comes in two halves: the model stops taking TICs and records
// before it, and takes the restart before either runs on after it.
task automatic time_restart_begin();
  time_drain_hold = 1'b1;
  time_tic_watch = 1'b0;
  kgt_tic_close();
endtask

// Opens the timebase again (by ENABLE when `set_enable`, or by itself after
// an ADC reset) and waits for the channels in `active` to stop
task automatic time_restart_finish(input int active[$], input bit set_enable, output bit ok);
  ok = 1'b1;
  feed_running = 1'b0;
  fw_open_timebase(timebase_count, set_enable);
  time_note_restart();
  time_tic_watch  = 1'b1;
  time_drain_hold = 1'b0;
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

task automatic time_restart(input int active[$], output bit ok);
  time_restart_begin();
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  wait_core(200);
  time_restart_finish(active, 1'b1, ok);
endtask

// Drains the ring, closes the model's books and checks its counts
task automatic time_test_end(input string what);
  wait_core(4 * TIME_DRAIN_CYCLES);
  time_drain_once();
  time_note_stops();
  void'(kgt_finish(latest_low() > 20000 ? latest_low() - 20000 : 0));
  $display("tb_top: %s: %0d latch, %0d completion, %0d event, %0d PPS, %0d timebase records",
           what, kgt_records(KIND_TIC_LATCH), kgt_records(KIND_TIC_DONE),
           kgt_records(KIND_EVENT), kgt_records(KIND_PPS), kgt_records(KIND_TIMEBASE));
  $display("tb_top: %s: newest TIC number %0d, %0d TICs refused, %0d PPS edges checked",
           what, kgt_tic_number(), time_tics_refused, kgt_pps_checked());
  if (kgt_errors() != 0) fail($sformatf("%s: time model counted %0d errors", what, kgt_errors()));
  if (time_port_errors != 0) fail($sformatf("%s: %0d PPS port mismatches", what, time_port_errors));
endtask
