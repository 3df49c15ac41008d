// ============================================================================
// tb_sched.sv : unit testbench of the context store and scheduler
// ============================================================================

module tb_sched #(
    parameter int NUM_CHANNELS = 32,
    parameter int NUM_ENGINES  = 4
);
  timeunit 1ns; timeprecision 1ps;

  import kg_pkg::*;

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int CFG_WORDS = 26;
  localparam int RECORD_W = RECORD_BEATS * BEAT_W;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int ERRORS_SHOWN = 30;
  localparam int BACK_CHIPS = 16;

  // Channel window words and their writable bits, from the specification
  localparam int W_CTRL = 0;
  localparam int W_CODE = 1;
  localparam int W_SECONDARY = 2;
  localparam int W_SECONDARY_DATA = 3;
  localparam int W_TAPS_EARLY = 14;
  localparam int W_TAPS_LATE = 15;
  localparam int W_START_FRACTION = 16;
  localparam int W_START_CHIP = 17;
  localparam int W_START_CARRIER = 18;
  localparam int W_START_CYCLES = 19;
  localparam int W_START_CODE_RATE = 20;
  localparam int W_START_CARRIER_RATE = 21;

  localparam logic [31:0] WORD_MASK[CFG_WORDS] = '{
      32'h00FF_03FF,
      32'h00FF_3FFF,
      32'h0FFF_FFFF,
      32'h0000_0FFF,
      32'h3FFF_3FFF,
      32'h0000_3FFF,
      32'h3FFF_3FFF,
      32'h0000_3FFF,
      32'h3FFF_3FFF,
      32'h0000_3FFF,
      32'h3FFF_3FFF,
      32'h0000_3FFF,
      32'h0007_FFFF,
      32'h0007_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFF7F_3FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF
  };

  localparam logic [7:0] STATUS_TAG_FINAL = 8'hF0;

  // ==========================================================================
  // Clock, interfaces and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #0.8695 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  kg_if_timebase timebase ();
  kg_if_ring_status ring_status ();
  kg_if_window channel_window ();
  kg_if_stage stage ();
  kg_if_loop_stage loop_stage ();
  kg_if_dispatch dispatch[NUM_ENGINES] ();
  kg_if_writeback writeback[NUM_ENGINES] ();
  kg_if_record #(.BEATS(RECORD_BEATS)) engine_dumps[NUM_ENGINES] ();
  kg_if_record #(.BEATS(RECORD_BEATS)) queue_records ();
  kg_if_dump dump_ring ();

  logic          [ NUM_ENGINES-1:0]              engine_busy;
  sched_status_t                                 status;
  logic                                          engine_clear;
  logic                                          overrun_event;
  kg_if_tic #(.NUM_CHANNELS(NUM_CHANNELS)) tic ();
  kg_if_record #(.BEATS(RECORD_BEATS)) tic_latches ();

  logic          [NUM_CHANNELS-1:0][ BAND_W-1:0] channel_band;
  logic                                          loop_cfg_valid;
  logic          [   CHANNEL_W-1:0]              loop_cfg_channel;
  loop_cfg_t                                     loop_cfg;
  logic          [   CHANNEL_W-1:0]              loop_status_channel;

  kg_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .timebase      (timebase),
      .ring_status   (ring_status),
      .channel_window(channel_window),
      .stage         (stage),
      .loop_stage    (loop_stage),
      .dispatch      (dispatch),
      .writeback     (writeback),
      .engine_busy   (engine_busy),
      .engine_dumps  (engine_dumps),
      .queue_records (queue_records),
      .dump_ring     (dump_ring),
      .loop_cfg_valid(loop_cfg_valid),
      .loop_cfg_channel(loop_cfg_channel),
      .loop_cfg      (loop_cfg),
      .loop_status_channel(loop_status_channel),
      .loop_status   ('0),
      .channel_band  (channel_band),
      .status        (status),
      .engine_clear  (engine_clear),
      .overrun_event (overrun_event),
      .tic           (tic),
      .tic_latches   (tic_latches)
  );

  // ==========================================================================
  // Errors and watchdog
  // ==========================================================================

  int errors = 0;
  string test_name;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_sched %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Specification reference
  // ==========================================================================

  function automatic longint floor_div(input longint value, input longint divisor);
    longint quotient;
    quotient = value / divisor;
    if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  function automatic longint floor_mod(input longint value, input longint divisor);
    return value - floor_div(value, divisor) * divisor;
  endfunction

  function automatic logic [13:0] lfsr_at(input logic [13:0] feedback, input logic [13:0] init,
                                          input int chip);
    logic [13:0] register;
    register = init;
    for (int step = 0; step < chip; step++) begin
      register = {register[12:0], ^(register & feedback)};
    end
    return register;
  endfunction

  function automatic int min_chips(input int band);
    return (band == 1) ? 256 : 512;
  endfunction

  typedef logic [CFG_WORDS-1:0][31:0] words_t;

  function automatic int word_length(input words_t words);
    return int'(words[W_CODE][13:0]);
  endfunction

  function automatic int word_periods(input words_t words);
    return int'(words[W_CODE][23:16]);
  endfunction

  function automatic int word_band(input words_t words);
    return int'(words[W_CTRL][1:0]);
  endfunction

  // Component state of chip (chip - 16) mod L, secondary index moved
  function automatic component_state_t component_at(input words_t words, input int component,
                                                    input longint back_position,
                                                    input longint secondary_base);
    component_state_t result;
    int length;
    longint back_chip;
    longint secondary_length;
    int base_word;

    length = word_length(words);
    back_chip = floor_mod(back_position, length);
    secondary_length = (component == 0) ? words[W_SECONDARY][7:0] : words[W_SECONDARY][15:8];
    base_word = (component == 0) ? 4 : 8;
    result.lfsr1 = lfsr_at(words[base_word][13:0], words[base_word+1][13:0], int'(back_chip));
    result.lfsr2 = lfsr_at(words[base_word+2][13:0], words[base_word+3][13:0], int'(back_chip));
    result.secondary = SECONDARY_W
        '(floor_mod(secondary_base + floor_div(back_position, length), secondary_length));
    return result;
  endfunction

  typedef struct packed {
    logic [13:0]      chip;
    logic [8:0]       period;
    logic             lengthened;
    logic [7:0]       fraction;
    component_state_t pilot;
    component_state_t data;
  } position_t;

  // Interface specification, code slew: chip r, period (s mod ML) div L,
  // lengthened when R = ML - (s mod ML) is below the minimum, or equal to it
  // with a nonzero fraction (s_f, or the start fraction at the start), and each
  // secondary index moved by q modulo its length. The LFSR states are those
  // of chip (r - 16) mod L. A slew that names the start epoch is added to
  // the start position m L + j instead of to zero.
  function automatic position_t slew_reference(input words_t words, input logic [31:0] slew,
                                               input logic at_start);
    position_t position;
    longint s;
    longint length;
    longint periods;
    longint epoch_chips;
    longint s_mod;
    longint base_chip;
    longint base_period;

    length = word_length(words);
    periods = word_periods(words);
    epoch_chips = length * periods;
    base_chip = at_start ? longint'(words[W_START_CHIP][13:0]) : 0;
    base_period = at_start ? longint'(words[W_START_CHIP][31:24]) : 0;
    s = (longint'($signed(slew)) >>> 8) + base_chip;
    s_mod = floor_mod(s + base_period * length, epoch_chips);

    position.chip = 14'(floor_mod(s, length));
    position.period = 9'(s_mod / length);
    position.lengthened = (epoch_chips - s_mod) < min_chips(word_band(words)) ||
        ((epoch_chips - s_mod) == min_chips(word_band(words)) &&
         (slew[7:0] != 0 || (at_start && words[W_START_FRACTION] != 0)));
    position.fraction = slew[7:0];
    position.pilot = component_at(words, 0, s - BACK_CHIPS, 0);
    position.data = component_at(words, 1, s - BACK_CHIPS, 0);
    position.pilot.secondary =
        SECONDARY_W'(floor_mod(floor_div(s, length), words[W_SECONDARY][7:0]));
    position.data.secondary =
        SECONDARY_W'(floor_mod(floor_div(s, length), words[W_SECONDARY][15:8]));
    return position;
  endfunction

  function automatic logic config_valid(input words_t words);
    int band;
    int length;
    int periods;
    int pilot_length;
    int data_length;
    int chip;
    int secondary;
    int period;
    longint rate_limit;
    logic [3:0][15:0] taps;

    band         = word_band(words);
    length       = word_length(words);
    periods      = word_periods(words);
    pilot_length = words[W_SECONDARY][7:0];
    data_length  = words[W_SECONDARY][15:8];
    chip         = words[W_START_CHIP][13:0];
    secondary    = words[W_START_CHIP][22:16];
    period       = words[W_START_CHIP][31:24];
    rate_limit   = (band == 1) ? 64'h4000_0000 : 64'h8000_0000;
    taps         = {words[W_TAPS_LATE], words[W_TAPS_EARLY]};

    if (length == 0 || periods == 0 || band == 3 || words[W_CTRL][6:5] == 2'd3) return 1'b0;
    if (pilot_length == 0 || pilot_length > 128 || data_length == 0 || data_length > 128) begin
      return 1'b0;
    end
    if (chip >= length || period >= periods || secondary >= pilot_length) return 1'b0;
    if (longint'(words[W_START_CODE_RATE]) > rate_limit) return 1'b0;
    if (length * periods < min_chips(band)) return 1'b0;
    for (int tap = 0; tap < 4; tap++) begin
      if ($signed(taps[tap]) > 2048 || $signed(taps[tap]) < -2048) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic chan_cfg_t cfg_reference(input words_t words);
    chan_cfg_t cfg;
    cfg.band                   = words[W_CTRL][1:0];
    cfg.pilot.memory           = words[W_CTRL][2];
    cfg.data.memory            = words[W_CTRL][3];
    cfg.data_enable            = words[W_CTRL][4];
    cfg.modulation             = modulation_e'(words[W_CTRL][6:5]);
    cfg.loop_mode              = loop_mode_e'(words[W_CTRL][8:7]);
    cfg.dump_enable            = words[W_CTRL][9];
    cfg.bandwidth              = words[W_CTRL][23:16];
    cfg.length                 = words[W_CODE][13:0];
    cfg.periods                = words[W_CODE][23:16];
    cfg.pilot.secondary_length = words[W_SECONDARY][7:0];
    cfg.data.secondary_length  = words[W_SECONDARY][15:8];
    cfg.pilot.secondary_word   = words[W_SECONDARY][27:16];
    cfg.data.secondary_word    = words[W_SECONDARY_DATA][11:0];
    cfg.pilot.lfsr1            = '{words[4][13:0], words[4][29:16], words[5][13:0]};
    cfg.pilot.lfsr2            = '{words[6][13:0], words[6][29:16], words[7][13:0]};
    cfg.data.lfsr1             = '{words[8][13:0], words[8][29:16], words[9][13:0]};
    cfg.data.lfsr2             = '{words[10][13:0], words[10][29:16], words[11][13:0]};
    cfg.pilot.base             = words[12][18:0];
    cfg.data.base              = words[13][18:0];
    cfg.aiding                 = words[22];
    cfg.tong                   = words[23];
    cfg.tong_threshold         = words[24];
    cfg.bump_limit             = words[25][7:0];
    return cfg;
  endfunction

  // Context at the start sample (interface specification, start)
  function automatic chan_state_t start_reference(input words_t words, input logic [63:0] sample,
                                                  input logic [31:0] epoch);
    chan_state_t state;
    int chip;
    int period;
    int secondary;
    longint remaining;
    bit lengthened;

    chip                 = words[W_START_CHIP][13:0];
    secondary            = words[W_START_CHIP][22:16];
    period               = words[W_START_CHIP][31:24];
    remaining            = longint'(word_periods(words) - period) * word_length(words) - chip;

    // A start fraction can carry a chip, so exactly the minimum is too short
    lengthened = remaining < min_chips(word_band(words)) ||
        (remaining == min_chips(word_band(words)) && words[W_START_FRACTION] != 0);

    state                = '0;
    state.next_sample    = sample;
    state.epoch          = epoch;
    state.period         = 9'(period);
    state.lengthened     = lengthened;
    state.chip           = 14'(chip);
    state.fraction       = words[W_START_FRACTION];
    state.pilot          = component_at(words, 0, chip - BACK_CHIPS, secondary);
    state.data           = component_at(words, 1, chip - BACK_CHIPS, secondary);
    state.carrier_phase  = words[W_START_CARRIER];
    state.carrier_cycles = words[W_START_CYCLES];
    state.code_rate      = words[W_START_CODE_RATE];
    state.carrier_rate   = words[W_START_CARRIER_RATE];
    state.tap_offsets    = {words[W_TAPS_LATE], words[W_TAPS_EARLY]};
    state.flags          = 8'h01;
    return state;
  endfunction

  // ==========================================================================
  // Channel model
  // ==========================================================================

  typedef enum int {
    CH_IDLE,
    CH_STARTING,
    CH_ACTIVE,
    CH_STOPPING
  } channel_phase_e;

  typedef struct {
    stage_request_e kind;
    logic [31:0]    epoch;
  } request_t;

  typedef enum int {
    EXPECT_NONE,
    EXPECT_COMMAND,
    EXPECT_OVERRUN,
    EXPECT_TIMEBASE,
    EXPECT_CONFIG
  } expect_stop_e;

  words_t                                        words_q                    [NUM_CHANNELS];
  channel_phase_e                                phase                      [NUM_CHANNELS];
  chan_state_t                                   shadow                     [NUM_CHANNELS];
  chan_update_t                                  staged                     [NUM_CHANNELS];
  chan_update_t                                  looped                     [NUM_CHANNELS];
  logic                                          loop_written               [NUM_CHANNELS];
  logic                                          carrier_commanded          [NUM_CHANNELS];
  logic                                          applied_ahead              [NUM_CHANNELS];
  logic                                          code_commanded             [NUM_CHANNELS];
  loop_mode_e                                    mode                       [NUM_CHANNELS];
  logic                                          held                       [NUM_CHANNELS];
  logic                                          outstanding                [NUM_CHANNELS];
  request_t                                      expected_requests          [NUM_CHANNELS] [$];
  expect_stop_e                                  expect_stop                [NUM_CHANNELS];
  int                                            final_sent                 [NUM_CHANNELS];
  int                                            final_seen                 [NUM_CHANNELS];
  int                                            stops_seen                 [NUM_CHANNELS];
  int                                            retires_sent               [NUM_CHANNELS];
  int                                            retires_answered           [NUM_CHANNELS];
  longint                                        ready_since                [NUM_CHANNELS];
  logic                                          dump_seen                  [NUM_CHANNELS];
  logic           [     31:0]                    dump_epoch                 [NUM_CHANNELS];
  int                                            overrun_stops              [NUM_CHANNELS];
  int                                            stop_epoch_plan            [NUM_CHANNELS];
  logic                                          resume_valid               [NUM_CHANNELS];
  logic           [     31:0]                    resume_epoch               [NUM_CHANNELS];
  logic           [     63:0]                    resume_sample              [NUM_CHANNELS];
  int                                            run_dispatches             [NUM_CHANNELS];
  longint                                        run_first_block            [NUM_CHANNELS];
  int                                            ahead_restart              [NUM_CHANNELS];
  logic                                          start_held                 [NUM_CHANNELS];
  logic                                          lost_at_restart            [NUM_CHANNELS];
  int                                            reports = 0;
  int                                            applied_records = 0;
  int                                            start_rereads = 0;

  // Test knobs
  int                                            ready_percent = 60;
  int                                            ready_align = 0;
  int                                            delay_max = 6;
  int                                            boundary_percent = 30;
  // Every epoch the engine model ends falls on the last sample of its block
  bit                                            block_end = 1'b0;
  int                                            overrun_percent = 0;
  int                                            command_percent = 40;
  int                                            slew_percent = 20;
  int                                            slew_fraction_percent = 0;
  int                                            stop_percent = 0;
  int                                            loop_percent = 0;
  int                                            answer_delay_max = 4;
  int                                            request_ready_percent = 70;
  int                                            writeback_delay_max = 0;
  int                                            resume_stops = 0;
  int                                            record_ready_percent = 80;
  int                                            engine_jobs = 1;
  logic                                          engines_on = 1'b0;
  int                                            restarts = 0;
  int                                            resets = 0;
  int                                            dispatches = 0;
  int                                            writebacks = 0;
  int                                            dumps_seen_total = 0;
  int                                            ring_off_dumps = 0;
  dump_side_t                                    expected_side              [NUM_CHANNELS][$];
  int                                            stops_by_reason            [           8];
  int                                            overrun_expected_total = 0;
  logic                                          checking_priority = 1'b0;
  int                                            priority_checks = 0;
  int                                            slews_checked = 0;
  int                                            merges_checked = 0;
  int                                            loop_merges = 0;
  int                                            same_cycle_dispatches = 0;
  int                                            consecutive_dispatches = 0;

  // ==========================================================================
  // Ring status driver
  // ==========================================================================

  logic           [BANDS-1:0]                    ring_valid = '0;
  logic           [BANDS-1:0][BLOCK_INDEX_W-1:0] ring_newest = '0;
  logic           [BANDS-1:0]                    ring_complete = '0;
  logic           [BANDS-1:0][BLOCK_INDEX_W-1:0] ring_first = '0;

  assign ring_status.valid         = ring_valid;
  assign ring_status.newest        = ring_newest;
  assign ring_status.writing_valid = ring_valid;
  assign ring_status.complete      = ring_complete;

  for (genvar band = 0; band < BANDS; band++) begin : gen_writing
    assign ring_status.writing[band] = ring_newest[band] + 1'b1;
  end

  task automatic advance_band(input int band);
    @(posedge clk);
    if (!ring_valid[band]) begin
      ring_valid[band]  <= 1'b1;
      ring_newest[band] <= BLOCK_INDEX_W'(64'h40 + band * 64'h1000);
      ring_first[band]  <= BLOCK_INDEX_W'(64'h40 + band * 64'h1000);
    end else begin
      ring_newest[band] <= ring_newest[band] + 1'b1;
    end
    ring_complete[band] <= 1'b1;
    @(posedge clk);
    ring_complete[band] <= 1'b0;
  endtask

  // A band that is not yet valid gets a history of 16 complete blocks first
  task automatic set_band(input int band, input logic [BLOCK_INDEX_W-1:0] newest);
    if (!ring_valid[band]) begin
      @(posedge clk);
      ring_first[band]    <= newest - 16;
      ring_valid[band]    <= 1'b1;
      ring_newest[band]   <= newest - 16;
      ring_complete[band] <= 1'b1;
      @(posedge clk);
      ring_complete[band] <= 1'b0;
    end
    @(posedge clk);
    ring_valid[band]    <= 1'b1;
    ring_newest[band]   <= newest;
    ring_complete[band] <= 1'b1;
    @(posedge clk);
    ring_complete[band] <= 1'b0;
  endtask

  // ==========================================================================
  // Timebase
  // ==========================================================================

  assign timebase.open        = 1'b1;
  assign timebase.first_count = '0;
  assign timebase.count       = '0;

  logic restart_pulse = 1'b0;
  assign timebase.restart = restart_pulse;

  // No TIC is pending in this testbench
  assign tic.slot_valid  = '0;
  assign tic.slot_count  = '0;
  assign tic.pending     = '0;
  assign tic_latches.ready = 1'b1;

  // Ahead only while the next block is not complete. Block completions
  // reach the flags a cycle or two late, so a short overlap is allowed.
  localparam int AHEAD_SLACK = 4;

  int ahead_stale[NUM_CHANNELS];

  always @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (rst_n && !restart_pulse && tic.ahead[channel] &&
          phase[channel] inside {CH_ACTIVE, CH_STOPPING} &&
          (shadow[channel].next_sample >> BLOCK_SHIFT) <=
          64'(ring_newest[word_band(words_q[channel])])) begin
        ahead_stale[channel]++;
        if (ahead_stale[channel] == AHEAD_SLACK) begin
          fail($sformatf("ch %0d ahead with its next block %0d complete", channel,
                         shadow[channel].next_sample >> BLOCK_SHIFT));
        end
      end else begin
        ahead_stale[channel] = 0;
      end
    end
  end

  // Every stop shows the band of the configuration its channel last tried
  // to start with. A START refused by the configuration checks has not
  // written the band flag, so its band can differ from the channel's run
  // before it.
  int run_band[NUM_CHANNELS];
  int refused_band_checks = 0;
  int refused_band_changes = 0;

  always @(posedge clk) begin
    if (rst_n && tic.stop_valid) begin
      int channel;
      int band;
      channel = int'(tic.stop_channel);
      band    = word_band(words_q[channel]);
      if (int'(tic.band[channel]) != band) begin
        fail($sformatf("ch %0d stop shows band %0d, its configuration has %0d", channel,
                       tic.band[channel], band));
      end
      if (!config_valid(words_q[channel])) begin
        refused_band_checks++;
        if (band != run_band[channel]) refused_band_changes++;
      end
    end
  end

  // ==========================================================================
  // Window driver
  // ==========================================================================

  initial begin
    channel_window.req_valid  = 1'b0;
    channel_window.req_write  = 1'b0;
    channel_window.req_select = '0;
    channel_window.req_word   = '0;
    channel_window.req_wdata  = '0;
  end

  task automatic window_access(input logic write, input int channel, input int word,
                               input logic [31:0] wdata, output logic [31:0] rdata,
                               output logic error, input logic at_once = 1'b0);
    int wait_cycles;
    if (!at_once) @(posedge clk);
    channel_window.req_valid  <= 1'b1;
    channel_window.req_write  <= write;
    channel_window.req_select <= 7'(channel);
    channel_window.req_word   <= 6'(word);
    channel_window.req_wdata  <= wdata;
    do @(posedge clk); while (!channel_window.req_ready);
    channel_window.req_valid <= 1'b0;
    wait_cycles = 0;
    while (!channel_window.rsp_valid) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 200) begin
        fail("window response missing");
        break;
      end
    end
    rdata = channel_window.rsp_rdata;
    error = channel_window.rsp_error;
  endtask

  task automatic window_write(input int channel, input int word, input logic [31:0] data,
                              input logic expect_error);
    logic [31:0] rdata;
    logic error;
    window_access(1'b1, channel, word, data, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf(
           "window write ch %0d word %0d: error %b, expected %b", channel, word, error, expect_error
           ));
    end
  endtask

  task automatic window_read(input int channel, input int word, output logic [31:0] data);
    logic error;
    window_access(1'b0, channel, word, '0, data, error);
    if (error !== 1'b0) fail($sformatf("window read ch %0d word %0d: SLVERR", channel, word));
  endtask

  task automatic write_config(input int channel, input words_t words);
    for (int word = 0; word < CFG_WORDS; word++) begin
      window_write(channel, word, words[word], 1'b0);
    end
    words_q[channel] = words;
    for (int word = 0; word < CFG_WORDS; word++) begin
      words_q[channel][word] = words[word] & WORD_MASK[word];
    end
  endtask

  // ==========================================================================
  // Configurations
  // ==========================================================================

  function automatic words_t random_config(input int band, input int length, input int periods,
                                           input loop_mode_e loop_mode);
    words_t words;
    int pilot_length;
    int data_length;
    logic [15:0] tap;

    for (int word = 0; word < CFG_WORDS; word++) begin
      words[word] = $urandom() & WORD_MASK[word];
    end
    pilot_length = $urandom_range(1, 128);
    data_length = $urandom_range(1, 128);
    words[W_CTRL] = (words[W_CTRL] & 32'h00FF_0218) | 32'(band) | (32'($urandom_range(0, 2)) << 5) |
        (32'(loop_mode) << 7) | (32'($urandom_range(0, 3)) << 2);
    words[W_CODE] = 32'(length) | (32'(periods) << 16);
    words[W_SECONDARY] = (words[W_SECONDARY] & 32'h0FFF_0000) | 32'(pilot_length) |
        (32'(data_length) << 8);
    for (int word = 0; word < 2; word++) begin
      tap = 16'($signed($urandom_range(0, 4096)) - 2048);
      words[W_TAPS_EARLY+word][15:0] = tap;
      tap = 16'($signed($urandom_range(0, 4096)) - 2048);
      words[W_TAPS_EARLY+word][31:16] = tap;
    end
    words[W_START_CHIP] = 32'($urandom_range(0, length - 1)) |
        (32'($urandom_range(0, pilot_length - 1)) << 16) |
        (32'($urandom_range(0, periods - 1)) << 24);
    words[W_START_CODE_RATE] = $urandom_range(0, (band == 1) ? 32'h4000_0000 : 32'h8000_0000);
    return words;
  endfunction

  function automatic words_t any_config(input loop_mode_e loop_mode);
    return band_config($urandom_range(0, 2), loop_mode);
  endfunction

  function automatic words_t band_config(input int band, input loop_mode_e loop_mode);
    int length;
    int periods;
    int minimum;
    minimum = min_chips(band);
    case ($urandom_range(
        0, 4
    ))
      0: length = 1023;
      1: length = 4092;
      2: length = $urandom_range(3, 40);
      3: length = $urandom_range(1000, 16383);
      default: length = $urandom_range(40, 600);
    endcase
    periods = (minimum + length - 1) / length;
    if (periods < 1) periods = 1;
    periods = periods + $urandom_range(0, 3);
    if (periods > 255) periods = 255;
    while (length * periods < minimum) length++;
    return random_config(band, length, periods, loop_mode);
  endfunction

  // ==========================================================================
  // Command queue stand-in
  // ==========================================================================

  typedef struct {
    stage_request_e kind;
    int             channel;
    logic [31:0]    epoch;
  } job_t;

  job_t stage_jobs[$];

  initial begin
    stage.req_ready            = 1'b0;
    stage.stage_valid          = 1'b0;
    stage.stage_channel        = '0;
    stage.stage_update         = '0;
    stage.start_valid          = 1'b0;
    stage.start_channel        = '0;
    stage.start_sample         = '0;
    stage.start_epoch          = '0;
    stage.start_queued         = 1'b0;
    stage.start_queued_channel = '0;
    queue_records.valid        = 1'b0;
    queue_records.data         = '0;
    loop_stage.valid           = 1'b0;
    loop_stage.channel         = '0;
    loop_stage.update          = '0;
  end

  // Request intake
  always @(posedge clk) begin
    if (rst_n && stage.req_valid && stage.req_ready) begin
      job_t job;
      int   channel;
      job.kind    = stage.req_kind;
      job.channel = int'(stage.req_channel);
      job.epoch   = stage.req_epoch;
      channel     = job.channel;
      if (applied_ahead[channel] && job.kind == STAGE_APPLIED) begin
        // The report of a stage applied at a block end, which needs the
        // channel's next block complete and intact
        int band;
        longint block;
        band  = word_band(words_q[channel]);
        block = longint'(shadow[channel].next_sample >> BLOCK_SHIFT);
        if (job.epoch != shadow[channel].epoch) begin
          fail($sformatf("ch %0d report of epoch %0d, its context names %0d", channel, job.epoch,
                         shadow[channel].epoch));
        end
        if (ahead_restart[channel] == restarts && !restart_pulse &&
            (!ring_valid[band] || block > longint'(ring_newest[band]))) begin
          fail($sformatf("ch %0d report before its block %0h is complete", channel, block));
        end
        applied_ahead[channel] = 1'b0;
        reports++;
      end else if (expected_requests[channel].size() != 0) begin
        request_t expected;
        expected = expected_requests[channel].pop_front();
        if (expected.kind != job.kind ||
            (job.kind != STAGE_RETIRE && expected.epoch != job.epoch)) begin
          fail($sformatf(
               "ch %0d request %s epoch %0d, expected %s epoch %0d",
               channel,
               job.kind.name(),
               job.epoch,
               expected.kind.name(),
               expected.epoch
               ));
        end
      end else if (job.kind != STAGE_RETIRE) begin
        fail($sformatf("ch %0d unexpected request %s epoch %0d", channel, job.kind.name(), job.epoch
             ));
      end
      if (outstanding[channel]) fail($sformatf("ch %0d second request outstanding", channel));
      outstanding[channel] = 1'b1;
      stage_jobs.push_back(job);
    end
    if (rst_n) begin
      stage.req_ready <= ($urandom_range(0, 99) < request_ready_percent);
    end
  end

  task automatic send_status(input int channel, input logic [3:0] status_code,
                             input logic [7:0] tag, input logic [31:0] epoch);
    logic [RECORD_W-1:0] record;
    record        = '0;
    record[3:0]   = REC_COMMAND;
    record[12:6]  = 7'(channel);
    record[23:16] = 8'(status_code);
    record[39:32] = tag;
    record[95:64] = epoch;
    queue_records.valid <= 1'b1;
    queue_records.data  <= record;
    do @(posedge clk); while (!queue_records.ready && rst_n);

    // Valid drops for a cycle, so that a record sent straight after this one
    // never schedules its rise in the same time step as this fall.
    queue_records.valid <= 1'b0;
    @(posedge clk);
  endtask

  function automatic chan_update_t make_stage(input int channel, input logic [31:0] epoch);
    chan_update_t update;
    update       = '0;
    update.epoch = epoch;
    if ($urandom_range(0, 99) < command_percent) begin
      update.valid = 1'b1;
      if ($urandom_range(0, 99) < 40) begin
        update.code_rate_valid = 1'b1;
        update.code_rate       = $urandom();
      end
      if ($urandom_range(0, 99) < 40) begin
        update.carrier_rate_valid = 1'b1;
        update.carrier_rate       = $urandom();
      end
      if ($urandom_range(0, 99) < 20) begin
        update.taps_valid  = 1'b1;
        update.tap_offsets = {$urandom(), $urandom()};
      end
      if ($urandom_range(0, 99) < slew_percent) begin
        int span;
        int length;
        int epoch_chips;
        length            = word_length(words_q[channel]);
        epoch_chips       = length * word_periods(words_q[channel]);
        span              = epoch_chips * 3;
        update.slew_valid = 1'b1;
        update.slew_value = 32'($signed($urandom_range(0, 2 * span * 256)) - span * 256);

        // Exactly the minimum left, with a fraction that can carry
        if (slew_fraction_percent > 0 && $urandom_range(0, 99) < slew_fraction_percent) begin
          int left;
          left = epoch_chips - min_chips(word_band(words_q[channel]));
          update.slew_value = 32'(($signed($urandom_range(0, 6)) - 3) * epoch_chips * 256 +
                                  left * 256 + $urandom_range(1, 255));
        end

        // Exact period and epoch multiples, and one chip either side of them
        if ($urandom_range(0, 3) == 0) begin
          int multiple;
          multiple = $signed($urandom_range(0, 6)) - 3;
          case ($urandom_range(
              0, 3
          ))
            0: update.slew_value = 32'(multiple * epoch_chips * 256);
            1: update.slew_value = 32'(multiple * length * 256);
            2: update.slew_value = 32'((multiple * epoch_chips + 1) * 256 + $urandom_range(0, 255));
            default: update.slew_value = 32'((multiple * epoch_chips - 1) * 256);
          endcase
        end
      end
      if ($urandom_range(0, 99) < 20) begin
        update.loop_mode_valid = 1'b1;
        update.loop_mode       = loop_mode_e'($urandom_range(0, 3));
      end
      if ($urandom_range(0, 99) < 20) begin
        update.bandwidth_valid = 1'b1;
        update.bandwidth       = 8'($urandom_range(0, 15));
      end
    end
    if ($urandom_range(0, 99) < stop_percent || longint'(stop_epoch_plan[channel]) == longint'(epoch)) begin
      update.valid = 1'b1;
      update.stop  = 1'b1;
    end
    return update;
  endfunction

  // A job taken before a reset is not answered after it
  task automatic answer(input int channel, input chan_update_t update, input int generation);
    if (generation != resets || !rst_n) return;
    stage.stage_valid   <= 1'b1;
    stage.stage_channel <= 7'(channel);
    stage.stage_update  <= update;
    @(posedge clk);
    stage.stage_valid <= 1'b0;
    outstanding[channel] = 1'b0;
  endtask

  // Answers in request order, each after its status records
  initial begin
    wait (rst_n);
    forever begin
      job_t job;
      chan_update_t update;
      int generation;
      @(posedge clk);
      if (stage_jobs.size() == 0) continue;
      job = stage_jobs.pop_front();
      generation = resets;
      repeat ($urandom_range(0, answer_delay_max)) @(posedge clk);
      if (generation != resets) continue;
      case (job.kind)
        STAGE_NEXT: begin
          update = make_stage(job.channel, job.epoch);
          staged[job.channel] = update;
          answer(job.channel, update, generation);
        end
        STAGE_APPLIED: begin
          if (staged[job.channel].valid) begin
            send_status(job.channel, STATUS_APPLIED, 8'h01, job.epoch);
          end
          update = make_stage(job.channel, job.epoch + 1);
          staged[job.channel] = update;
          answer(job.channel, update, generation);
        end
        STAGE_FINAL: begin
          final_sent[job.channel]++;
          send_status(job.channel, STATUS_APPLIED, STATUS_TAG_FINAL, job.epoch);
          staged[job.channel] = '0;
          answer(job.channel, '0, generation);
        end
        default: begin
          retires_sent[job.channel]++;
          repeat ($urandom_range(
              0, 2
          )) begin
            send_status(job.channel, STATUS_STOPPED, 8'(retires_sent[job.channel]), 32'h0);
          end
          staged[job.channel] = '0;
          answer(job.channel, '0, generation);
          if (generation == resets) begin
            retires_answered[job.channel]++;
            phase[job.channel] = (retires_answered[job.channel] == stops_seen[job.channel]) ?
              CH_IDLE : CH_STOPPING;
          end
        end
      endcase
    end
  end

  // Start presentation
  task automatic start_channel(input int channel, input logic [63:0] sample,
                               input logic [31:0] epoch);
    logic expect_ok;
    int   wait_cycles;
    expect_ok = config_valid(words_q[channel]);
    phase[channel] = CH_STARTING;
    if (!expect_ok) expect_stop[channel] = EXPECT_CONFIG;
    @(posedge clk);
    stage.start_valid   <= 1'b1;
    stage.start_channel <= 7'(channel);
    stage.start_sample  <= sample;
    stage.start_epoch   <= epoch;
    do @(posedge clk); while (!stage.start_ready);
    stage.start_valid <= 1'b0;
    wait_cycles = 0;
    while (!stage.start_done) begin
      @(posedge clk);
      if (++wait_cycles > 5000) begin
        fail($sformatf("ch %0d start_done missing", channel));
        return;
      end
    end
    if (stage.start_ok !== expect_ok) begin
      fail($sformatf("ch %0d start_ok %b, expected %b", channel, stage.start_ok, expect_ok));
    end
    if (stage.start_ok) begin
      run_band[channel]     = word_band(words_q[channel]);
      shadow[channel]       = start_reference(words_q[channel], sample, epoch);
      mode[channel]         = loop_mode_e'(words_q[channel][W_CTRL][8:7]);
      loop_written[channel] = 1'b0;
      applied_ahead[channel] = 1'b0;
      dump_seen[channel]    = 1'b0;
      run_dispatches[channel] = 0;
      expect_stop[channel]  = EXPECT_NONE;
      phase[channel]        = CH_ACTIVE;
      expected_requests[channel].push_back('{STAGE_NEXT, epoch});
    end else begin
      phase[channel] = CH_IDLE;
    end
  endtask

  // ==========================================================================
  // Engine models
  // ==========================================================================

  // Stage that supplies one field of the dispatched update
  typedef enum int {
    FROM_NONE,
    FROM_COMMAND,
    FROM_LOOP
  } field_source_e;

  // A command of the field's type wins. Otherwise the loop stage supplies
  // the field when loop fields apply to the starting epoch.
  function automatic field_source_e field_source(input logic command_has, input logic loop_has,
                                                 input logic loop_applies);
    if (command_has) return FROM_COMMAND;
    if (loop_applies && loop_has) return FROM_LOOP;
    return FROM_NONE;
  endfunction

  function automatic logic tracking_or_tong(input loop_mode_e value);
    return value inside {LOOP_TRACKING, LOOP_TONG};
  endfunction

  function automatic chan_update_t merge_reference(input int channel, input chan_state_t state);
    chan_update_t  command;
    chan_update_t  loop;
    chan_update_t  expected;
    loop_mode_e    epoch_mode;
    logic          loop_applies;
    logic          has_command;
    field_source_e code_from;
    field_source_e carrier_from;
    field_source_e taps_from;
    field_source_e slew_from;
    field_source_e mode_from;
    field_source_e bandwidth_from;
    logic [31:0]   slew;

    command     = staged[channel];
    loop        = looped[channel];
    has_command = command.valid;

    // Mode in force for the starting epoch after its commands
    epoch_mode = mode[channel];
    if (has_command && command.loop_mode_valid) epoch_mode = command.loop_mode;

    // Loop fields count only for a write of this run naming the epoch that starts
    loop_applies = loop_written[channel] && loop.valid && loop.epoch == state.epoch + 1 &&
        tracking_or_tong(epoch_mode);

    // A command rate applied at the epoch now running also holds over the
    // loop rate of its type for the next one, because that loop update was
    // formed before the loop saw the command.
    code_from = field_source(has_command && command.code_rate_valid,
                             loop.code_rate_valid && !code_commanded[channel], loop_applies);
    carrier_from = field_source(has_command && command.carrier_rate_valid,
                                loop.carrier_rate_valid && !carrier_commanded[channel],
                                loop_applies);
    taps_from = field_source(has_command && command.taps_valid, loop.taps_valid, loop_applies);
    slew_from = field_source(has_command && command.slew_valid, loop.slew_valid, loop_applies);
    mode_from = field_source(has_command && command.loop_mode_valid, loop.loop_mode_valid,
                             loop_applies);
    bandwidth_from = field_source(has_command && command.bandwidth_valid, loop.bandwidth_valid,
                                  loop_applies);

    // Fields with no source stay zero
    expected       = '0;
    expected.valid = has_command || loop_applies;
    expected.epoch = (!has_command && loop_applies) ? loop.epoch : command.epoch;
    expected.stop  = has_command && command.stop;

    // Rates
    case (code_from)
      FROM_COMMAND: expected.code_rate = command.code_rate;
      FROM_LOOP:    expected.code_rate = loop.code_rate;
      default:      ;
    endcase
    case (carrier_from)
      FROM_COMMAND: expected.carrier_rate = command.carrier_rate;
      FROM_LOOP:    expected.carrier_rate = loop.carrier_rate;
      default:      ;
    endcase
    expected.code_rate_valid    = code_from != FROM_NONE;
    expected.carrier_rate_valid = carrier_from != FROM_NONE;
    expected.loop_valid         = code_from == FROM_LOOP || carrier_from == FROM_LOOP;

    // Tap offsets
    expected.taps_valid = taps_from != FROM_NONE;
    if (taps_from != FROM_NONE) begin
      expected.tap_offsets = (taps_from == FROM_COMMAND) ? command.tap_offsets : loop.tap_offsets;
    end

    // Slew and its position
    if (slew_from != FROM_NONE) begin
      position_t position;
      slew = (slew_from == FROM_COMMAND) ? command.slew_value : loop.slew_value;
      position = slew_reference(words_q[channel], slew,
                                slew_from == FROM_COMMAND && !state.started);
      expected.slew_valid = 1'b1;
      expected.slew_value = slew;
      {expected.slew_chip, expected.slew_period, expected.slew_lengthened, expected.slew_fraction,
       expected.slew_pilot, expected.slew_data} = position;
    end

    // Loop mode and bandwidth entry
    expected.loop_mode_valid = mode_from != FROM_NONE;
    if (mode_from != FROM_NONE) begin
      expected.loop_mode = (mode_from == FROM_COMMAND) ? command.loop_mode : loop.loop_mode;
    end
    expected.bandwidth_valid = bandwidth_from != FROM_NONE;
    if (bandwidth_from != FROM_NONE) begin
      expected.bandwidth = (bandwidth_from == FROM_COMMAND) ? command.bandwidth : loop.bandwidth;
    end
    return expected;
  endfunction

  // A report is decided on the ring view of a few cycles before its push
  // into the request queue, so its block is tested against an older newest
  // block
  localparam int REPORT_VIEW_CYCLES = 8;

  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] newest_history[REPORT_VIEW_CYCLES];

  int report_retries = 0;

  always @(posedge clk) begin
    if (rst_n && !restart_pulse && dut.f_report && !dut.report_grant) report_retries++;
    if (rst_n && !restart_pulse && dut.report_grant) begin
      int channel;
      int band;
      longint block;
      channel = int'(dut.f_channel);
      band    = word_band(words_q[channel]);
      block   = longint'(shadow[channel].next_sample >> BLOCK_SHIFT);
      if (ahead_restart[channel] == restarts &&
          (longint'(newest_history[REPORT_VIEW_CYCLES-1][band]) - block > 6 ||
           block < longint'(ring_first[band]))) begin
        fail($sformatf("ch %0d report for block %0h outside the intact window", channel, block));
      end
    end
    for (int index = REPORT_VIEW_CYCLES - 1; index > 0; index--) begin
      newest_history[index] <= newest_history[index-1];
    end
    newest_history[0] <= ring_newest;
  end

  // Lag of a channel's next block against its band, for the class check
  function automatic longint channel_lag(input int channel);
    int band;
    band = word_band(words_q[channel]);
    return longint'(ring_newest[band]) - longint'(shadow[channel].next_sample >> BLOCK_SHIFT);
  endfunction

  function automatic logic channel_lost(input int channel);
    int band;
    band = word_band(words_q[channel]);
    return channel_lag(
        channel
    ) > 6 || (shadow[channel].next_sample >> BLOCK_SHIFT) < 64'(ring_first[band]);
  endfunction

  function automatic logic channel_ready(input int channel);
    return phase[channel] == CH_ACTIVE && !held[channel] && !outstanding[channel] &&
        expected_requests[channel].size() == 0 && expect_stop[channel] == EXPECT_NONE &&
        ring_valid[word_band(words_q[channel])] && channel_lag(channel) >= 0;
  endfunction

  always @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!channel_ready(channel) || channel_lag(channel) < 4) ready_since[channel] = cycle;
    end
  end

  logic loop_port_busy = 1'b0;
  logic [NUM_ENGINES-1:0] taken_now;
  longint last_take_cycle = -10;

  task automatic write_loop(input int channel, input chan_update_t update);
    while (loop_port_busy) @(posedge clk);
    loop_port_busy = 1'b1;
    loop_stage.valid   <= 1'b1;
    loop_stage.channel <= 7'(channel);
    loop_stage.update  <= update;
    @(posedge clk);
    loop_stage.valid <= 1'b0;
    @(posedge clk);
    looped[channel]       = update;
    loop_written[channel] = 1'b1;
    loop_port_busy        = 1'b0;
  endtask

  function automatic chan_update_t make_loop(input logic [31:0] epoch);
    chan_update_t update;
    update                    = '0;
    update.valid              = 1'b1;
    update.epoch              = epoch;
    update.code_rate_valid    = $urandom_range(0, 1);
    update.code_rate          = $urandom();
    update.carrier_rate_valid = $urandom_range(0, 1);
    update.carrier_rate       = $urandom();
    update.loop_mode_valid    = ($urandom_range(0, 9) == 0);
    update.loop_mode          = LOOP_TRACKING;
    update.slew_valid         = ($urandom_range(0, 9) == 0);
    update.slew_value         = 32'($signed($urandom_range(0, 4096)) - 2048);
    return update;
  endfunction

  typedef struct {
    int                       channel;
    int                       restart_mark;
    logic [BLOCK_INDEX_W-1:0] block;
    chan_cfg_t                cfg;
    chan_state_t              state;
    chan_update_t             update;
    logic                     carrier_command;
    logic                     code_command;
  } engine_job_t;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine
    logic busy = 1'b0;
    engine_job_t jobs[$];
    int jobs_held = 0;

    assign engine_busy[engine] = busy;

    // Holds an offer until it is taken. A reset or timebase restart drops it.
    // A dump taken at the restart edge has entered the queue and is kept,
    // while a write-back taken there is dropped by the scheduler.
    task automatic hold_offer(input logic to_writeback, input int restart_mark,
                              inout logic dropped);
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          dropped = 1'b1;
          return;
        end
        if (!to_writeback && engine_dumps[engine].ready) return;
        if (restart_pulse || restarts != restart_mark) begin
          dropped = 1'b1;
          return;
        end
        if (to_writeback && writeback[engine].ready) return;
      end
    endtask

    initial begin
      dispatch[engine].ready        = 1'b0;
      writeback[engine].valid       = 1'b0;
      writeback[engine].channel     = '0;
      writeback[engine].state       = '0;
      writeback[engine].boundary    = 1'b0;
      writeback[engine].update_used = 1'b0;
      writeback[engine].stopped     = 1'b0;
      writeback[engine].overrun     = 1'b0;
      writeback[engine].tic_latched = 1'b0;
      engine_dumps[engine].valid    = 1'b0;
      engine_dumps[engine].data     = '0;
      wait (rst_n);
      forever begin
        int channel;
        int restart_mark;
        logic [BLOCK_INDEX_W-1:0] block;
        chan_cfg_t cfg;
        chan_state_t state;
        chan_update_t update;
        chan_update_t expected;
        logic room;

        @(posedge clk);
        room = jobs_held < engine_jobs;
        if (!(dispatch[engine].valid && dispatch[engine].ready)) begin
          if (ready_align != 0) begin
            dispatch[engine].ready <= engines_on && room &&
                (dispatch[engine].ready || (cycle % ready_align == 0));
          end else begin
            dispatch[engine].ready <= engines_on && room && ($urandom_range(0, 99) < ready_percent);
          end
          continue;
        end

        // Block taken at this edge
        dispatch[engine].ready <= 1'b0;
        if (restart_pulse || !rst_n) continue;
        restart_mark = restarts;
        channel      = int'(dispatch[engine].channel);
        block        = dispatch[engine].block;
        cfg          = dispatch[engine].cfg;
        state        = dispatch[engine].state;
        update       = dispatch[engine].update;
        dispatches++;
        taken_now[engine] = 1'b1;
        if (last_take_cycle == cycle) same_cycle_dispatches++;
        else if (last_take_cycle == cycle - 1) consecutive_dispatches++;
        last_take_cycle = cycle;

        if (channel >= NUM_CHANNELS) begin
          fail($sformatf("engine %0d: channel %0d out of range", engine, channel));
          continue;
        end
        if (held[channel]) fail($sformatf("engine %0d: ch %0d already held", engine, channel));
        if (phase[channel] != CH_ACTIVE) begin
          fail($sformatf("engine %0d: ch %0d dispatched while not active", engine, channel));
        end
        if (outstanding[channel] || expected_requests[channel].size() != 0) begin
          fail($sformatf("engine %0d: ch %0d dispatched with a stage request due", engine, channel
               ));
        end
        if (applied_ahead[channel]) begin
          fail($sformatf("engine %0d: ch %0d dispatched before its applied stage was reported",
                         engine, channel));
        end

        // One job per block, but for the block of a START that held back
        // its last sample
        if (shadow[channel].next_sample[BLOCK_SHIFT-1:0] != '0 && shadow[channel].started) begin
          if (!start_held[channel]) begin
            fail($sformatf("engine %0d: ch %0d block %0h taken again", engine, channel, block));
          end
          start_rereads++;
        end
        start_held[channel] = 1'b0;
        held[channel] = 1'b1;
        if (run_dispatches[channel] == 0) run_first_block[channel] = longint'(block);
        run_dispatches[channel]++;

        if (state !== shadow[channel]) begin
          fail($sformatf(
               "engine %0d: ch %0d context differs from the last write-back", engine, channel));
        end
        if (cfg !== cfg_reference(words_q[channel])) begin
          fail($sformatf("engine %0d: ch %0d configuration differs", engine, channel));
        end
        if (block !== BLOCK_INDEX_W'(shadow[channel].next_sample >> BLOCK_SHIFT)) begin
          fail($sformatf(
               "engine %0d: ch %0d block %0d, context says %0d",
               engine,
               channel,
               block,
               shadow[channel].next_sample >> BLOCK_SHIFT
               ));
        end
        if (dispatch[engine].start !== !shadow[channel].started) begin
          fail($sformatf("engine %0d: ch %0d start flag %b", engine, channel, dispatch[engine].start
               ));
        end
        if (!ring_valid[cfg.band] || block > ring_newest[cfg.band] ||
            longint'(ring_newest[cfg.band]) - longint'(block) > 7) begin
          fail($sformatf(
               "engine %0d: ch %0d block %0d outside the intact window (newest %0d)",
               engine,
               channel,
               block,
               ring_newest[cfg.band]
               ));
        end
        expected = merge_reference(channel, shadow[channel]);
        merges_checked++;
        if (expected.loop_valid) loop_merges++;
        if (expected.slew_valid) slews_checked++;
        if (update !== expected) begin
          fail($sformatf(
               "engine %0d: ch %0d merged update differs (epoch %0d)",
               engine,
               channel,
               shadow[channel].epoch
               ));
          $display("  got      %p", update);
          $display("  expected %p", expected);
        end

        // Two-class order: a channel four or more blocks behind goes first
        if (checking_priority) begin
          priority_checks++;
          if (channel_lag(channel) < 4) begin
            for (int other = 0; other < NUM_CHANNELS; other++) begin
              if (other != channel && channel_ready(
                      other
                  ) && channel_lag(
                      other
                  ) >= 4 && cycle - ready_since[other] > 8) begin
                fail($sformatf(
                     "ch %0d (lag %0d) picked before ch %0d (lag %0d)",
                     channel,
                     channel_lag(
                         channel
                     ),
                     other,
                     channel_lag(
                         other
                     )
                     ));
                break;
              end
            end
          end
        end

        busy = 1'b1;
        jobs_held++;
        jobs.push_back('{channel, restart_mark, block, cfg, state, update,
                         staged[channel].valid && staged[channel].carrier_rate_valid,
                         staged[channel].valid && staged[channel].code_rate_valid});
      end
    end

    // Jobs run in the order they were taken. With engine_jobs at 2 the next
    // block is taken while the current one runs, as the engine prefetches.
    initial begin
      forever begin
        int channel;
        int restart_mark;
        logic [BLOCK_INDEX_W-1:0] block;
        chan_cfg_t cfg;
        chan_state_t state;
        chan_update_t update;
        logic carrier_command;
        logic code_command;
        chan_state_t next;
        logic boundary;
        logic update_used;
        logic held_back;
        logic stopped;
        logic overrun;
        logic dropped;
        logic dump_taken;
        int reset_mark;
        logic [63:0] boundary_sample;

        wait (jobs.size() != 0);
        channel      = jobs[0].channel;
        restart_mark = jobs[0].restart_mark;
        block        = jobs[0].block;
        cfg          = jobs[0].cfg;
        state        = jobs[0].state;
        update       = jobs[0].update;
        carrier_command = jobs[0].carrier_command;
        code_command = jobs[0].code_command;
        void'(jobs.pop_front());

        // Block processing
        reset_mark = resets;
        repeat ($urandom_range(0, delay_max)) @(posedge clk);

        next               = state;
        next.next_sample   = (64'(block) + 1) << BLOCK_SHIFT;
        next.started       = 1'b1;
        next.accumulators  = {$urandom(), $urandom(), $urandom(), $urandom()};
        next.carrier_phase = $urandom();
        next.fraction      = $urandom();
        next.sample_count  = $urandom();
        next.flags         = 8'h00;
        boundary           = 1'b0;
        update_used        = 1'b0;
        stopped            = 1'b0;
        overrun            = ($urandom_range(0, 999) < overrun_percent);
        if (next.sample_count == 0) next.sample_count = 1;

        // A START applies the stage of its epoch at its first sample. When
        // that epoch ends on the block's last sample, the job holds the
        // sample back, and the next job on the block closes the epoch. An
        // epoch with no sample before the block can only end on its last.
        held_back = 1'b0;
        if (dispatch_start_block(state)) begin
          update_used = update.valid && (update.epoch == state.epoch);
          held_back   = block_end && ($urandom_range(0, 99) < boundary_percent) &&
              state.next_sample[BLOCK_SHIFT-1:0] != '1;
          if (held_back) next.next_sample = next.next_sample - 1;
        end else begin
          boundary = (state.next_sample[BLOCK_SHIFT-1:0] != '0) ||
              ($urandom_range(0, 99) < boundary_percent);
          update_used = boundary && update.valid && (update.epoch == state.epoch + 1);
        end
        boundary_sample = 64'(block) << BLOCK_SHIFT;
        if (boundary) begin
          next.epoch      = state.epoch + 1;
          boundary_sample = boundary_sample + 64'($urandom_range(1, 1024));
          if (block_end || state.sample_count == 0 ||
              state.next_sample[BLOCK_SHIFT-1:0] != '0) begin
            boundary_sample = (64'(block) + 1) << BLOCK_SHIFT;
          end
          if (boundary_sample == (64'(block) + 1) << BLOCK_SHIFT) next.sample_count = 0;
        end
        if (update_used && update.stop) begin
          stopped = 1'b1;
          next.next_sample = boundary ? boundary_sample :
              state.next_sample + 64'($urandom_range(0, 1023));
        end
        if (update_used && update.code_rate_valid) next.code_rate = update.code_rate;
        if (update_used && update.carrier_rate_valid) next.carrier_rate = update.carrier_rate;
        if (overrun) begin
          stopped     = 1'b0;
          update_used = 1'b0;
        end

        // Dumps enter the queue before the write-back
        // A job that outlived a reset or restart drives nothing more
        // A restart seen at the same edge counts, whichever thread runs first
        dropped = (restarts != restart_mark) || restart_pulse || !rst_n;
        dump_taken = 1'b0;
        if (boundary && !overrun && !dropped) begin
          logic [RECORD_W-1:0] record;
          record        = '0;
          record[3:0]   = REC_DUMP;
          record[5:4]   = cfg.band;
          record[12:6]  = 7'(channel);
          record[23:16] = stopped ? (8'h1 << FLAG_FINAL) : 8'h0;
          record[16+FLAG_RING_OFF] = !cfg.dump_enable;
          record[63:32] = state.epoch;
          record[127:88] = 40'(boundary_sample - 1);
          engine_dumps[engine].valid <= 1'b1;
          engine_dumps[engine].data  <= record;
          hold_offer(1'b0, restart_mark, dropped);
          engine_dumps[engine].valid <= 1'b0;
          dump_taken = !dropped;

          // Until the write-back commits, a stop leaves the channel at the
          // first sample of the epoch after this dump
          if (dump_taken && rst_n && resets == reset_mark) begin
            resume_valid[channel]  = 1'b1;
            resume_epoch[channel]  = state.epoch + 1;
            resume_sample[channel] = boundary_sample;
          end
          if (restart_pulse || restarts != restart_mark) dropped = 1'b1;
          if (writeback_delay_max > 0) begin
            repeat ($urandom_range(0, writeback_delay_max)) @(posedge clk);
            if (restart_pulse || restarts != restart_mark) dropped = 1'b1;
          end
        end


        if (!dropped && restarts == restart_mark && !restart_pulse && rst_n) begin
          writeback[engine].valid       <= 1'b1;
          writeback[engine].channel     <= 7'(channel);
          writeback[engine].state       <= next;
          writeback[engine].boundary    <= boundary;
          writeback[engine].update_used <= update_used;
          writeback[engine].stopped     <= stopped;
          writeback[engine].overrun     <= overrun;
          hold_offer(1'b1, restart_mark, dropped);
          writeback[engine].valid <= 1'b0;
        end

        jobs_held--;
        busy = jobs_held != 0;
        taken_now[engine] = 1'b0;
        if (dropped || restarts != restart_mark) begin
          held[channel] = 1'b0;
          continue;
        end

        // Write-back committed at this edge
        writebacks++;
        shadow[channel] = next;
        resume_valid[channel] = 1'b0;
        held[channel]   = 1'b0;
        if (update_used && update.loop_mode_valid) mode[channel] = update.loop_mode;
        if (boundary || update_used) begin
          carrier_commanded[channel] = update_used && carrier_command;
          code_commanded[channel]    = update_used && code_command;
        end
        start_held[channel] = held_back && !overrun && !stopped;
        if (overrun) begin
          expect_stop[channel] = EXPECT_OVERRUN;
          phase[channel]       = CH_STOPPING;
          expected_requests[channel].push_back('{STAGE_RETIRE, 32'h0});
        end else if (stopped) begin
          expect_stop[channel] = EXPECT_COMMAND;
          phase[channel]       = CH_STOPPING;
          expected_requests[channel].push_back('{STAGE_FINAL, next.epoch});
          expected_requests[channel].push_back('{STAGE_RETIRE, 32'h0});
        end else if (next.sample_count == 0) begin
          // The stage in force at a block end, used or empty, is reported
          // before the next dispatch, once the next block is complete
          applied_ahead[channel] = 1'b1;
          ahead_restart[channel] = restarts;
        end else if (update_used) begin
          expected_requests[channel].push_back('{STAGE_APPLIED, update.epoch});
        end else if (next.epoch == update.epoch) begin
          // An empty stage whose epoch has begun with a sample is asked for
          // the next one
          expected_requests[channel].push_back('{STAGE_NEXT, update.epoch + 1});
        end
      end
    end
  end

  // Loop engine stand-in: every dump of a tracking or Tong channel is answered
  // by one loop stage write, with loop fields in loop_percent of them. The mode
  // is the one in force at the dump's epoch, because the write-back of its
  // block comes later.
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_loop_answer
    always @(posedge clk) begin
      if (rst_n && engine_dumps[engine].valid && engine_dumps[engine].ready &&
          engine_dumps[engine].data[3:0] == REC_DUMP) begin
        int channel;
        channel = int'(engine_dumps[engine].data[12:6]);
        expected_side[channel].push_back(
            '{mode: mode[channel], ring: !engine_dumps[engine].data[16+FLAG_RING_OFF]});
        if (mode[channel] == LOOP_TRACKING || mode[channel] == LOOP_TONG) begin
          fork
            automatic int loop_channel = channel;
            automatic int loop_generation = resets;
            automatic chan_update_t loop_update = ($urandom_range(0, 99) < loop_percent) ?
                make_loop(engine_dumps[engine].data[63:32] + 2) : '0;
            begin
              repeat ($urandom_range(1, 20)) @(posedge clk);
              if (loop_generation == resets && rst_n) write_loop(loop_channel, loop_update);
            end
          join_none
        end
      end
    end
  end

  function automatic logic dispatch_start_block(input chan_state_t state);
    return !state.started;
  endfunction

  // ==========================================================================
  // Dump ring sink
  // ==========================================================================

  initial dump_ring.ready = 1'b0;

  always @(posedge clk) begin
    if (rst_n && dump_ring.valid && dump_ring.ready) begin
      logic [RECORD_W-1:0] record;
      int channel;
      logic [3:0] kind;
      record  = dump_ring.data;
      kind    = record[3:0];
      channel = int'(record[12:6]);
      case (kind)
        REC_DUMP: begin
          dumps_seen_total++;
          // Dumps of a channel with DUMP_ENABLE clear reach the loop engine
          // without the ring bit and with the engine's mark cleared.
          if (expected_side[channel].size() == 0) begin
            fail($sformatf("ch %0d dump epoch %0d that no engine sent", channel, record[63:32]));
          end else begin
            dump_side_t side;
            side = expected_side[channel].pop_front();
            if (dump_ring.side !== side) begin
              fail($sformatf("ch %0d dump epoch %0d side mode %0d ring %b, expected %0d %b",
                             channel, record[63:32], dump_ring.side.mode, dump_ring.side.ring,
                             side.mode, side.ring));
            end
          end
          if (record[16+FLAG_RING_OFF]) begin
            fail($sformatf("ch %0d dump epoch %0d keeps the engine's ring-off mark", channel,
                           record[63:32]));
          end
          if (!dump_ring.side.ring) ring_off_dumps++;
          if (dump_seen[channel] && $signed(record[63:32] - dump_epoch[channel]) <= 0) begin
            fail($sformatf(
                 "ch %0d dump epoch %0d after %0d", channel, record[63:32], dump_epoch[channel]));
          end
          dump_seen[channel]  = 1'b1;
          dump_epoch[channel] = record[63:32];
        end
        REC_COMMAND: begin
          if (record[39:32] == STATUS_TAG_FINAL) begin
            final_seen[channel]++;
          end else if (record[23:16] == 8'(STATUS_APPLIED)) begin
            // After the dump of the epoch before the one named, and before
            // the dump of that epoch
            if (dump_seen[channel] && record[95:64] != dump_epoch[channel] + 1) begin
              fail($sformatf("ch %0d APPLIED record of epoch %0d after the dump of epoch %0d",
                             channel, record[95:64], dump_epoch[channel]));
            end
            applied_records++;
          end else if (record[23:16] == 8'(STATUS_STOPPED)) begin
            if ((stops_seen[channel] & 255) != int'(record[39:32])) begin
              fail($sformatf("ch %0d STOPPED status before its channel-stop record", channel));
            end
          end
        end
        REC_CHANNEL_STOP: check_stop(channel, record);
        default: fail($sformatf("unknown record kind %0d", kind));
      endcase
      case (kind)
        REC_DUMP: ;
        default: begin
          if (dump_ring.side !== '{mode: LOOP_OPEN, ring: 1'b1}) begin
            fail($sformatf("ch %0d record kind %0d with side mode %0d ring %b", channel, kind,
                           dump_ring.side.mode, dump_ring.side.ring));
          end
        end
      endcase
    end
    dump_ring.ready <= ($urandom_range(0, 99) < record_ready_percent);
  end

  task automatic check_stop(input int channel, input logic [RECORD_W-1:0] record);
    logic [ 7:0] reason;
    logic [31:0] epoch;
    logic [63:0] sample;
    reason = record[23:16];
    epoch  = record[95:64];
    sample = record[159:96];
    if (record[5:4] !== words_q[channel][W_CTRL][1:0]) begin
      fail($sformatf("ch %0d stop record band %0d", channel, record[5:4]));
    end
    if ((record & ~{{(RECORD_W - 160) {1'b0}}, {96{1'b1}}, 32'h0, 32'h00FF_1FFF}) != '0) begin
      fail($sformatf("ch %0d stop record has stray bits", channel));
    end
    stops_by_reason[reason[2:0]]++;
    case (expect_stop[channel])
      EXPECT_CONFIG: begin
        if (reason != 8'd5)
          fail($sformatf("ch %0d stop reason %0d, expected CONFIG", channel, reason));
      end
      EXPECT_COMMAND: begin
        if (reason != 8'd1)
          fail($sformatf("ch %0d stop reason %0d, expected COMMAND", channel, reason));
        if (final_seen[channel] != final_sent[channel]) begin
          fail($sformatf("ch %0d channel-stop record stops_before the FINAL statuses", channel));
        end
      end
      EXPECT_TIMEBASE: begin
        // A lost block found by the dispatch in the restart cycle itself
        // stops its channel with OVERRUN
        if (reason != 8'd3 && !(reason == 8'd2 && lost_at_restart[channel]))
          fail($sformatf("ch %0d stop reason %0d, expected TIMEBASE", channel, reason));
      end
      default: begin
        // Overrun found at dispatch, or flagged by an engine
        if (reason != 8'd2) begin
          fail($sformatf("ch %0d unexpected stop reason %0d", channel, reason));
        end else if (expect_stop[channel] != EXPECT_OVERRUN && !channel_lost(channel)) begin
          fail($sformatf("ch %0d stopped OVERRUN with lag %0d", channel, channel_lag(channel)));
        end
      end
    endcase
    if (reason == 8'd2) overrun_stops[channel]++;
    if (reason != 8'd5) begin
      logic [31:0] expected_epoch;
      logic [63:0] expected_sample;
      expected_epoch  = shadow[channel].epoch;
      expected_sample = shadow[channel].next_sample;

      // A channel left inside a block names the first sample of its epoch in
      // progress, or the block start if that epoch began before the block
      if (reason != 8'd1 && expected_sample[BLOCK_SHIFT-1:0] != '0) begin
        logic [63:0] block_start;
        block_start = {expected_sample[63:BLOCK_SHIFT], BLOCK_SHIFT'(0)};
        if (64'(shadow[channel].sample_count) >= expected_sample - block_start) begin
          expected_sample = block_start;
        end else begin
          expected_sample = expected_sample - 64'(shadow[channel].sample_count);
        end
      end
      if (resume_valid[channel]) begin
        expected_epoch  = resume_epoch[channel];
        expected_sample = resume_sample[channel];
        resume_stops++;
      end
      resume_valid[channel] = 1'b0;
      if (epoch !== expected_epoch || sample !== expected_sample) begin
        fail($sformatf(
             "ch %0d stop record epoch %0d sample %0d, expected %0d %0d",
             channel,
             epoch,
             sample,
             expected_epoch,
             expected_sample
             ));
      end
      stops_seen[channel]++;
      phase[channel] = (retires_answered[channel] == stops_seen[channel]) ? CH_IDLE : CH_STOPPING;
    end
    dump_seen[channel]   = 1'b0;
    expect_stop[channel] = EXPECT_NONE;
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic clear_model();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      phase[channel]            = CH_IDLE;
      held[channel]             = 1'b0;
      outstanding[channel]      = 1'b0;
      staged[channel]           = '0;
      looped[channel]           = '0;
      loop_written[channel]     = 1'b0;
      carrier_commanded[channel] = 1'b0;
      code_commanded[channel]   = 1'b0;
      applied_ahead[channel]    = 1'b0;
      expect_stop[channel]      = EXPECT_NONE;
      final_sent[channel]       = 0;
      final_seen[channel]       = 0;
      stops_seen[channel]       = 0;
      retires_sent[channel]     = 0;
      retires_answered[channel] = 0;
      ready_since[channel]      = 0;
      dump_seen[channel]        = 1'b0;
      overrun_stops[channel]    = 0;
      stop_epoch_plan[channel]  = -1;
      resume_valid[channel]     = 1'b0;
      run_dispatches[channel]   = 0;
      lost_at_restart[channel]  = 1'b0;
      start_held[channel]       = 1'b0;
      expected_requests[channel].delete();
      expected_side[channel].delete();
    end
    stage_jobs.delete();
  endtask

  // Core reset of the given length, at any point of the traffic
  task automatic reset_pulse(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    engines_on = 1'b0;
    ring_valid    <= '0;
    ring_newest   <= '0;
    ring_complete <= '0;

    // Transfers at the edge that lowers the reset still complete, so the
    // model is cleared from the next edge on.
    @(posedge clk);
    resets++;
    restarts++;
    clear_model();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) run_band[channel] = 0;

    // Requests held up during the reset find no port ready
    channel_window.req_valid <= 1'b1;
    stage.start_valid        <= 1'b1;
    stage.stage_valid        <= 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (channel_window.req_ready || stage.start_ready || stage.stage_ready ||
          loop_stage.ready || queue_records.ready || stage.req_valid || dump_ring.valid) begin
        fail("a port is ready or valid in reset");
      end
    end
    channel_window.req_valid <= 1'b0;
    stage.start_valid        <= 1'b0;
    stage.stage_valid        <= 1'b0;

    // Again, after the threads have dropped what they held
    clear_model();
    rst_n <= 1'b1;
  endtask

  task automatic reset_all();
    engine_clear = 1'b0;
    reset_pulse(10);
    repeat (5) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int count;
    count = 0;
    forever begin
      logic busy;
      @(posedge clk);
      busy = (stage_jobs.size() != 0);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (held[channel] || outstanding[channel] || expected_requests[channel].size() != 0 ||
            phase[channel] == CH_STOPPING || expect_stop[channel] != EXPECT_NONE) begin
          busy = 1'b1;
        end
      end
      if (!busy) break;
      if (++count > limit) begin
        fail("channels did not settle");
        $display("  stage jobs %0d, status record valid %b ready %b, dump ring valid %b ready %b",
                 stage_jobs.size(), queue_records.valid, queue_records.ready, dump_ring.valid,
                 dump_ring.ready);
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (held[channel] || outstanding[channel] || expected_requests[channel].size() != 0 ||
              phase[channel] == CH_STOPPING || expect_stop[channel] != EXPECT_NONE) begin
            $display("  ch %0d phase %s held %b outstanding %b requests %0d stop %s", channel,
                     phase[channel].name(), held[channel], outstanding[channel],
                     expected_requests[channel].size(), expect_stop[channel].name());
          end
        end
        break;
      end
    end
  endtask

  // Largest lag of the active channels on a band
  function automatic longint band_lag(input int band);
    longint lag;
    lag = -1000;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_ACTIVE && word_band(
              words_q[channel]
          ) == band && channel_lag(
              channel
          ) > lag) begin
        lag = channel_lag(channel);
      end
    end
    return lag;
  endfunction

  // Advances a band only while its slowest channel is well inside the window
  task automatic advance_paced(input int band);
    if (band_lag(band) <= 3) advance_band(band);
    else @(posedge clk);
  endtask

  task automatic set_all_bands(input logic [BLOCK_INDEX_W-1:0] newest);
    for (int band = 0; band < BANDS; band++) set_band(band, newest);
  endtask

  // Engines on until the given number of blocks more is dispatched
  task automatic run_paced(input int blocks, input int gap);
    int target;
    engines_on = 1'b1;
    target = dispatches + blocks;
    while (dispatches < target) begin
      repeat (gap) @(posedge clk);
      advance_paced($urandom_range(0, 2));
    end
    engines_on = 1'b0;
  endtask

  task automatic start_random(input int channel, input int band_override,
                              input loop_mode_e loop_mode);
    words_t words;
    logic [63:0] sample;
    int band;
    words = any_config(loop_mode);
    if (band_override >= 0) begin
      words[W_CTRL][1:0] = 2'(band_override);
      if (band_override == 1 && words[W_START_CODE_RATE] > 32'h4000_0000)
        words[W_START_CODE_RATE] = 32'h4000_0000;
    end
    write_config(channel, words);
    band = word_band(words_q[channel]);
    sample = ((64'(ring_newest[band]) - 64'($urandom_range(0, 2))) << BLOCK_SHIFT) +
        64'($urandom_range(0, 1023));
    start_channel(channel, sample, $urandom_range(0, 1000));
  endtask

  // Window: words, masks, status and refusals
  task automatic test_window();
    words_t words;
    logic [31:0] data;
    $display("tb_sched: window");
    for (int channel = 0; channel < 4; channel++) begin
      for (int word = 0; word < CFG_WORDS; word++) words[word] = $urandom();
      for (int word = 0; word < CFG_WORDS; word++) window_write(channel, word, words[word], 1'b0);
      for (int word = 0; word < 64; word++) begin
        logic [31:0] expected;
        if (word < CFG_WORDS) expected = words[word] & WORD_MASK[word];
        else if (word == 32) expected = 32'h0;
        else expected = 32'h0;
        if (word >= 33 && word <= 35) continue;
        window_read(channel, word, data);
        if (data !== expected) begin
          fail($sformatf(
               "window ch %0d word %0d read %h, expected %h", channel, word, data, expected));
        end
      end
      window_write(channel, 40, 32'hFFFF_FFFF, 1'b0);
      window_write(channel, 32, 32'hFFFF_FFFF, 1'b0);
      window_read(channel, 32, data);
      if (data !== 32'h0) fail($sformatf("status word changed by a write: %h", data));
    end

    // A start refused by the configuration checks writes a CONFIG stop record
    words = any_config(LOOP_OPEN);
    words[W_CODE] = 32'h0001_0000;
    write_config(5, words);
    start_channel(5, 64'h0, 32'd7);
    words = any_config(LOOP_OPEN);
    words[W_TAPS_LATE][31:16] = 16'sd2049;
    write_config(6, words);
    start_channel(6, 64'h0, 32'd7);
    words = any_config(LOOP_OPEN);
    words[W_CODE] = 32'(1) | (32'(255) << 16);
    words[W_START_CHIP] = '0;
    write_config(7, words);
    start_channel(7, 64'h0, 32'd7);
    repeat (50) @(posedge clk);
    window_read(5, 32, data);
    if (data[3:1] !== 3'd5) fail($sformatf("CH_STATE after a CONFIG stop: %h", data));

    // The channel counts as active from the accepted START push, before its
    // presentation, and is idle again once the START fails its checks
    words = any_config(LOOP_OPEN);
    words[W_CODE] = 32'h0001_0000;
    write_config(10, words);
    @(posedge clk);
    stage.start_queued         <= 1'b1;
    stage.start_queued_channel <= 7'd10;
    @(posedge clk);
    stage.start_queued <= 1'b0;
    window_write(10, 3, 32'h5, 1'b1);
    start_channel(10, 64'h0, 32'd7);
    repeat (50) @(posedge clk);
    window_write(10, 3, 32'h5, 1'b0);

    // Writes to an active channel are refused
    set_band(0, 54'h100);
    set_band(1, 54'h100);
    set_band(2, 54'h100);
    start_random(9, -1, LOOP_OPEN);
    window_write(9, 3, 32'h5, 1'b1);
    window_read(9, 32, data);
    if (data[0] !== 1'b1) fail($sformatf("CH_STATE of an active channel: %h", data));
    window_read(9, 34, data);
    if (data !== words_q[9][W_START_CODE_RATE]) fail("CH_CODE_RATE differs");
    window_read(9, 35, data);
    if (data !== words_q[9][W_START_CARRIER_RATE]) fail("CH_CARRIER_RATE differs");
    window_read(9, 33, data);
    if (data !== shadow[9].epoch - 1) fail("CH_EPOCH differs");
    if (NUM_CHANNELS < 128) begin
      window_read(NUM_CHANNELS, 0, data);
      if (data !== 32'h0) fail("read of a channel past NUM_CHANNELS is not zero");
    end
  endtask

  // Random traffic with stops, restarts, overruns and loop writes
  task automatic test_random(input int blocks);
    int started_channels;
    int target;
    $display("tb_sched: random");
    for (int band = 0; band < BANDS; band++) set_band(band, BLOCK_INDEX_W'(64'h1000 * (band + 1)));
    started_channels = 0;
    stop_percent = 3;
    overrun_percent = 5;
    loop_percent = 40;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      start_random(channel, -1, loop_mode_e'($urandom_range(0, 3)));
    end
    engines_on = 1'b1;
    target = dispatches + blocks;
    while (dispatches < target) begin
      repeat ($urandom_range(20, 60)) @(posedge clk);
      advance_band($urandom_range(0, 2));
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (phase[channel] == CH_IDLE && expected_requests[channel].size() == 0 &&
            !outstanding[channel] && $urandom_range(
                0, 9
            ) == 0) begin
          start_random(channel, -1, loop_mode_e'($urandom_range(0, 3)));
        end
      end
    end
    stop_percent = 0;
    overrun_percent = 0;
    engines_on = 1'b0;
    wait_idle(100000);
  endtask

  // Four engines asking together: single owner under load
  task automatic test_owners(input int blocks);
    $display("tb_sched: engines together");
    for (int band = 0; band < BANDS; band++) set_band(band, BLOCK_INDEX_W'(64'h2000 * (band + 1)));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_IDLE) start_random(channel, -1, LOOP_OPEN);
    end
    ready_align = 16;
    delay_max = 1;
    answer_delay_max = 0;
    run_paced(blocks, 8);
    wait_idle(50000);
    ready_align = 0;
    delay_max = 6;
    answer_delay_max = 4;
  endtask

  // Class order with one engine taking one block at a time
  task automatic test_priority();
    $display("tb_sched: two-class order");
    engines_on = 1'b0;
    set_all_bands(BLOCK_INDEX_W'(64'h3000));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      words_t words;
      logic [63:0] sample;
      int lag;
      if (phase[channel] != CH_IDLE) continue;
      words = band_config(0, LOOP_OPEN);
      write_config(channel, words);
      lag = (channel % 3 == 0) ? 5 : 1;
      sample = 64'(64'h3000 - lag) << BLOCK_SHIFT;
      start_channel(channel, sample, 32'd1);
    end
    wait_idle(20000);
    boundary_percent = 0;
    command_percent = 0;
    checking_priority = 1'b1;
    ready_percent = 100;
    engines_on = 1'b1;
    repeat (3000) @(posedge clk);
    engines_on = 1'b0;
    checking_priority = 1'b0;
    boundary_percent = 30;
    command_percent = 40;
    wait_idle(20000);
  endtask

  // Intact window edge: newest - 7 stops, newest - 6 runs
  task automatic test_overrun_edge();
    logic [31:0] data;
    int stops_before;
    $display("tb_sched: overrun at the window edge");
    engines_on = 1'b0;
    set_all_bands(BLOCK_INDEX_W'(64'h4000));
    for (int index = 0; index < 2; index++) begin
      words_t words;
      int channel;
      channel = NUM_CHANNELS - 1 - index;
      words   = band_config(2, LOOP_OPEN);
      write_config(channel, words);
      start_channel(channel, 64'(64'h4000 - 7 + index) << BLOCK_SHIFT, 32'd3);
    end
    repeat (200) @(posedge clk);
    stops_before = stops_by_reason[2];
    boundary_percent = 0;
    engines_on = 1'b1;
    repeat (400) @(posedge clk);
    engines_on = 1'b0;
    boundary_percent = 30;
    if (stops_by_reason[2] != stops_before + 1) begin
      fail($sformatf(
           "%0d OVERRUN stops at the window edge, expected 1", stops_by_reason[2] - stops_before));
    end
    if (phase[NUM_CHANNELS-2] != CH_ACTIVE || !shadow[NUM_CHANNELS-2].started) begin
      fail("channel at newest - 6 was not run");
    end
    window_read(NUM_CHANNELS - 1, 32, data);
    if (data[15:8] !== 8'(overrun_stops[NUM_CHANNELS-1]) || data[3:1] !== 3'd2) begin
      fail($sformatf("CH_STATE after an overrun: %h", data));
    end
    if (status.overrun_count !== 32'(stops_by_reason[2])) begin
      fail($sformatf("OVERRUN_COUNT %0d, expected %0d", status.overrun_count, stops_by_reason[2]));
    end
    wait_idle(20000);
  endtask

  // Fixed codes of the slew and start tests, as length and periods
  localparam int SLEW_LENGTHS[3] = '{512, 4, 3};
  localparam int SLEW_PERIODS[3] = '{1, 128, 171};
  localparam int START_LENGTHS[2] = '{1023, 4};
  localparam int START_PERIODS[2] = '{1, 255};

  // Slews on minimum-length epochs and short codes, both directions
  task automatic test_slew(input int count);
    int done;
    $display("tb_sched: slew positioning");
    engines_on = 1'b0;
    set_all_bands(BLOCK_INDEX_W'(64'h5000));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_IDLE) begin
        words_t words;
        int length;
        int periods;
        if (channel % 4 < 3) begin
          length  = SLEW_LENGTHS[channel%4];
          periods = SLEW_PERIODS[channel%4];
        end else begin
          length  = $urandom_range(17, 16383);
          periods = (512 + length - 1) / length;
        end
        words = random_config(2, length, periods, LOOP_OPEN);

        // Starts with exactly the minimum left and a start fraction
        if (slew_fraction_percent > 0 && channel % 8 < 2) begin
          words[W_START_CHIP]     = words[W_START_CHIP] & 32'h00FF_0000;
          words[W_START_FRACTION] = 32'h4000_0000;
        end
        write_config(channel, words);
        start_channel(channel, 64'(64'h5000) << BLOCK_SHIFT, 32'd10);
      end
    end
    command_percent = 100;
    slew_percent = 100;
    boundary_percent = 100;
    engines_on = 1'b1;
    done = slews_checked;
    while (slews_checked < done + count) begin
      repeat (50) @(posedge clk);
      advance_paced(2);
    end
    engines_on = 1'b0;
    command_percent = 40;
    slew_percent = 20;
    boundary_percent = 30;
    wait_idle(50000);
  endtask

  // First epochs one chip short of, exactly at and one chip past the
  // minimum, each with a zero and a nonzero start fraction
  task automatic test_start_minimum(input int blocks);
    $display("tb_sched: start at the minimum epoch length");
    engines_on = 1'b0;
    set_all_bands(BLOCK_INDEX_W'(64'h5800));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_IDLE) begin
        words_t words;
        int band;
        int length;
        int periods;
        int left;
        int whole_periods;
        int choice;
        logic [63:0] sample;

        band   = channel % BANDS;
        choice = $urandom_range(0, 2);
        if (choice < 2) begin
          length  = START_LENGTHS[choice];
          periods = START_PERIODS[choice];
        end else begin
          length  = $urandom_range(3, 700);
          periods = (min_chips(band) + length) / length + $urandom_range(0, 2);
        end
        left = min_chips(band) + ((channel / (2 * BANDS)) % 3) - 1;
        whole_periods = (left + length - 1) / length;

        words = random_config(band, length, periods, LOOP_OPEN);
        words[W_START_CHIP][13:0] = 14'(whole_periods * length - left);
        words[W_START_CHIP][31:24] = 8'(periods - whole_periods);
        words[W_START_FRACTION] = ((channel / BANDS) % 2 == 0) ? 32'h0 :
            32'($urandom_range(1, 32'hFFFF_FFFF));
        write_config(channel, words);
        sample = (64'(ring_newest[band]) << BLOCK_SHIFT) + 64'($urandom_range(0, 1023));
        start_channel(channel, sample, $urandom_range(0, 1000));
      end
    end

    run_paced(blocks, 30);
    wait_idle(50000);
  endtask

  // Loop and command stages naming the same epoch in every mode
  task automatic test_merge(input int blocks);
    $display("tb_sched: stage merge");
    set_all_bands(BLOCK_INDEX_W'(64'h6000));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_IDLE) start_random(channel, -1, loop_mode_e'(channel % 4));
    end
    loop_percent = 100;
    command_percent = 60;
    slew_percent = 10;
    run_paced(blocks, 30);
    loop_percent = 0;
    command_percent = 40;
    slew_percent = 20;
    wait_idle(50000);
  endtask

  // Stops named by STOP commands, with queued statuses around them
  task automatic test_stop();
    int stops_before;
    $display("tb_sched: stops");
    set_all_bands(BLOCK_INDEX_W'(64'h7000));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_IDLE) start_random(channel, -1, LOOP_OPEN);
      stop_epoch_plan[channel] = int'(shadow[channel].epoch) + $urandom_range(0, 3);
    end
    stops_before = stops_by_reason[1];
    boundary_percent = 60;
    engines_on = 1'b1;
    for (int round = 0; round < 200; round++) begin
      repeat (20) @(posedge clk);
      advance_paced($urandom_range(0, 2));
    end
    engines_on = 1'b0;
    boundary_percent = 30;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) stop_epoch_plan[channel] = -1;
    wait_idle(50000);
    if (stops_by_reason[1] == stops_before) fail("no COMMAND stop happened");
    $display("tb_sched: %0d COMMAND stops", stops_by_reason[1] - stops_before);
  endtask

  // One-cycle restart, which stops every active channel with TIMEBASE
  task automatic restart_raise();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      lost_at_restart[channel] = phase[channel] == CH_ACTIVE && channel_lost(channel);
    end
    restart_pulse <= 1'b1;
    ring_valid    <= '0;
    ring_newest   <= '0;
  endtask

  // Model update at the edge that takes the restart
  task automatic restart_taken();
    restart_pulse <= 1'b0;
    restarts++;
    engines_on = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      held[channel] = 1'b0;
      if (phase[channel] == CH_ACTIVE && expect_stop[channel] == EXPECT_NONE) begin
        expect_stop[channel] = EXPECT_TIMEBASE;
        expected_requests[channel].push_back('{STAGE_RETIRE, 32'h0});
      end
    end
  endtask

  task automatic timebase_restart();
    restart_raise();
    @(posedge clk);
    restart_taken();
  endtask

  // Timebase restart with every channel active and some held
  task automatic test_timebase();
    int stops_before;
    int active_before;
    $display("tb_sched: timebase restart");
    set_all_bands(BLOCK_INDEX_W'(64'h8000));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_IDLE) start_random(channel, -1, LOOP_OPEN);
    end
    engines_on = 1'b1;
    repeat (300) @(posedge clk);
    active_before = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_ACTIVE) active_before++;
    end
    @(posedge clk);
    stops_before = stops_by_reason[3];
    timebase_restart();
    wait_idle(50000);
    if (stops_by_reason[3] - stops_before < active_before - NUM_ENGINES) begin
      fail($sformatf(
           "%0d TIMEBASE stops for %0d active channels",
           stops_by_reason[3] - stops_before,
           active_before
           ));
    end
    if (status.active_channels !== 8'd0) begin
      fail($sformatf("ACTIVE_CHANNELS %0d after the restart", status.active_channels));
    end
    $display("tb_sched: %0d TIMEBASE stops", stops_by_reason[3] - stops_before);

    // Channels start again in the new timebase
    set_all_bands(BLOCK_INDEX_W'(64'h20));
    for (int channel = 0; channel < NUM_CHANNELS; channel += 3) begin
      start_random(channel, -1, LOOP_OPEN);
    end
    engines_on = 1'b1;
    for (int round = 0; round < 30; round++) begin
      repeat (40) @(posedge clk);
      advance_band($urandom_range(0, 2));
    end
    engines_on = 1'b0;
    wait_idle(50000);
  endtask

  // Restarts while engines hold blocks whose dumps have been taken and whose
  // write-backs are held back. Each stop record names the epoch after the
  // dump and the first sample of that epoch.
  task automatic test_restart_cut();
    int stops_before;
    int resume_before;
    $display("tb_sched: restarts after dumps of cut blocks");
    boundary_percent    = 100;
    writeback_delay_max = 60;
    resume_before       = resume_stops;
    for (int round = 0; round < 6; round++) begin
      set_all_bands(BLOCK_INDEX_W'(64'h8000 + 64'h100 * round));
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (phase[channel] == CH_IDLE) start_random(channel, -1, loop_mode_e'(channel % 4));
      end
      loop_percent = 50;
      engines_on   = 1'b1;
      repeat ($urandom_range(8, 20)) begin
        repeat (20) @(posedge clk);
        advance_paced($urandom_range(0, 2));
      end
      repeat ($urandom_range(0, 40)) @(posedge clk);
      stops_before = stops_by_reason[3];
      timebase_restart();
      wait_idle(50000);
      loop_percent = 0;
      if (stops_by_reason[3] == stops_before) fail("no TIMEBASE stop after the restart");
    end
    boundary_percent    = 30;
    writeback_delay_max = 0;
    if (resume_stops == resume_before) fail("no stop record followed a dump of a cut block");
    $display("tb_sched: %0d stop records after a dump of a cut block", resume_stops - resume_before);
  endtask

  // A START pushed before a restart and applied after it, or being applied
  // across it. Its channel is stopped with TIMEBASE at the start sample and
  // epoch, without a dispatch, and is idle afterwards.
  task automatic start_across_restart(input int channel, input int delay, input logic queued_only);
    words_t words;
    logic [63:0] sample;
    logic [31:0] epoch;
    logic restarted;
    logic raised;
    int cycles;
    int band;

    words = any_config(LOOP_OPEN);
    write_config(channel, words);
    band   = word_band(words);
    sample = ((64'(ring_newest[band]) + 3) << BLOCK_SHIFT) + 64'($urandom_range(0, 1023));
    epoch  = $urandom();
    phase[channel] = CH_STARTING;

    // Push, as the command queue reports it
    @(posedge clk);
    stage.start_queued         <= 1'b1;
    stage.start_queued_channel <= 7'(channel);
    @(posedge clk);
    stage.start_queued <= 1'b0;

    restarted = 1'b0;
    if (queued_only) begin
      repeat (delay) @(posedge clk);
      timebase_restart();
      restarted = 1'b1;
    end

    stage.start_valid   <= 1'b1;
    stage.start_channel <= 7'(channel);
    stage.start_sample  <= sample;
    stage.start_epoch   <= epoch;
    do @(posedge clk); while (!stage.start_ready);
    stage.start_valid <= 1'b0;

    // Restart while the START is positioned, unless it is done first
    cycles = 0;
    raised = 1'b0;
    forever begin
      if (!restarted && !raised && cycles == delay) begin
        restart_raise();
        raised = 1'b1;
      end
      @(posedge clk);
      if (raised && !restarted) begin
        restart_taken();
        restarted = 1'b1;
      end
      if (stage.start_done) break;
      if (++cycles > 5000) begin
        fail($sformatf("ch %0d start_done missing", channel));
        return;
      end
    end
    if (stage.start_ok !== 1'b1) fail($sformatf("ch %0d START refused", channel));

    run_band[channel]     = band;
    shadow[channel]       = start_reference(words_q[channel], sample, epoch);
    mode[channel]         = LOOP_OPEN;
    loop_written[channel] = 1'b0;
    applied_ahead[channel] = 1'b0;
    dump_seen[channel]    = 1'b0;
    expected_requests[channel].push_back('{STAGE_NEXT, epoch});
    if (restarted) begin
      phase[channel]       = CH_STOPPING;
      expect_stop[channel] = EXPECT_TIMEBASE;
      expected_requests[channel].push_back('{STAGE_RETIRE, 32'h0});
    end else begin
      expect_stop[channel] = EXPECT_NONE;
      phase[channel]       = CH_ACTIVE;
      timebase_restart();
    end
  endtask

  task automatic test_restart_start();
    int stops_before;
    $display("tb_sched: restarts with STARTs pushed and not yet applied");
    for (int round = 0; round < 8; round++) begin
      int channel;
      set_all_bands(BLOCK_INDEX_W'(64'h8000 + 64'h100 * round));
      for (int other = 0; other < NUM_CHANNELS; other += 2) begin
        if (phase[other] == CH_IDLE) start_random(other, -1, LOOP_OPEN);
      end
      engines_on = 1'b1;
      repeat (5) begin
        repeat (20) @(posedge clk);
        advance_paced($urandom_range(0, 2));
      end
      channel      = 2 * $urandom_range(0, NUM_CHANNELS / 2 - 1) + 1;
      stops_before = stops_by_reason[3];
      start_across_restart(channel, (round % 2 == 0) ? $urandom_range(0, 3) : $urandom_range(0, 40),
                           round % 2 == 0);
      wait_idle(50000);
      if (stops_by_reason[3] == stops_before) fail("no TIMEBASE stop after the restart");
      if (phase[channel] != CH_IDLE) fail($sformatf("ch %0d not idle after the restart", channel));
      if (status.active_channels !== 8'd0) begin
        fail($sformatf("ACTIVE_CHANNELS %0d after the restart", status.active_channels));
      end
    end

    // The channels start and run again in the new timebase
    set_all_bands(BLOCK_INDEX_W'(64'h40));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      start_random(channel, -1, LOOP_OPEN);
    end
    stops_before = stops_by_reason[3];
    run_paced(4 * NUM_CHANNELS, 20);
    wait_idle(50000);
    if (stops_by_reason[3] != stops_before) fail("a channel started after the restart stopped");
  endtask

  function automatic int before_wrap();
    int count = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_ACTIVE && shadow[channel].epoch[31]) count++;
    end
    return count;
  endfunction

  // Epoch numbers that wrap from 2^32 - 1 to 0 in mid-run
  task automatic test_epoch_wrap();
    $display("tb_sched: epoch numbers across 2^32");
    set_all_bands(BLOCK_INDEX_W'(64'h7000));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      words_t words;
      int band;
      words = any_config(loop_mode_e'(channel % 4));
      write_config(channel, words);
      band = word_band(words_q[channel]);
      start_channel(channel, ((64'(ring_newest[band]) - 64'($urandom_range(0, 1))) << BLOCK_SHIFT) +
                    64'($urandom_range(0, 1023)), 32'hFFFF_FFFF - $urandom_range(0, 2));
    end
    boundary_percent = 100;
    loop_percent     = 60;

    // Long epochs need many blocks to reach the wrap, so run until every
    // channel has passed it, within a bound
    for (int round = 0; round < 64 && before_wrap() != 0; round++) begin
      run_paced(8 * NUM_CHANNELS, 20);
    end
    loop_percent     = 0;
    boundary_percent = 30;
    wait_idle(50000);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_ACTIVE && shadow[channel].epoch[31]) begin
        fail($sformatf("ch %0d did not reach past the wrap (epoch %0d)", channel,
                       shadow[channel].epoch));
      end
    end
  endtask

  // STARTs refused by the configuration checks, each on another band than
  // the channel's run before it
  task automatic test_refused_band();
    int changes_before;
    $display("tb_sched: refused STARTs on a new band");
    set_all_bands(BLOCK_INDEX_W'(64'hA000));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (phase[channel] == CH_IDLE) start_random(channel, channel % BANDS, LOOP_OPEN);
    end
    engines_on = 1'b1;
    for (int round = 0; round < 20; round++) begin
      repeat (20) @(posedge clk);
      advance_paced($urandom_range(0, 2));
    end
    @(posedge clk);
    timebase_restart();
    wait_idle(50000);

    changes_before = refused_band_changes;
    set_all_bands(BLOCK_INDEX_W'(64'h40));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      words_t words;
      int band;
      band  = (run_band[channel] + 1 + (channel / BANDS) % 2) % BANDS;
      words = band_config(band, LOOP_OPEN);
      if (channel % 2 == 0) begin
        words[W_CODE][23:16] = 8'h0;
      end else begin
        words[W_START_CHIP][13:0] = words[W_CODE][13:0];
      end
      write_config(channel, words);
      start_channel(channel, (64'h40 << BLOCK_SHIFT) + 64'($urandom_range(0, 1023)),
                    $urandom_range(0, 1000));
    end
    wait_idle(50000);
    if (refused_band_changes - changes_before != NUM_CHANNELS) begin
      fail($sformatf("%0d of %0d refused STARTs checked on a new band",
                     refused_band_changes - changes_before, NUM_CHANNELS));
    end
    $display("tb_sched: %0d refused STARTs checked, %0d on a new band", refused_band_checks,
             refused_band_changes);
  endtask

  // Cycles of the newest start pulse and of each band's first completion,
  // as the scheduler sees them
  longint started_cycle = -1;
  longint band_first_cycle[BANDS];

  always @(posedge clk) begin
    if (rst_n && dut.started) started_cycle = cycle;
    for (int band = 0; band < BANDS; band++) begin
      if (rst_n && dut.band_first_any[band]) band_first_cycle[band] = cycle;
    end
  end

  // One START whose start pulse comes the given number of cycles after the first
  // block completion of a new timebase, with its start sample in the first
  // block or the one after it
  localparam int SWEEP_SPAN = 10;
  localparam int SWEEP_BLOCKS = 4;

  task automatic start_first_trial(input int band, input words_t words, input int target,
                                   input int later, inout int start_delay,
                                   inout int first_delay, output int offset);
    int channel;
    int wait_cycles;
    longint handshake;
    longint first_block;
    logic [63:0] sample;

    channel = (band + 3 * (target + SWEEP_SPAN) + later) % NUM_CHANNELS;
    timebase_restart();
    wait_idle(50000);
    write_config(channel, words);
    first_block = 64'h40 + longint'(band) * 64'h1000;
    sample = ((64'(first_block) + 64'(later)) << BLOCK_SHIFT) + 64'($urandom_range(0, 1023));
    started_cycle = -1;
    band_first_cycle[band] = -1;
    engines_on = 1'b1;
    wait_cycles = start_delay - target - first_delay;
    if (wait_cycles < 0) wait_cycles = 0;
    handshake = -1;
    fork
      start_channel(channel, sample, $urandom());
      begin
        do @(posedge clk); while (!(stage.start_valid && stage.start_ready));
        handshake = cycle;
        repeat (wait_cycles) @(posedge clk);
        advance_band(band);
      end
    join
    while (started_cycle < 0 || band_first_cycle[band] < 0) @(posedge clk);
    offset = int'(started_cycle - band_first_cycle[band]);
    start_delay = int'(started_cycle - handshake);
    first_delay = int'(band_first_cycle[band] - handshake) - wait_cycles;

    // The channel runs from its first block on. A staged slew can hold it
    // for up to about 1,030 cycles.
    repeat (SWEEP_BLOCKS) begin
      repeat (60) @(posedge clk);
      advance_band(band);
    end
    for (int wait_cycle = 0; wait_cycle < 3000; wait_cycle++) begin
      if (run_dispatches[channel] >= SWEEP_BLOCKS + 1 - later) break;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    engines_on = 1'b0;
    if (run_dispatches[channel] == 0) begin
      fail($sformatf("band %0d start at %0d: ch %0d never dispatched", band, offset, channel));
    end else if (run_first_block[channel] != first_block + later) begin
      fail($sformatf("band %0d start at %0d: ch %0d first block %0h, expected %0h", band, offset,
                     channel, run_first_block[channel], first_block + later));
    end else if (run_dispatches[channel] < SWEEP_BLOCKS + 1 - later) begin
      fail($sformatf("band %0d start at %0d: ch %0d ran %0d blocks of %0d", band, offset, channel,
                     run_dispatches[channel], SWEEP_BLOCKS + 1 - later));
    end
    if (phase[channel] != CH_ACTIVE) begin
      fail($sformatf("band %0d start at %0d: ch %0d stopped", band, offset, channel));
    end
  endtask

  // Start pulses swept cycle by cycle across the first completion
  task automatic test_start_first();
    $display("tb_sched: starts across the first block completion");
    boundary_percent = 0;
    for (int band = 0; band < BANDS; band++) begin
      words_t words;
      int start_delay;
      int first_delay;
      logic [2*SWEEP_SPAN:0] covered[2];

      // An LFSR code whose start chip takes about 50 cycles to position
      do begin
        words = random_config(band, 1023, 1, LOOP_OPEN);
        words[W_CTRL][3:2] = 2'b00;
        words[W_START_CHIP] = 32'd800;
      end while (!config_valid(words));
      start_delay = 60;
      first_delay = 2;
      covered = '{default: '0};
      for (int later = 0; later < 2; later++) begin
        for (int target = -SWEEP_SPAN; target <= SWEEP_SPAN; target++) begin
          for (int attempt = 0; attempt < 3 && !covered[later][target+SWEEP_SPAN]; attempt++) begin
            int offset;
            start_first_trial(band, words, target, later, start_delay, first_delay, offset);
            if (offset >= -SWEEP_SPAN && offset <= SWEEP_SPAN) begin
              covered[later][offset+SWEEP_SPAN] = 1'b1;
            end
          end
        end
        if (covered[later] != '1) begin
          fail($sformatf("band %0d: start offsets %b not reached", band, ~covered[later]));
        end
      end
    end
    timebase_restart();
    wait_idle(50000);
    boundary_percent = 30;
  endtask

  // Epochs that end on the last sample of every block, with restarts,
  // overruns and STOPs around those ends
  task automatic test_block_epochs(input int rounds);
    int reports_before;
    int rereads_before;
    int retries_before;
    int target;
    int stops_before[8];
    $display("tb_sched: epochs ending on every block's last sample");
    reports_before   = reports;
    rereads_before   = start_rereads;
    retries_before   = report_retries;
    stops_before     = stops_by_reason;
    block_end        = 1'b1;
    boundary_percent = 100;
    for (int round = 0; round < rounds; round++) begin
      set_all_bands(BLOCK_INDEX_W'(64'h8000 + 64'h100 * round));
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (phase[channel] == CH_IDLE) start_random(channel, -1, loop_mode_e'(channel % 4));
      end
      loop_percent          = 50;
      request_ready_percent = (round % 2 == 0) ? 10 : 70;
      stop_percent          = (round % 2 == 1) ? 2 : 0;
      overrun_percent       = (round % 3 == 2) ? 5 : 0;
      engines_on            = 1'b1;
      target                = dispatches + 12 * NUM_CHANNELS;
      for (int step = 0; dispatches < target; step++) begin
        if (step == 20 * NUM_CHANNELS) begin
          fail($sformatf("round %0d: %0d of %0d blocks dispatched", round,
                         dispatches - target + 12 * NUM_CHANNELS, 12 * NUM_CHANNELS));
          for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
            if (phase[channel] == CH_ACTIVE) begin
              $display("  ch %0d held %b outstanding %b ahead %b requests %0d lag %0d stop %s",
                       channel, held[channel], outstanding[channel], applied_ahead[channel],
                       expected_requests[channel].size(), channel_lag(channel),
                       expect_stop[channel].name());
            end
          end
          break;
        end
        repeat (20) @(posedge clk);
        advance_paced($urandom_range(0, 2));
      end
      engines_on = 1'b0;
      stop_percent    = 0;
      overrun_percent = 0;
      case (round % 3)
        0: begin
          repeat ($urandom_range(0, 40)) @(posedge clk);
          timebase_restart();
        end
        1: begin
          // The channels catch up and wait for their next block. Eight
          // blocks then come faster than the engines take them, so most
          // channels find their next block lost at dispatch, and no block is
          // taken more than seven behind.
          engines_on = 1'b1;
          repeat (3000) @(posedge clk);
          repeat (8) begin
            for (int band = 0; band < BANDS; band++) advance_band(band);
          end
          repeat (2000) @(posedge clk);
          engines_on = 1'b0;
        end
        default: ;
      endcase

      // A dispatch left waiting for an engine is dropped before the next
      // round moves the ring on
      if (round % 3 != 0) timebase_restart();
      wait_idle(50000);
      loop_percent          = 0;
      request_ready_percent = 70;
    end
    block_end        = 1'b0;
    boundary_percent = 30;
    if (reports == reports_before) fail("no stage applied at a block end was reported");
    if (start_rereads == rereads_before) fail("no START block was read twice");
    if (report_retries == retries_before) fail("no report met a full request queue");
    if (rounds >= 2 && stops_by_reason[1] == stops_before[1]) fail("no COMMAND stop");
    if (rounds >= 2 && stops_by_reason[2] == stops_before[2]) fail("no OVERRUN stop");
    if (stops_by_reason[3] == stops_before[3]) fail("no TIMEBASE stop");
    $display("tb_sched: %0d stages reported ahead of dispatch, %0d START blocks read twice",
             reports - reports_before, start_rereads - rereads_before);
  endtask

  // Core reset in mid-traffic, and a window access in the first cycle after
  task automatic test_reset();
    logic [31:0] data;
    logic error;
    $display("tb_sched: core reset in mid-traffic");
    for (int round = 0; round < 4; round++) begin
      for (int band = 0; band < BANDS; band++) begin
        set_band(band, BLOCK_INDEX_W'(64'h9000 + 64'h100 * round));
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        start_random(channel, -1, loop_mode_e'($urandom_range(0, 3)));
      end
      loop_percent = 30;
      stop_percent = 2;
      engines_on   = 1'b1;
      repeat ($urandom_range(
          10, 60
      )) begin
        repeat (20) @(posedge clk);
        advance_paced($urandom_range(0, 2));
      end
      reset_pulse($urandom_range(1, 6));

      // The release edge also presents the request
      window_access(1'b1, round, 3, 32'h0000_0ABC + round, data, error, 1'b1);
      if (error !== 1'b0) fail("window write in the first cycle after reset refused");
      window_read(round, 3, data);
      if (data !== 32'h0000_0ABC + round) begin
        fail($sformatf("window word after reset %h", data));
      end
      loop_percent = 0;
      stop_percent = 0;
    end
    reset_all();
  endtask

  // Occupancy counters
  task automatic test_occupancy();
    longint busy_before;
    longint total_before;
    $display("tb_sched: occupancy counters");
    @(posedge clk);
    engine_clear <= 1'b1;
    @(posedge clk);
    engine_clear <= 1'b0;
    repeat (3) @(posedge clk);
    total_before = status.total[0];
    if (total_before > 4) fail($sformatf("total count %0d after a clear", total_before));
    busy_before = status.busy[0];
    repeat (100) @(posedge clk);
    if (status.total[0] - total_before != 100) begin
      fail($sformatf("total count advanced %0d in 100 cycles", status.total[0] - total_before));
    end
    if (status.busy[0] != busy_before) fail("busy count moved while the engine was idle");
    for (int engine = NUM_ENGINES; engine < ENGINES_MAX; engine++) begin
      if (status.total[engine] != 0) fail($sformatf("absent engine %0d counts", engine));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    engine_clear = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("JOBS=%d", engine_jobs)) engine_jobs = 1;
    block_end = $test$plusargs("block_end");
    reset_all();

    if (test_name == "all" || test_name == "window") test_window();
    if (test_name == "all" || test_name == "overrun") begin
      reset_all();
      test_overrun_edge();
    end
    if (test_name == "all" || test_name == "priority") begin
      reset_all();
      test_priority();
    end
    if (test_name == "all" || test_name == "slew") begin
      reset_all();
      test_slew(300);
    end
    if (test_name == "slew_fraction") begin
      reset_all();
      slew_fraction_percent = 50;
      test_slew(300);
    end
    if (test_name == "start_minimum") begin
      reset_all();
      test_start_minimum(1500);
    end
    if (test_name == "all" || test_name == "merge") begin
      reset_all();
      test_merge(1500);
    end
    if (test_name == "all" || test_name == "stop") begin
      reset_all();
      test_stop();
    end
    if (test_name == "all" || test_name == "owners") begin
      reset_all();
      test_owners(3000);
    end
    if (test_name == "all" || test_name == "random") begin
      reset_all();
      test_random(4000);
    end
    if (test_name == "all" || test_name == "timebase") begin
      reset_all();
      test_timebase();
    end
    if (test_name == "refused_band") begin
      reset_all();
      test_refused_band();
    end
    if (test_name == "restart_cut") begin
      reset_all();
      test_restart_cut();
    end
    if (test_name == "restart_start") begin
      reset_all();
      test_restart_start();
    end
    if (test_name == "epoch_wrap") begin
      reset_all();
      test_epoch_wrap();
    end
    if (test_name == "block_epochs") begin
      reset_all();
      test_block_epochs(6);
    end
    if (test_name == "start_first") begin
      reset_all();
      test_start_first();
    end
    if (test_name == "all" || test_name == "reset") begin
      reset_all();
      test_reset();
    end
    engines_on = 1'b0;
    wait_idle(100000);
    test_occupancy();

    $display(
        "tb_sched: %0d dispatches (%0d in one cycle, %0d in consecutive cycles), %0d write-backs, %0d dumps",
        dispatches, same_cycle_dispatches, consecutive_dispatches, writebacks, dumps_seen_total);
    $display("tb_sched: %0d merges checked (%0d with loop fields), %0d slews, %0d class checks",
             merges_checked, loop_merges, slews_checked, priority_checks);
    $display("tb_sched: stops COMMAND %0d OVERRUN %0d TIMEBASE %0d CONFIG %0d", stops_by_reason[1],
             stops_by_reason[2], stops_by_reason[3], stops_by_reason[5]);
    $display("tb_sched: %0d dumps of channels with DUMP_ENABLE clear", ring_off_dumps);
    $display("tb_sched: %0d reports ahead of dispatch, %0d START blocks read twice", reports,
             start_rereads);
    $display("tb_sched: %0d APPLIED records, %0d reports retried for a full request queue",
             applied_records, report_retries);
    if (dumps_seen_total > 100 && ring_off_dumps == 0) begin
      fail("no dump of a channel with DUMP_ENABLE clear reached the ring port");
    end
    if (errors == 0) begin
      $display("PASS tb_sched %s", test_name);
      $finish;
    end else begin
      $display("FAIL tb_sched %s: %0d errors", test_name, errors);
      $fatal(1, "tb_sched failed");
    end
  end

endmodule
