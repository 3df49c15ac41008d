// ============================================================================
// tb_time.sv : measurement and time unit testbench
// ============================================================================

module tb_time;
  timeunit 1ps; timeprecision 100fs;

  import kg_pkg::*;

  parameter int NUM_CHANNELS = 16;

  localparam int RECORD_W = RECORD_BEATS * BEAT_W;
  localparam int DROP_W = 16;
  localparam int TIC_SPACING = 8192;
  localparam int PPS_PERIOD_MIN = 64;
  localparam int PPS_MARGIN = 16;

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Core edges fall on half picoseconds and ADC edges on whole ones, so the
  // two clocks never share an edge
  localparam realtime CORE_HALF_PS = 869.5;
  localparam int ADC_PERIOD_PS = 12219;

  // Event inputs change at least this far from an ADC clock edge
  localparam int EVENT_GUARD_PS = 2000;

  // Bounds stated for the crossings, in ADC periods
  localparam int SETTINGS_BOUND = 16;
  localparam int DROPS_BOUND = 32;

  // Channel starts and stops are kept this far from a TIC being set, where
  // the outcome is free
  localparam int QUIET_CYCLES = 96;

  localparam longint CYCLE_BUDGET = 6_000_000;
  localparam int ERROR_PRINTS = 30;

  localparam int CH_W = $clog2(NUM_CHANNELS);

  typedef logic [RECORD_W-1:0] record_t;

  typedef enum int {
    OUTCOME_NONE,
    OUTCOME_LATCH,
    OUTCOME_MISSED
  } outcome_e;

  typedef struct {
    logic [63:0] count;
    int          number;
    bit          pending[NUM_CHANNELS];
    outcome_e    outcome[NUM_CHANNELS];
    bit          recorded[NUM_CHANNELS];
    record_t     sent[NUM_CHANNELS];
    int          written;
    bit          missed;
    bit          aborted;
    longint      set_cycle;
  } tic_t;

  typedef struct {
    int          number;
    logic [63:0] count;
  } tag_t;

  typedef struct {
    int          number;
    logic [63:0] count;
    logic [31:0] qerr;
  } edge_t;

  typedef struct {
    longint  due;
    record_t data;
  } latch_send_t;

  // ==========================================================================
  // Clocks, resets and DUT
  // ==========================================================================

  logic core_clk = 1'b0;
  logic adc_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic adc_rst_n = 1'b0;
  bit   adc_running = 1'b1;

  always begin
    #CORE_HALF_PS core_clk = 1'b1;
    #CORE_HALF_PS core_clk = 1'b0;
  end

  initial begin
    forever begin
      wait (adc_running);
      #(ADC_PERIOD_PS - ADC_PERIOD_PS / 2) adc_clk = 1'b1;
      #(ADC_PERIOD_PS / 2) adc_clk = 1'b0;
    end
  end

  // Receiver count, as the capture stage holds it
  logic [63:0] adc_count = '0;
  logic [63:0] adc_next = '0;
  logic        adc_count_valid = 1'b0;

  always @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      adc_next        <= '0;
      adc_count       <= '0;
      adc_count_valid <= 1'b0;
    end else begin
      adc_count       <= adc_next;
      adc_next        <= adc_next + 1'b1;
      adc_count_valid <= 1'b1;
    end
  end

  logic                 event_in = 1'b0;
  logic                 pps_out;
  logic          [31:0] pps_qerr;
  logic                 pps_qerr_valid;
  time_cfg_t            cfg;
  time_command_t        command;
  time_status_t         status;
  logic          [ 7:0] restarts;
  logic                 tic_done;
  logic                 event_tag;
  logic                 pps_edge;

  kg_if_timebase timebase ();
  kg_if_ring_status ring_status ();
  kg_if_tic #(.NUM_CHANNELS(NUM_CHANNELS)) tic ();
  kg_if_record #(.BEATS(RECORD_BEATS)) latches ();
  kg_if_record #(.BEATS(RECORD_BEATS)) records ();

  kg_time #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .adc_clk        (adc_clk),
      .adc_rst_n      (adc_rst_n),
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .adc_count      (adc_count),
      .adc_count_valid(adc_count_valid),
      .event_in       (event_in),
      .pps_out        (pps_out),
      .pps_qerr       (pps_qerr),
      .pps_qerr_valid (pps_qerr_valid),
      .cfg            (cfg),
      .command        (command),
      .status         (status),
      .restarts       (restarts),
      .timebase       (timebase),
      .ring_status    (ring_status),
      .tic            (tic),
      .latches        (latches),
      .records        (records),
      .tic_done       (tic_done),
      .event_tag      (event_tag),
      .pps_edge       (pps_edge)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  int    errors = 0;
  string scenario;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $error("[%0t] %s", $time, message);
    end
  endfunction

  longint core_cycle = 0;

  always @(posedge core_clk) begin
    core_cycle <= core_cycle + 1;
    if (core_cycle > CYCLE_BUDGET) begin
      $fatal(1, "FAIL tb_time %s: cycle watchdog after %0d core cycles", scenario, CYCLE_BUDGET);
    end
  end

  // ==========================================================================
  // Timebase and rings
  // ==========================================================================

  // The newest count follows the ADC count a few core cycles late, one
  // sample at a time, and holds while the timebase is closed.
  logic        tb_open = 1'b0;
  logic        tb_restart = 1'b0;
  logic [63:0] tb_first = '0;
  logic [63:0] tb_latest = '0;
  logic [63:0] sampled_q = '0;
  logic [ 7:0] tb_restarts = '0;

  always @(posedge core_clk) begin
    sampled_q <= adc_count;
    if (tb_open) begin
      tb_latest <= sampled_q;
    end
  end

  assign timebase.restart     = tb_restart;
  assign timebase.open        = tb_open;
  assign timebase.first_count = tb_first;
  assign timebase.count       = tb_latest;
  assign restarts             = tb_restarts;

  function automatic int shift_of(input int band);
    case (band)
      0: return DECIM_SHIFT_L1;
      1: return DECIM_SHIFT_G1;
      default: return DECIM_SHIFT_L5;
    endcase
  endfunction

  // Newest complete block of a sub-band, or -1
  function automatic longint newest_block(input int band);
    longint newest_sample;
    longint first_sample;
    longint first_block;
    longint block;
    if (!tb_open) return -1;
    newest_sample = longint'(tb_latest >> shift_of(band));
    first_sample  = longint'((tb_first + (64'(1) << shift_of(band)) - 1) >> shift_of(band));
    first_block   = (first_sample + 1023) / 1024;
    block         = (newest_sample + 1) / 1024 - 1;
    return (block >= first_block) ? block : -1;
  endfunction

  logic [BANDS-1:0]                    rs_valid = '0;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] rs_newest = '0;

  always @(posedge core_clk) begin
    for (int band = 0; band < BANDS; band++) begin
      longint block;
      block = newest_block(band);
      rs_valid[band]  <= (block >= 0);
      rs_newest[band] <= BLOCK_INDEX_W'((block >= 0) ? block : 0);
    end
  end

  assign ring_status.valid         = rs_valid;
  assign ring_status.newest        = rs_newest;
  assign ring_status.writing_valid = '0;
  assign ring_status.writing       = '0;
  assign ring_status.complete      = '0;

  // ==========================================================================
  // Register side
  // ==========================================================================

  task automatic core_cycles(input int count);
    repeat (count) @(posedge core_clk);
  endtask

  task automatic adc_cycles(input int count);
    repeat (count) @(posedge adc_clk);
  endtask

  // Register values return to reset with the core
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      cfg     <= '0;
      command <= '0;
    end
  end

  task automatic pulse_tic_now();
    @(posedge core_clk);
    command.tic_now <= 1'b1;
    @(posedge core_clk);
    command.tic_now <= 1'b0;
  endtask

  task automatic pulse_tic_arm(input logic [63:0] count);
    @(posedge core_clk);
    cfg.tic_next    <= count;
    command.tic_arm <= 1'b1;
    @(posedge core_clk);
    command.tic_arm <= 1'b0;
  endtask

  task automatic clear_refused();
    @(posedge core_clk);
    command.refused_clear <= 1'b1;
    @(posedge core_clk);
    command.refused_clear <= 1'b0;
  endtask

  // ==========================================================================
  // Ring writer
  // ==========================================================================

  bit      ring_stall = 1'b0;
  int      ring_busy_percent = 30;
  record_t ring_log               [$];

  always @(posedge core_clk) begin
    records.ready <= !ring_stall && ($urandom_range(99, 0) >= ring_busy_percent);
  end

  // ==========================================================================
  // Channels, scheduler and engines
  // ==========================================================================

  // Each active channel takes its blocks in order once they are complete,
  // holds each for a few cycles and writes it back, as the scheduler and
  // engines do. The TIC latch of a block follows the pending bits of the
  // unit at dispatch, and its record goes out before or after the
  // write-back.
  bit                 ch_active                   [NUM_CHANNELS];
  int                 ch_band                     [NUM_CHANNELS];
  longint             ch_start                    [NUM_CHANNELS];
  longint             ch_next                     [NUM_CHANNELS];
  bit                 ch_held                     [NUM_CHANNELS];
  longint             ch_release                  [NUM_CHANNELS];
  bit                 ch_tic_valid                [NUM_CHANNELS];
  logic        [63:0] ch_tic_count                [NUM_CHANNELS];
  longint             ch_dispatch                 [NUM_CHANNELS];
  bit                 ch_stop_wanted              [NUM_CHANNELS];
  int                 hold_min = 4;
  int                 hold_max = 40;
  bit                 engines_paused = 1'b0;

  latch_send_t        latch_queue                 [           $];
  tic_t               tics                        [           $];
  longint             quiet_until = 0;
  longint             last_channel_change = -1000;
  longint             latches_checked = 0;
  longint             missed_checked = 0;
  longint             tics_completed = 0;

  function automatic longint block_of(input longint sample);
    return sample / 1024;
  endfunction

  function automatic longint tic_sample_of(input logic [63:0] count, input int band);
    return longint'(count >> shift_of(band));
  endfunction

  function automatic bit channel_complete(input int channel);
    longint newest;
    newest = newest_block(ch_band[channel]);
    return newest >= 0 && block_of(ch_next[channel]) <= newest;
  endfunction

  // Outcome of every open TIC for a channel that has correlated up to last
  function automatic void note_progress(input int channel, input longint last);
    foreach (tics[index]) begin
      longint sample;
      sample = tic_sample_of(tics[index].count, ch_band[channel]);
      if (tics[index].pending[channel] && tics[index].outcome[channel] == OUTCOME_NONE &&
          sample <= last) begin
        tics[index].outcome[channel] = OUTCOME_LATCH;
      end
    end
  endfunction

  function automatic void note_stop(input int channel);
    foreach (tics[index]) begin
      if (tics[index].pending[channel] && tics[index].outcome[channel] == OUTCOME_NONE) begin
        tics[index].outcome[channel] = OUTCOME_MISSED;
        tics[index].missed = 1'b1;
      end
    end
  endfunction

  function automatic record_t latch_record(input int channel, input logic [63:0] count);
    record_t record;
    record = '0;
    record[3:0] = REC_TIC_LATCH;
    record[5:4] = 2'(ch_band[channel]);
    record[12:6] = 7'(channel);
    record[95:32] = count;
    for (int word = 3; word < 10; word++) begin
      record[word*32+:32] = $urandom();
    end
    record[137] = 1'b0;
    record[159] = 1'b0;
    return record;
  endfunction

  logic                         rv_q = 1'b0;
  logic [   CHANNEL_W-1:0]      rc_q = '0;
  logic                         rl_q = 1'b0;
  logic [     INDEX_W-1:0]      rn_q = '0;
  logic                         sv_q = 1'b0;
  logic [   CHANNEL_W-1:0]      sc_q = '0;
  logic [     INDEX_W-1:0]      sn_q = '0;
  logic [NUM_CHANNELS-1:0]      active_vector = '0;
  logic [NUM_CHANNELS-1:0]      ahead_vector = '0;
  logic [NUM_CHANNELS-1:0][1:0] band_vector = '0;

  always @(posedge core_clk) begin
    int resolved;
    int stopped;
    bit resolve_now;
    bit stop_now;

    resolve_now = 1'b0;
    stop_now    = 1'b0;
    resolved    = -1;
    stopped     = -1;

    if (!core_rst_n || !tb_open) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        ch_held[channel] = 1'b0;
      end
    end else begin

      // One write-back a cycle
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!resolve_now && ch_held[channel] && core_cycle >= ch_release[channel]) begin
          longint first;
          longint last;
          bit latched;
          first = ch_next[channel];
          last = block_of(first) * 1024 + 1023;
          latched = ch_tic_valid[channel] && tic_sample_of(ch_tic_count[channel], ch_band[channel])
              >= first && tic_sample_of(ch_tic_count[channel], ch_band[channel]) <= last;
          note_progress(channel, last);
          if (latched) begin
            latch_send_t send;
            send.due = ch_dispatch[channel] +
                $urandom_range(int'(core_cycle - ch_dispatch[channel]) + 30, 1);
            send.data = latch_record(channel, ch_tic_count[channel]);
            latch_queue.push_back(send);
          end
          rv_q <= 1'b1;
          rc_q <= CHANNEL_W'(channel);
          rl_q <= latched;
          rn_q <= INDEX_W'(last + 1);
          ch_next[channel] = last + 1;
          ch_held[channel] = 1'b0;
          resolve_now = 1'b1;
          resolved = channel;
        end
      end

      // One stop a cycle, never of a channel an engine holds
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!stop_now && ch_stop_wanted[channel] && !ch_held[channel] && channel != resolved) begin
          note_stop(channel);
          ch_active[channel]      = 1'b0;
          ch_stop_wanted[channel] = 1'b0;
          last_channel_change     = core_cycle;
          sv_q <= 1'b1;
          sc_q <= CHANNEL_W'(channel);
          sn_q <= INDEX_W'(ch_next[channel]);
          stop_now = 1'b1;
          stopped  = channel;
        end
      end

      // Dispatch, with the TIC the unit names for the channel
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!engines_paused && ch_active[channel] && !ch_held[channel] &&
            !ch_stop_wanted[channel] && channel != resolved && channel_complete(
                channel
            )) begin
          ch_held[channel]      = 1'b1;
          ch_dispatch[channel]  = core_cycle;
          ch_release[channel]   = core_cycle + $urandom_range(hold_max, hold_min);
          ch_tic_valid[channel] = 1'b0;
          // The scheduler gives the pending TIC whose sample is in the block
          for (int slot = 0; slot < TIC_SLOTS; slot++) begin
            if (tic.slot_valid[slot] && tic.pending[slot][channel] && block_of(
                    tic_sample_of(tic.slot_count[slot], ch_band[channel])
                ) == block_of(
                    ch_next[channel]
                )) begin
              ch_tic_valid[channel] = 1'b1;
              ch_tic_count[channel] = tic.slot_count[slot];
            end
          end
        end
      end
    end

    if (!resolve_now) begin
      rv_q <= 1'b0;
    end
    if (!stop_now) begin
      sv_q <= 1'b0;
    end

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint newest;
      newest = newest_block(ch_band[channel]);
      active_vector[channel] <= ch_active[channel];
      band_vector[channel] <= 2'(ch_band[channel]);
      ahead_vector[channel] <= ch_active[channel] && !ch_held[channel] && !(newest >= 0 && block_of(
          ch_next[channel]
      ) <= newest);
    end
  end

  assign tic.active          = active_vector;
  assign tic.ahead           = ahead_vector;
  assign tic.band            = band_vector;
  assign tic.resolve_valid   = rv_q;
  assign tic.resolve_channel = rc_q;
  assign tic.resolve_latched = rl_q;
  assign tic.resolve_next    = rn_q;
  assign tic.stop_valid      = sv_q;
  assign tic.stop_channel    = sc_q;
  assign tic.stop_next       = sn_q;

  // Latch records, in the order they fall due
  logic    latch_valid_q = 1'b0;
  record_t latch_data_q = '0;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      latch_valid_q <= 1'b0;
      latch_queue.delete();
    end else if (latch_valid_q && latches.ready) begin
      latch_valid_q <= 1'b0;
    end else if (!latch_valid_q && latch_queue.size() != 0) begin
      int pick;
      pick = -1;
      foreach (latch_queue[index]) begin
        if (pick < 0 && latch_queue[index].due <= core_cycle) pick = index;
      end
      if (pick >= 0) begin
        latch_valid_q <= 1'b1;
        latch_data_q  <= latch_queue[pick].data;
        latch_queue.delete(pick);
      end
    end
  end

  assign latches.valid = latch_valid_q;
  assign latches.data  = latch_data_q;

  task automatic start_channel(input int channel, input int band, input longint start);
    wait_quiet();
    @(posedge core_clk);
    ch_active[channel]      = 1'b1;
    ch_band[channel]        = band;
    ch_start[channel]       = start;
    ch_next[channel]        = start;
    ch_held[channel]        = 1'b0;
    ch_stop_wanted[channel] = 1'b0;
    last_channel_change     = core_cycle;
  endtask

  task automatic stop_channel(input int channel);
    wait_quiet();
    @(posedge core_clk);
    ch_stop_wanted[channel] = 1'b1;
    wait (!ch_stop_wanted[channel]);
  endtask

  task automatic wait_quiet();
    while (core_cycle < quiet_until) @(posedge core_clk);
  endtask

  // ==========================================================================
  // TIC model
  // ==========================================================================

  // The count a TIC is expected at, or a range for TIC_NOW, whose newest
  // count is known only to a sample or two
  bit          model_armed = 1'b0;
  logic [63:0] model_arm_count = '0;
  bit          model_previous_valid = 1'b0;
  logic [63:0] model_previous = '0;
  int          model_number = 0;
  bit          expect_now = 1'b0;
  logic [63:0] now_low = '0;
  logic [63:0] now_high = '0;
  bit          expect_refusal = 1'b0;
  int          now_burst = 0;
  int          tics_set = 0;
  int          refusals_seen = 0;

  function automatic logic [63:0] ceil8(input logic [63:0] value);
    return (value + 64'd7) & ~64'd7;
  endfunction

  function automatic logic [63:0] max64(input logic [63:0] a, input logic [63:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [63:0] period_step();
    return max64(ceil8(64'(cfg.tic_period)), 64'(TIC_SPACING));
  endfunction

  function automatic logic [63:0] due_count();
    return model_previous_valid ? max64(model_arm_count, model_previous + TIC_SPACING) :
        model_arm_count;
  endfunction

  // A new slot is a TIC set: its count is checked against the rules, and
  // the pending set is worked out from the channels
  logic [TIC_SLOTS-1:0] slot_seen_q = '0;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      slot_seen_q <= '0;
    end else begin
      for (int slot = 0; slot < TIC_SLOTS; slot++) begin
        if (tic.slot_valid[slot] && !slot_seen_q[slot]) begin
          tic_set_seen(tic.slot_count[slot]);
        end
      end
      slot_seen_q <= tic.slot_valid;
    end
  end

  function automatic void tic_set_seen(input logic [63:0] count);
    tic_t entry;
    logic [63:0] floor_count;
    floor_count = model_previous_valid ? model_previous + TIC_SPACING : '0;

    if (expect_now || now_burst > 0) begin
      // The newest count at the set is not above the one seen now
      now_high = ceil8(tb_latest + 64);
      if (count < max64(now_low, floor_count) || count > max64(now_high, floor_count)) begin
        fail($sformatf(
             "TIC_NOW set at %0d, expected %0d to %0d",
             count,
             max64(
                 now_low, floor_count
             ),
             max64(
                 now_high, floor_count
             )
             ));
      end
      if (expect_now) begin
        expect_now = 1'b0;
      end else begin
        now_burst--;
      end
    end else if (model_armed) begin
      logic [63:0] due;
      due = due_count();
      if (due >= tb_latest + 64 + 8) begin
        fail($sformatf(
             "armed TIC set at newest %0d, before its due count %0d less 64", tb_latest, due));
      end
      if (due + 16 >= ceil8(
              tb_latest + 64
          ) && count != ceil8(
              max64(due, tb_latest + 64 - 2)
          ) && count != ceil8(
              max64(due, tb_latest + 64)
          )) begin
        fail($sformatf("armed TIC set at %0d, expected %0d", count, due));
      end
      if (cfg.tic_periodic) begin
        model_arm_count = count + period_step();
      end else begin
        model_armed = 1'b0;
      end
    end else begin
      fail($sformatf("TIC set at %0d with none requested", count));
    end

    if (count[2:0] != '0) fail($sformatf("TIC count %0d is not a multiple of 8", count));
    if (model_previous_valid && count < model_previous + TIC_SPACING) begin
      fail($sformatf("TIC %0d closer than the spacing to %0d", count, model_previous));
    end
    if (core_cycle < last_channel_change + 64) begin
      fail("TIC set within 64 cycles of a channel start or stop, where the outcome is free");
    end

    model_previous_valid = 1'b1;
    model_previous = count;
    model_number++;
    tics_set++;

    entry.count = count;
    entry.number = model_number;
    entry.written = 0;
    entry.missed = 1'b0;
    entry.aborted = 1'b0;
    entry.set_cycle = core_cycle;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      entry.pending[channel] = ch_active[channel] &&
          ch_start[channel] <= tic_sample_of(count, ch_band[channel]);
      entry.outcome[channel] = OUTCOME_NONE;
      entry.recorded[channel] = 1'b0;
      entry.sent[channel] = '0;
    end
    tics.push_back(entry);
    if (status.tic_number != 8'(model_number - 1) && status.tic_number != 8'(model_number)) begin
      fail($sformatf("TIC_STATUS.NUMBER %0d, expected %0d", status.tic_number, model_number));
    end
  endfunction

  // Requests, each followed by a quiet window for the channels
  task automatic request_now();
    wait_quiet();
    quiet_until = core_cycle + 2 * QUIET_CYCLES;
    @(posedge core_clk);
    now_low = ceil8(tb_latest + 64 - 2);
    expect_now = !expect_refusal;
    command.tic_now <= 1'b1;
    @(posedge core_clk);
    command.tic_now <= 1'b0;
    core_cycles(16 + QUIET_CYCLES);
    if (expect_now) fail("TIC_NOW not set");
    expect_now = 1'b0;
  endtask

  task automatic request_arm(input logic [63:0] count);
    wait_quiet();
    @(posedge core_clk);
    cfg.tic_next    <= count;
    command.tic_arm <= 1'b1;
    @(posedge core_clk);
    command.tic_arm <= 1'b0;
    model_armed     = 1'b1;
    model_arm_count = ceil8(count);
  endtask

  // An armed TIC due with both slots busy is refused, and a periodic series
  // moves on by one period
  longint        due_seen_cycle = -1;
  logic   [63:0] due_seen_count = '0;

  always @(posedge core_clk) begin
    if (!core_rst_n || !model_armed || !tb_open) begin
      due_seen_cycle = -1;
    end else if (due_seen_cycle < 0 || due_seen_count != due_count()) begin
      if (tb_latest + 64 >= due_count()) begin
        due_seen_cycle = core_cycle;
        due_seen_count = due_count();
      end else begin
        due_seen_cycle = -1;
      end
    end else if (core_cycle == due_seen_cycle + 24) begin
      if (status.tic_pending != 2) begin
        fail($sformatf("armed TIC due at %0d neither set nor refused", due_seen_count));
      end else if (!status.tic_refused) begin
        fail($sformatf("armed TIC due at %0d with two pending, REFUSED clear", due_seen_count));
      end
      refusals_seen++;
      if (cfg.tic_periodic) begin
        model_arm_count = due_seen_count + period_step();
      end else begin
        model_armed = 1'b0;
      end
      due_seen_cycle = -1;
    end
  end

  // Keeps channel changes away from the cycle an armed TIC falls due
  always @(posedge core_clk) begin
    if (model_armed && tb_open) begin
      logic [63:0] due;
      due = due_count();
      if (tb_latest + 64 + 24 >= due && tb_latest + 64 <= due + 8) begin
        quiet_until = core_cycle + QUIET_CYCLES;
      end
    end
  end

  // ==========================================================================
  // Record checks
  // ==========================================================================

  // Expected records, built from the bit positions of the specification
  function automatic record_t spec_not_latched(input int band, input int channel, input int number,
                                               input logic [63:0] count);
    record_t record;
    record = '0;
    record[3:0] = 4'd4;
    record[5:4] = 2'(band);
    record[12:6] = 7'(channel);
    record[23:16] = 8'(number);
    record[24] = 1'b1;
    record[95:32] = count;
    return record;
  endfunction

  function automatic record_t spec_done(input int number, input logic [63:0] count,
                                        input bit stopped, input bit aborted, input int written);
    record_t record;
    record = '0;
    record[3:0] = 4'd5;
    record[23:16] = 8'(number);
    record[95:32] = count;
    record[96] = stopped;
    record[97] = aborted;
    record[111:104] = 8'(written);
    return record;
  endfunction

  function automatic record_t spec_event(input int number, input logic [63:0] count);
    record_t record;
    record = '0;
    record[3:0] = 4'd6;
    record[23:16] = 8'(number);
    record[95:32] = count;
    return record;
  endfunction

  function automatic record_t spec_pps(input int number, input logic [63:0] count,
                                       input logic [31:0] qerr);
    record_t record;
    record = '0;
    record[3:0] = 4'd7;
    record[23:16] = 8'(number);
    record[95:32] = count;
    record[127:96] = qerr;
    return record;
  endfunction

  function automatic record_t spec_timebase(input int restarts, input logic [63:0] first_count);
    record_t record;
    record = '0;
    record[3:0] = 4'd11;
    record[23:16] = 8'(restarts);
    record[95:32] = first_count;
    return record;
  endfunction

  tag_t   expected_events             [$];
  int     event_number_model = 0;
  bit     events_may_drop = 1'b0;
  longint events_checked = 0;
  longint events_missing = 0;

  bit     pps_check = 1'b1;
  edge_t  expected_edges              [$];
  longint edges_checked = 0;
  bit     pps_records_may_drop = 1'b0;

  bit     timebase_record_due = 1'b0;
  longint timebase_records = 0;
  longint records_seen = 0;

  function automatic int find_tic(input logic [63:0] count);
    foreach (tics[index]) begin
      if (tics[index].count == count) return index;
    end
    return -1;
  endfunction

  function automatic void check_latch(input record_t record);
    int index;
    int channel;
    channel = int'(record[12:6]);
    index   = find_tic(record[95:32]);
    if (index < 0) begin
      fail($sformatf("latch record for unknown TIC %0d", record[95:32]));
      return;
    end
    if (record[23:16] != 8'(tics[index].number)) begin
      fail($sformatf("latch record of TIC %0d carries number %0d", tics[index].number, record[23:16]
           ));
    end
    if (channel >= NUM_CHANNELS || !tics[index].pending[channel]) begin
      fail($sformatf(
           "latch record of channel %0d, not pending on TIC %0d", channel, tics[index].number));
      return;
    end
    if (tics[index].recorded[channel]) begin
      fail($sformatf("second latch record of channel %0d for TIC %0d", channel, tics[index].number
           ));
    end
    tics[index].recorded[channel] = 1'b1;
    tics[index].written++;
    if (record[24]) begin
      record_t expected;
      expected = spec_not_latched(ch_band[channel], channel, tics[index].number, tics[index].count);
      if (tics[index].outcome[channel] != OUTCOME_MISSED) begin
        fail($sformatf(
             "'not latched' from channel %0d, which reached TIC %0d", channel, tics[index].number));
      end
      if (record != expected)
        fail($sformatf("'not latched' record of channel %0d differs", channel));
      missed_checked++;
    end else begin
      if (tics[index].outcome[channel] != OUTCOME_LATCH) begin
        fail($sformatf(
             "latch from channel %0d, which stopped before TIC %0d", channel, tics[index].number));
      end
      tics[index].sent[channel] = record;
      latches_checked++;
    end
  endfunction

  // The record of a latch must be the one the engine sent, with the number
  record_t sent_latches[$];

  always @(posedge core_clk) begin
    if (latches.valid && latches.ready) begin
      sent_latches.push_back(latches.data);
    end
  end

  function automatic void match_sent(input record_t record);
    record_t expected;
    foreach (sent_latches[index]) begin
      expected = sent_latches[index];
      expected[23:16] = record[23:16];
      if (expected == record) begin
        sent_latches.delete(index);
        return;
      end
    end
    fail($sformatf("latch record of channel %0d does not match what the engine sent", record[12:6]
         ));
  endfunction

  function automatic void check_done(input record_t record);
    record_t expected;
    if (tics.size() == 0) begin
      fail($sformatf("completion of TIC %0d with none open", record[95:32]));
      return;
    end
    if (record[95:32] != tics[0].count) begin
      fail($sformatf(
           "completion of TIC at %0d, expected the oldest at %0d", record[95:32], tics[0].count));
      void'(tics.pop_front());
      return;
    end
    if (!tics[0].aborted) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (tics[0].pending[channel] && !tics[0].recorded[channel]) begin
          fail($sformatf(
               "TIC %0d completed without a record of channel %0d (outcome %s)",
               tics[0].number,
               channel,
               tics[0].outcome[channel].name()
               ));
        end
      end
    end
    expected =
        spec_done(tics[0].number, tics[0].count, tics[0].missed, tics[0].aborted, tics[0].written);
    if (record != expected) begin
      fail($sformatf(
           "completion of TIC %0d: flags %b written %0d, expected %b and %0d",
           tics[0].number,
           record[97:96],
           record[111:104],
           {
             tics[0].aborted, tics[0].missed
           },
           tics[0].written
           ));
    end
    void'(tics.pop_front());
    tics_completed++;
  endfunction

  function automatic void check_event(input record_t record);
    tag_t expected;
    forever begin
      if (expected_events.size() == 0) begin
        fail($sformatf("event record %0d at count %0d not expected", record[23:16], record[95:32]));
        return;
      end
      expected = expected_events.pop_front();
      if (8'(expected.number) == record[23:16]) break;
      if (!events_may_drop) begin
        fail($sformatf("event %0d missing", expected.number));
      end
      events_missing++;
    end
    if (record != spec_event(expected.number, expected.count)) begin
      fail($sformatf(
           "event %0d tagged %0d, expected %0d", expected.number, record[95:32], expected.count));
    end
    events_checked++;
  endfunction

  longint pps_unchecked = 0;

  function automatic void check_pps(input record_t record);
    edge_t expected;
    if (!pps_check) begin
      pps_unchecked++;
      return;
    end
    forever begin
      if (expected_edges.size() == 0) begin
        fail($sformatf("PPS record %0d at count %0d not expected", record[23:16], record[95:32]));
        return;
      end
      expected = expected_edges.pop_front();
      if (8'(expected.number) == record[23:16]) break;
      if (!pps_records_may_drop) fail($sformatf("PPS record %0d missing", expected.number));
    end
    if (record != spec_pps(expected.number, expected.count, expected.qerr)) begin
      fail($sformatf(
           "PPS record %0d: count %0d qerr %h, expected %0d and %h",
           expected.number,
           record[95:32],
           record[127:96],
           expected.count,
           expected.qerr
           ));
    end
    edges_checked++;
  endfunction

  logic [63:0] expected_first = '0;

  always @(posedge core_clk) begin
    if (core_rst_n && records.valid && records.ready) begin
      record_t record;
      record = records.data;
      records_seen++;
      ring_log.push_back(record);
      case (record[3:0])
        REC_TIC_LATCH: begin
          check_latch(record);
          if (!record[24]) match_sent(record);
        end
        REC_TIC_DONE: check_done(record);
        REC_EVENT: check_event(record);
        REC_PPS: check_pps(record);
        REC_TIMEBASE: begin
          if (!timebase_record_due) fail("timebase record not expected");
          foreach (tics[index]) begin
            if (tics[index].aborted) fail("timebase record before an aborted completion");
          end
          if (record != spec_timebase(int'(tb_restarts), expected_first)) begin
            fail("timebase record differs");
          end
          timebase_record_due = 1'b0;
          timebase_records++;
        end
        default: fail($sformatf("record of kind %0d", record[3:0]));
      endcase
    end
  end

  // Interrupt pulses follow the records handed over
  bit handed_q = 1'b0;
  record_t handed_data_q;

  always @(posedge core_clk) begin
    handed_q      <= core_rst_n && records.valid && records.ready;
    handed_data_q <= records.data;
    if (core_rst_n && handed_q) begin
      if (tic_done != (handed_data_q[3:0] == REC_TIC_DONE)) fail("TIC_DONE pulse wrong");
      if (event_tag != (handed_data_q[3:0] == REC_EVENT)) fail("EVENT pulse wrong");
      if (pps_edge != (handed_data_q[3:0] == REC_PPS)) fail("PPS pulse wrong");
    end else if (core_rst_n && (tic_done || event_tag || pps_edge)) begin
      fail("interrupt pulse without a record");
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  bit adc_enable_model = 1'b0;

  // A rising edge placed offset_ps after an ADC edge is tagged with the
  // count of the next ADC edge
  task automatic raise_event(input int offset_ps, input int high_edges, input int low_edges);
    @(posedge adc_clk);
    #(offset_ps);
    if (adc_enable_model && adc_count_valid) begin
      event_number_model++;
      expected_events.push_back('{number: event_number_model, count: adc_count + 1});
    end
    event_in = 1'b1;
    repeat (high_edges) @(posedge adc_clk);
    #($urandom_range(ADC_PERIOD_PS - EVENT_GUARD_PS, EVENT_GUARD_PS));
    event_in = 1'b0;
    repeat (low_edges) @(posedge adc_clk);
  endtask

  task automatic set_event_enable(input bit enable);
    @(posedge core_clk);
    cfg.event_enable <= enable;
    adc_cycles(6);
    adc_enable_model = enable;
  endtask

  // ==========================================================================
  // PPS
  // ==========================================================================

  // Ideal time of the next edge as whole counts and a fraction
  bit                 pps_model_armed = 1'b0;
  bit                 pps_model_enable = 1'b0;
  logic        [63:0] pps_whole = '0;
  logic        [31:0] pps_fraction_now = '0;
  logic        [63:0] pps_period_whole = 64'(PPS_PERIOD_MIN);
  logic        [31:0] pps_period_fraction = '0;
  longint             pps_width = 1;
  longint             pps_pulse_width = 1;
  longint             pps_last_edge = -1;
  int                 pps_number = 0;
  logic signed [63:0] pps_step_after = '0;
  longint             qerr_checks = 0;

  function automatic logic [63:0] pps_edge_count();
    return pps_whole + 64'(pps_fraction_now != '0);
  endfunction

  logic pps_out_previous = 1'b0;

  always @(posedge adc_clk) begin
    #1;
    // While unchecked, edges are counted from the port so numbering goes on
    if (adc_rst_n && !pps_check && pps_out && !pps_out_previous) begin
      pps_number++;
    end
    pps_out_previous = pps_out;
    if (adc_rst_n && adc_count_valid && pps_check) begin
      logic [63:0] count;
      count = adc_count;
      if (pps_model_armed && count == pps_edge_count()) begin
        if (pps_model_enable) begin
          pps_number++;
          pps_last_edge   = longint'(count);
          pps_pulse_width = pps_width;
          expected_edges.push_back('{number: pps_number, count: count, qerr: -pps_fraction_now});
        end
        {pps_whole, pps_fraction_now} = {pps_whole, pps_fraction_now} +
            {pps_period_whole, pps_period_fraction};
        pps_whole = pps_whole + pps_step_after;
        pps_step_after = '0;
      end
      if (pps_out != (pps_model_enable && pps_last_edge >= 0 && longint'(count) >= pps_last_edge &&
                      longint'(count) < pps_last_edge + pps_pulse_width)) begin
        fail($sformatf(
             "pps_out %b at count %0d, last edge %0d, width %0d",
             pps_out,
             count,
             pps_last_edge,
             pps_pulse_width
             ));
      end
      // Steps never make an edge skip here, so the error stays valid
      // between edges
      if (pps_model_armed && pps_model_enable && pps_last_edge >= 0 && !pps_skipping &&
          !pps_qerr_valid) begin
        fail($sformatf("pps_qerr_valid low at count %0d between edges", count));
      end
      if (pps_model_armed && pps_model_enable && !pps_skipping && pps_edge_count() > count &&
          pps_edge_count() - count <= 64'(PPS_MARGIN)) begin
        qerr_checks++;
        if (!pps_qerr_valid || pps_qerr != -pps_fraction_now) begin
          fail($sformatf(
               "qerr %h valid %b at count %0d, expected %h before the edge at %0d",
               pps_qerr,
               pps_qerr_valid,
               count,
               -pps_fraction_now,
               pps_edge_count()
               ));
        end
      end
    end
  end

  task automatic pps_settings(input bit enable, input logic [31:0] period,
                              input logic [31:0] fraction, input logic [31:0] width);
    @(posedge core_clk);
    cfg.pps_enable   <= enable;
    cfg.pps_period   <= period;
    cfg.pps_fraction <= fraction;
    cfg.pps_width    <= width;
  endtask

  // Settings must have reached the ADC side before the arm is sent. An
  // earlier schedule may still run until the arm lands, so the port is
  // only counted until then.
  task automatic pps_arm(input logic [63:0] start);
    pps_check = 1'b0;
    adc_cycles(2 * SETTINGS_BOUND);
    @(posedge core_clk);
    cfg.pps_start   <= start;
    command.pps_arm <= 1'b1;
    @(posedge core_clk);
    command.pps_arm <= 1'b0;
    wait_count_before(start - 20);
    pps_model_armed = 1'b1;
    pps_model_enable = cfg.pps_enable;
    pps_whole = start;
    pps_fraction_now = '0;
    pps_period_whole    = (cfg.pps_period < PPS_PERIOD_MIN) ? 64'(PPS_PERIOD_MIN) : 64'(cfg.pps_period);
    pps_period_fraction = cfg.pps_fraction;
    pps_width = (cfg.pps_width == 0) ? 1 : longint'(cfg.pps_width);
    pps_step_after = '0;
    pps_last_edge = -1;
    expected_edges.delete();
    if (pps_out) fail("pulse of an earlier schedule still high at the new start");
    pps_check = 1'b1;
  endtask

  task automatic wait_count_before(input logic [63:0] count);
    while (adc_count < count) @(posedge adc_clk);
  endtask

  // A step written at least 48 counts before the next edge moves it, one
  // written in the last 8 counts moves the edges after it
  task automatic pps_step(input logic signed [31:0] step, input bit near_edge);
    logic [63:0] edge_count;
    @(posedge adc_clk);
    edge_count = pps_edge_count();
    if (near_edge) begin
      while (pps_edge_count() - adc_count > 6 || pps_edge_count() <= adc_count) @(posedge adc_clk);
    end else begin
      while (pps_edge_count() - adc_count < 64) @(posedge adc_clk);
    end
    #(ADC_PERIOD_PS / 4);
    @(posedge core_clk);
    command.pps_step       <= 1'b1;
    command.pps_step_value <= step;
    @(posedge core_clk);
    command.pps_step <= 1'b0;
    if (near_edge) begin
      pps_step_after = pps_step_after + 64'(step);
    end else begin
      pps_whole = pps_whole + 64'(step);
    end
  endtask

  // A step far back in time puts the next edges behind the count, and they
  // are skipped. The step is chosen so that no edge of the new schedule falls
  // near the count at its arrival, which is known to 16 counts only.
  bit pps_skipping = 1'b0;

  task automatic pps_skip_step();
    logic [63:0] written;
    logic [95:0] ideal;
    logic signed [31:0] step;
    bit found;
    while (pps_edge_count() - adc_count < 200) @(posedge adc_clk);
    written = adc_count;
    step = -32'sd3000;
    found = 1'b0;
    while (!found) begin
      ideal = {pps_whole + 64'(step), pps_fraction_now};
      while (ideal[95:32] + 64'(ideal[31:0] != 0) < written + 8) begin
        ideal = ideal + {pps_period_whole, pps_period_fraction};
      end
      if (ideal[95:32] + 64'(ideal[31:0] != 0) >= written + 40) begin
        found = 1'b1;
      end else begin
        step = step - 32'sd50;
      end
    end
    pps_skipping = 1'b1;
    @(posedge core_clk);
    command.pps_step       <= 1'b1;
    command.pps_step_value <= step;
    @(posedge core_clk);
    command.pps_step <= 1'b0;
    {pps_whole, pps_fraction_now} = ideal;
    wait_count_before(pps_edge_count());
    pps_skipping = 1'b0;
  endtask

  // ==========================================================================
  // Resets and restarts
  // ==========================================================================

  task automatic open_timebase();
    @(posedge core_clk);
    tb_open <= 1'b0;
    core_cycles(4);
    @(posedge core_clk);
    tb_first <= sampled_q;
    expected_first = sampled_q;
    tb_restarts <= tb_restarts + 1'b1;
    tb_restart  <= 1'b1;
    tb_open     <= 1'b1;
    timebase_record_due = 1'b1;
    // Every TIC still open is aborted, and every channel stopped
    foreach (tics[index]) begin
      tics[index].aborted = 1'b1;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (ch_active[channel]) begin
        ch_active[channel] = 1'b0;
      end
    end
    if (model_armed && cfg.tic_periodic) begin
      model_arm_count = sampled_q;
    end
    model_previous_valid = 1'b0;
    @(posedge core_clk);
    tb_restart <= 1'b0;
    core_cycles(8);
  endtask

  task automatic reset_core(input int cycles);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    tb_open    <= 1'b0;
    core_cycles(cycles);
    @(posedge core_clk);
    core_rst_n <= 1'b1;
    // The core forgets every TIC and record in flight
    tics.delete();
    sent_latches.delete();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      ch_active[channel] = 1'b0;
      ch_stop_wanted[channel] = 1'b0;
    end
    model_armed          = 1'b0;
    model_previous_valid = 1'b0;
    model_number         = 0;
    expect_now           = 1'b0;
    timebase_record_due  = 1'b0;
    tb_restarts <= '0;
  endtask

  task automatic reset_adc(input int cycles);
    @(posedge adc_clk);
    #(ADC_PERIOD_PS / 3);
    adc_rst_n = 1'b0;
    adc_cycles(cycles);
    #(ADC_PERIOD_PS / 3);
    adc_rst_n = 1'b1;
    event_number_model = 0;
    pps_model_armed = 1'b0;
    pps_last_edge = -1;
    pps_number = 0;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic power_up();
    cfg = '0;
    command = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      ch_active[channel] = 1'b0;
      ch_band[channel] = 0;
      ch_start[channel] = 0;
      ch_next[channel] = 0;
      ch_held[channel] = 1'b0;
      ch_stop_wanted[channel] = 1'b0;
      ch_tic_valid[channel] = 1'b0;
    end
    core_cycles(3);
    #(ADC_PERIOD_PS / 3);
    adc_rst_n = 1'b1;
    @(posedge core_clk);
    core_rst_n <= 1'b1;
    core_cycles(10);
    open_timebase();
    core_cycles(200);
  endtask

  // Events at many phases of the ADC clock, with a busy ring
  task automatic run_events();
    set_event_enable(1'b1);
    for (int index = 0; index < 150; index++) begin
      raise_event($urandom_range(ADC_PERIOD_PS - EVENT_GUARD_PS, EVENT_GUARD_PS), $urandom_range(
                  4, 2), $urandom_range(6, 2));
    end
    adc_cycles(64);
    if (expected_events.size() != 0)
      fail($sformatf("%0d events not recorded", expected_events.size()));
    if (status.events_dropped != 0) fail($sformatf("%0d events dropped", status.events_dropped));
  endtask

  // A burst while the ring is held fills the FIFO, and the rest are counted
  task automatic run_event_burst();
    int burst;
    int delivered_before;
    burst = 24;
    set_event_enable(1'b1);
    events_may_drop = 1'b1;
    ring_stall = 1'b1;
    core_cycles(8);
    delivered_before = int'(events_checked);
    for (int index = 0; index < burst; index++) begin
      raise_event($urandom_range(ADC_PERIOD_PS - EVENT_GUARD_PS, EVENT_GUARD_PS), 2, 2);
    end
    adc_cycles(DROPS_BOUND);
    if (status.events_dropped == 0) fail("a burst into a held ring dropped nothing");
    ring_stall = 1'b0;
    adc_cycles(64);
    if (expected_events.size() != 0) begin
      events_missing += expected_events.size();
      expected_events.delete();
    end
    if (longint'(status.events_dropped) != events_missing) begin
      fail($sformatf(
           "EVENT_STATUS counts %0d dropped, %0d numbers missing",
           status.events_dropped,
           events_missing
           ));
    end
    if (events_checked - delivered_before < 8) begin
      fail($sformatf("only %0d of the burst delivered", events_checked - delivered_before));
    end
    events_may_drop = 1'b0;
    // Normal tagging resumes
    for (int index = 0; index < 10; index++) begin
      raise_event($urandom_range(ADC_PERIOD_PS - EVENT_GUARD_PS, EVENT_GUARD_PS), 2, 3);
    end
    adc_cycles(64);
    if (expected_events.size() != 0) fail("events after the burst not recorded");
  endtask

  // Many edges with a fractional period, a step either side of an edge, a
  // period change and a width change
  task automatic run_pps();
    logic [63:0] start;
    pps_settings(1'b1, 32'd700, 32'h9E37_79B9, 32'd5);
    start = adc_count + 64'd300;
    pps_arm(start);
    repeat (30) begin
      wait_count_before(pps_edge_count() + 1);
    end
    pps_step(32'sd37, 1'b0);
    wait_count_before(pps_edge_count() + 1);
    pps_step(-32'sd123, 1'b0);
    wait_count_before(pps_edge_count() + 1);
    pps_step(32'sd9, 1'b1);
    repeat (2) wait_count_before(pps_edge_count() + 1);
    pps_skip_step();
    repeat (3) wait_count_before(pps_edge_count() + 1);

    // Period and width, written right after an edge
    wait_count_before(pps_edge_count() + 2);
    pps_settings(1'b1, 32'd64, 32'hFFFF_FFFF, 32'd100);
    adc_cycles(1);
    pps_period_whole    = 64'd64;
    pps_period_fraction = 32'hFFFF_FFFF;
    pps_width           = 100;
    repeat (20) wait_count_before(pps_edge_count() + 1);

    // A period below the minimum acts as the minimum
    wait_count_before(pps_edge_count() + 2);
    pps_settings(1'b1, 32'd3, 32'h8000_0000, 32'd0);
    adc_cycles(1);
    pps_period_whole    = 64'(PPS_PERIOD_MIN);
    pps_period_fraction = 32'h8000_0000;
    pps_width           = 1;
    repeat (40) wait_count_before(pps_edge_count() + 1);
    adc_cycles(8);
    if (expected_edges.size() != 0)
      fail($sformatf("%0d PPS records missing", expected_edges.size()));
    pps_disable();
  endtask

  // A step written among settings writes. The step is written about 48 counts
  // before the next edge and must move it. Settings writes just before and
  // after it, and every 35 core cycles after that, keep a settings transfer
  // always waiting, because a crossing takes longer. They go on until
  // about 18 counts before the edge. The settings therefore also reach the ADC
  // side before the edge, and a step that waits for them comes too late.
  task automatic run_pps_step_behind_settings();
    logic [63:0] start;
    pps_settings(1'b1, 32'd400, 32'h1234_5678, 32'd5);
    start = adc_count + 64'd300;
    pps_arm(start);
    repeat (2) wait_count_before(pps_edge_count() + 1);
    for (int round = 0; round < 4; round++) begin
      logic signed [31:0] step;
      step = (round % 2 == 0) ? 32'sd5 : 32'sd3;
      while (pps_edge_count() - adc_count > 50) @(posedge adc_clk);
      @(posedge core_clk);
      cfg.pps_period <= cfg.pps_period + 32'd2;
      core_cycles(5);
      cfg.pps_fraction <= cfg.pps_fraction + 32'h0101_0101;
      core_cycles(5);
      command.pps_step       <= 1'b1;
      command.pps_step_value <= step;
      @(posedge core_clk);
      command.pps_step <= 1'b0;
      pps_whole = pps_whole + 64'(step);
      for (int write = 0; write < 7; write++) begin
        core_cycles(write == 0 ? 4 : 35);
        case (write % 3)
          0: cfg.pps_width <= cfg.pps_width + 32'd1;
          1: cfg.pps_fraction <= cfg.pps_fraction + 32'h0101_0101;
          default: cfg.pps_period <= cfg.pps_period + 32'd2;
        endcase
      end
      @(posedge core_clk);
      pps_period_whole    = 64'(cfg.pps_period);
      pps_period_fraction = cfg.pps_fraction;
      pps_width           = longint'(cfg.pps_width);
      if (pps_edge_count() - adc_count < 17 + 64'(step)) begin
        fail($sformatf("writes of round %0d ran too close to the edge", round));
      end
      repeat (2) wait_count_before(pps_edge_count() + 1);
    end
    adc_cycles(8);
    if (expected_edges.size() != 0)
      fail($sformatf("%0d PPS records missing", expected_edges.size()));
    pps_disable();
  endtask

  // Clearing ENABLE stops the pulses and records while the schedule runs on
  task automatic pps_disable();
    pps_check = 1'b0;
    pps_settings(1'b0, cfg.pps_period, cfg.pps_fraction, cfg.pps_width);
    adc_cycles(SETTINGS_BOUND + 2);
    if (pps_out || pps_qerr_valid) fail("PPS still running with ENABLE clear");
    core_cycles(64);
    expected_edges.delete();
    pps_model_armed = 1'b0;
    pps_last_edge = -1;
    pps_check = 1'b1;
  endtask

  // Rounding of armed TICs, TIC_NOW, the spacing, and completion with no
  // channel pending
  task automatic run_tic_rounding();
    logic [63:0] base;
    base = tb_latest + 64'd3000;
    request_arm(base + 64'd5);
    wait_tics_done(1);
    request_arm(tb_latest + 64'd1000);
    wait_tics_done(2);
    request_now();
    wait_tics_done(3);
    // An armed count in the past
    request_arm(tb_latest - 64'd100);
    wait_tics_done(4);
    // Back to back, moved by the spacing
    request_now();
    request_now();
    wait_tics_done(6);
    request_arm(tb_latest + 64'd200);
    wait_tics_done(7);
  endtask

  // Three TIC_NOW writes closer than the sequencer takes them. The first two
  // are set and the third is refused, whatever the spacing.
  task automatic run_tic_now_burst();
    int spacings[] = '{1, 2, 3, 5, 7, 9, 12, 13, 14, 16};
    int number_before;
    foreach (spacings[index]) begin
      wait_tics_done(int'(tics_completed) + tics.size());
      wait_quiet();
      quiet_until   = core_cycle + 2 * QUIET_CYCLES;
      number_before = int'(status.tic_number);
      @(posedge core_clk);
      now_low   = ceil8(tb_latest + 64 - 2);
      now_burst = 2;
      // Writes one cycle apart hold the request high, with no clear and set
      // in one time step, which one simulator resolved to the clear
      for (int write = 0; write < 3; write++) begin
        command.tic_now <= 1'b1;
        @(posedge core_clk);
        if (spacings[index] > 1 || write == 2) begin
          command.tic_now <= 1'b0;
          core_cycles(spacings[index] - 1);
        end
      end
      core_cycles(30);
      if (status.tic_pending != 2 || status.tic_number != 8'(number_before + 2)
          || !status.tic_refused || now_burst != 0) begin
        fail($sformatf(
             "TIC_NOW writes %0d cycles apart: PENDING %0d, NUMBER %0d from %0d, REFUSED %0b",
             spacings[index],
             status.tic_pending,
             status.tic_number,
             number_before,
             status.tic_refused
             ));
      end
      now_burst = 0;
      clear_refused();
    end
    wait_tics_done(int'(tics_completed) + tics.size());
  endtask

  // A second arm soon after the first replaces it, whatever the spacing
  task automatic run_tic_arm_replace();
    int spacings[] = '{1, 2, 3, 4, 1, 2, 3, 4};
    logic [63:0] first;
    logic [63:0] second;
    foreach (spacings[index]) begin
      wait_tics_done(int'(tics_completed) + tics.size());
      wait_quiet();
      if (index < 4) begin
        first  = tb_latest + 64'd12000;
        second = tb_latest + 64'd3000;
      end else begin
        first  = tb_latest + 64'd3000;
        second = tb_latest + 64'd12000;
      end
      @(posedge core_clk);
      cfg.tic_next    <= first;
      command.tic_arm <= 1'b1;
      @(posedge core_clk);
      command.tic_arm <= 1'b0;
      core_cycles(spacings[index] - 1);
      cfg.tic_next    <= second;
      command.tic_arm <= 1'b1;
      @(posedge core_clk);
      command.tic_arm <= 1'b0;
      model_armed     = 1'b1;
      model_arm_count = ceil8(second);
      wait_tics_done(int'(tics_completed) + 1);
      if (model_armed || status.tic_armed) begin
        fail($sformatf("arms %0d cycles apart: ARMED still set", spacings[index]));
      end
    end
    // Nothing more is set at the first count
    core_cycles(140_000);
  endtask

  task automatic wait_tic_count(input int count);
    longint deadline;
    deadline = core_cycle + 600_000;
    while (tics.size() < count && core_cycle < deadline) @(posedge core_clk);
    if (tics.size() < count) fail($sformatf("%0d TICs open, %0d expected", tics.size(), count));
  endtask

  task automatic wait_tics_done(input int count);
    longint deadline;
    deadline = core_cycle + 600_000;
    while (tics_completed < count && core_cycle < deadline) @(posedge core_clk);
    if (tics_completed < count)
      fail($sformatf("only %0d TICs completed, %0d expected", tics_completed, count));
  endtask

  // Channels started before, at and after their TIC samples, a stop before
  // the sample, two pending and a third refused
  task automatic run_tic_pending();
    logic [63:0] tic_count;
    longint sample_g1;
    longint sample_l1;
    longint sample_l5;

    // A TIC near the start of a G1 block, so it stays pending a long while
    tic_count = ((tb_latest >> 13) + 2) << 13;
    tic_count = tic_count + 64'd64;
    sample_l1 = tic_sample_of(tic_count, 0);
    sample_g1 = tic_sample_of(tic_count, 1);
    sample_l5 = tic_sample_of(tic_count, 2);

    start_channel(0, 0, longint'(tb_latest >> 2) - 100);
    start_channel(1, 1, longint'(tb_latest >> 3) - 50);
    start_channel(2, 2, longint'(tb_latest >> 1));
    start_channel(3, 0, sample_l1);
    start_channel(4, 1, sample_g1 - 1);
    start_channel(5, 2, sample_l5 + 1);
    start_channel(6, 1, sample_g1 + 3);
    start_channel(7, 0, sample_l1 + 5000);
    start_channel(8, 1, sample_g1 + 900);
    start_channel(9, 2, sample_l5 - 7);
    start_channel(10, 1, longint'(tb_latest >> 3));
    request_arm(tic_count);
    wait_tic_count(1);

    // The second TIC, then a third refused while both wait. The engines
    // pause so the first stays pending.
    engines_paused = 1'b1;
    core_cycles(QUIET_CYCLES);
    stop_channel(10);
    request_arm(tic_count + 64'(TIC_SPACING) + 64'd8);
    wait_tic_count(2);
    core_cycles(20);
    if (status.tic_pending != 2)
      fail($sformatf("PENDING %0d with two TICs open", status.tic_pending));
    expect_refusal = 1'b1;
    request_now();
    expect_refusal = 1'b0;
    if (!status.tic_refused) fail("third TIC not refused");
    clear_refused();
    core_cycles(2);
    if (status.tic_refused) fail("REFUSED not cleared");

    // A stop before the TIC samples of both
    stop_channel(1);
    engines_paused = 1'b0;
    wait_tics_done(int'(tics_completed) + 2);
    for (int channel = 0; channel < 11; channel++) begin
      if (ch_active[channel]) stop_channel(channel);
    end
  endtask

  // A periodic series, then refusals while the ring is held
  task automatic run_tic_periodic();
    int done_before;
    @(posedge core_clk);
    cfg.tic_period   <= 32'd9001;
    cfg.tic_periodic <= 1'b1;
    start_channel(0, 2, longint'(tb_latest >> 1));
    start_channel(1, 0, longint'(tb_latest >> 2));
    request_arm(tb_latest + 64'd500);
    done_before = int'(tics_completed);
    wait_tics_done(done_before + 4);

    // With the ring held, completions stay queued and later TICs are refused
    ring_stall = 1'b1;
    core_cycles(250_000);
    if (!status.tic_refused) fail("no periodic TIC refused with the ring held");
    if (refusals_seen == 0) fail("no refusal modelled with the ring held");
    ring_stall = 1'b0;
    clear_refused();
    @(posedge core_clk);
    cfg.tic_periodic <= 1'b0;
    core_cycles(10);
    // The armed TIC is the last of the series
    while (model_armed) @(posedge core_clk);
    wait_tics_done(int'(tics_completed) + tics.size());
    stop_channel(0);
    stop_channel(1);
  endtask

  // Resets of each domain alone, in the middle of traffic
  task automatic run_resets();
    int done_target;
    int core_reset_cycles;
    bit short_reset;

    short_reset = $value$plusargs("core_reset_cycles=%d", core_reset_cycles);
    if (!short_reset) core_reset_cycles = 41;
    set_event_enable(1'b1);
    pps_settings(1'b1, 32'd500, 32'h1234_5678, 32'd3);
    pps_arm(adc_count + 64'd200);
    start_channel(0, 0, longint'(tb_latest >> 2));
    request_arm(tb_latest + 64'd400);
    repeat (5) raise_event(5000, 2, 3);
    wait_tics_done(int'(tics_completed) + 1);

    // Core reset: the PPS runs on until the release, then stops
    request_arm(tb_latest + 64'd6000);
    repeat (3) raise_event(5000, 2, 3);
    adc_cycles(20);
    pps_check = 1'b0;
    pps_records_may_drop = 1'b1;
    events_may_drop = 1'b1;
    adc_enable_model = 1'b0;
    if (short_reset) begin
      // A record waits at the ring when the reset comes
      ring_stall = 1'b1;
      for (int cycle = 0; cycle < 2000 && !records.valid; cycle++) @(posedge core_clk);
      if (!records.valid) fail("no record waiting for the short core reset");
    end
    reset_core(core_reset_cycles - 1);
    ring_stall = 1'b0;
    adc_cycles(SETTINGS_BOUND + 4);
    if (pps_out || pps_qerr_valid) fail("PPS still running after a core reset");
    pps_model_armed = 1'b0;
    pps_last_edge   = -1;
    expected_edges.delete();
    expected_events.delete();
    pps_check = 1'b1;

    // An access in the first cycle after the release
    @(posedge core_clk);
    if (!records.valid && latches.ready !== 1'b1) fail("latch port not ready after reset");
    open_timebase();
    events_may_drop = 1'b0;
    pps_records_may_drop = 1'b0;
    set_event_enable(1'b1);
    repeat (5) raise_event(4000, 2, 3);
    pps_settings(1'b1, 32'd300, 32'h0000_0001, 32'd2);
    pps_arm(adc_count + 64'd200);
    repeat (5) wait_count_before(pps_edge_count() + 1);
    start_channel(2, 2, longint'(tb_latest >> 1));
    request_arm(tb_latest + 64'd300);
    wait_tics_done(int'(tics_completed) + 1);

    // ADC reset: the count, event numbers and PPS start over, and the open
    // TIC is aborted at the restart that follows
    request_arm(tb_latest + 64'd5000);
    wait_tic_count(1);
    done_target = int'(tics_completed) + 1;
    repeat (3) raise_event(6000, 2, 3);
    adc_cycles(16);
    pps_check = 1'b0;
    @(posedge core_clk);
    tb_open <= 1'b0;
    reset_adc(3);
    adc_cycles(2);
    if (pps_out || pps_qerr_valid) fail("PPS running after an ADC reset");
    expected_edges.delete();
    pps_check = 1'b1;
    adc_cycles(8);
    raise_event(3000, 2, 3);
    adc_cycles(SETTINGS_BOUND);
    open_timebase();
    ch_stop_wanted[2] = 1'b0;
    adc_cycles(DROPS_BOUND);
    if (status.events_dropped != 0 || status.pps_dropped != 0)
      fail("dropped counts kept over an ADC reset");
    wait_tics_done(done_target);
    pps_arm(adc_count + 64'd200);
    repeat (5) wait_count_before(pps_edge_count() + 1);
    request_arm(tb_latest + 64'd300);
    wait_tics_done(int'(tics_completed) + 1);
  endtask

  // Restarts while the ring is held leave one timebase record, the latest,
  // for when the ring takes records again. The waiting record sits in the
  // head or the tail of the staging toward the ring, or behind it, and a
  // TIC aborted between the restarts completes ahead of it.
  task automatic run_timebase_held();
    int restarts_of[] = '{2, 3, 2, 5, 2, 3};
    int events_of[] = '{0, 1, 0, 3, 0, 0};
    bit tic_of[] = '{0, 0, 1, 0, 0, 1};
    bit late_event_of[] = '{0, 0, 0, 0, 1, 0};
    int gap;
    longint records_before;
    longint deadline;
    set_event_enable(1'b1);
    foreach (restarts_of[index]) begin
      wait_tics_done(int'(tics_completed) + tics.size());
      records_before = timebase_records;
      ring_stall = 1'b1;
      repeat (events_of[index]) raise_event(5000, 2, 3);
      core_cycles(300);
      for (int restart = 0; restart < restarts_of[index]; restart++) begin
        open_timebase();
        gap = 20 + 37 * restart;
        if (restart == 0 && tic_of[index]) begin
          core_cycles(200);
          request_now();
        end
        if (restart == 0 && late_event_of[index]) begin
          raise_event(5000, 2, 3);
          core_cycles(300);
        end
        core_cycles(gap);
      end
      core_cycles(100);
      ring_stall = 1'b0;
      deadline   = core_cycle + 20_000;
      while (timebase_record_due && core_cycle < deadline) @(posedge core_clk);
      core_cycles(200);
      if (timebase_records != records_before + 1) begin
        fail($sformatf(
             "%0d restarts behind a held ring gave %0d timebase records",
             restarts_of[index],
             timebase_records - records_before
             ));
      end
    end
    adc_cycles(64);
    if (expected_events.size() != 0) fail("events behind a held ring not recorded");
  endtask

  // The ADC clock stops and starts again with edges and TICs on their way
  task automatic run_clock_stop();
    set_event_enable(1'b1);
    pps_settings(1'b1, 32'd400, 32'hC000_0000, 32'd4);
    pps_arm(adc_count + 64'd150);
    repeat (4) wait_count_before(pps_edge_count() + 1);
    start_channel(0, 1, longint'(tb_latest >> 3));
    request_arm(tb_latest + 64'd900);
    wait_count_before(pps_edge_count() - 30);
    @(posedge adc_clk);
    #(ADC_PERIOD_PS / 4);
    adc_running = 1'b0;
    #(50 * ADC_PERIOD_PS);
    // An input that rises and falls in the stop is lost, one still high is
    // tagged at the first edge after it
    event_in = 1'b1;
    #(5 * ADC_PERIOD_PS);
    event_in = 1'b0;
    #(5 * ADC_PERIOD_PS);
    event_in = 1'b1;
    event_number_model++;
    expected_events.push_back('{number: event_number_model, count: adc_count + 1});
    #(5 * ADC_PERIOD_PS);
    adc_running = 1'b1;
    adc_cycles(3);
    event_in = 1'b0;
    repeat (6) wait_count_before(pps_edge_count() + 1);
    wait_tics_done(int'(tics_completed) + 1);
    stop_channel(0);
    adc_cycles(16);
    if (expected_events.size() != 0) fail("event held over the clock stop not recorded");
    pps_disable();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    power_up();
    case (scenario)
      "events": run_events();
      "event_burst": run_event_burst();
      "pps": run_pps();
      "pps_step_behind_settings": run_pps_step_behind_settings();
      "tic_rounding": run_tic_rounding();
      "tic_pending": run_tic_pending();
      "tic_periodic": run_tic_periodic();
      "resets": run_resets();
      "clock_stop": run_clock_stop();
      "tic_now_burst": run_tic_now_burst();
      "tic_arm_replace": run_tic_arm_replace();
      "timebase_held": run_timebase_held();
      "all": begin
        run_events();
        run_event_burst();
        run_pps();
        run_tic_rounding();
        run_tic_pending();
        run_tic_periodic();
        run_clock_stop();
        run_resets();
      end
      default: $fatal(1, "FAIL tb_time: unknown scenario %s", scenario);
    endcase
    core_cycles(200);
    if (tics.size() != 0) fail($sformatf("%0d TICs never completed", tics.size()));
    if (timebase_record_due) fail("timebase record never written");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_time %s: %0d errors", scenario, errors);
    end
    $display(
        "PASS tb_time %s: %0d records, %0d TICs set, %0d completed, %0d latches, %0d 'not latched', %0d events (%0d dropped), %0d PPS edges, %0d qerr checks, %0d timebase records",
        scenario, records_seen, tics_set, tics_completed, latches_checked, missed_checked,
        events_checked, events_missing, edges_checked, qerr_checks, timebase_records);
    $finish;
  end

endmodule
