// ============================================================================
// tb_ring.sv : unit testbench of the sample rings
// ============================================================================

module tb_ring #(
    parameter int NUM_ENGINES = 2,
    parameter int RUN_CYCLES  = 500000
);
  import kg_pkg::*;

  localparam int PORTS = NUM_ENGINES + 1;
  localparam int PORT_ACQ = NUM_ENGINES;
  localparam int READ_LATENCY = 2;
  localparam int SAMPLE_SPACING = 12;
  localparam int LANE_W = $clog2(LANES_PER_WORD);
  localparam int BLOCK_WORD_W = BLOCK_SHIFT - LANE_W;

  // Status shows a word at most this many edges after its last sample is taken
  localparam int STATUS_DELAY_MAX = 4;

  localparam int RESET_CYCLES = 8;
  localparam int DRAIN_CYCLES = 120000;
  localparam longint WATCHDOG_CYCLES = longint'(RUN_CYCLES) + DRAIN_CYCLES + 1000;
  localparam int ERRORS_SHOWN = 20;

  typedef enum int {
    READ_FULL,
    READ_BURST,
    READ_SLOW,
    READ_SPARSE,
    READ_PROBE
  } read_mode_e;

  // ==========================================================================
  // Clock, interfaces and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  kg_if_timebase timebase ();
  kg_if_band_sample #(.WIDTH(CODE_W)) band_in[BANDS] ();
  kg_if_ring_status status ();
  kg_if_ring_read engine_port[NUM_ENGINES] ();
  kg_if_ring_read acq_port ();

  kg_ring #(
      .NUM_ENGINES(NUM_ENGINES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .timebase   (timebase),
      .l1_in      (band_in[0]),
      .g1_in      (band_in[1]),
      .l5_in      (band_in[2]),
      .status     (status),
      .engine_port(engine_port),
      .acq_port   (acq_port)
  );

  // Driven signals
  logic                                   restart = 1'b0;
  logic [BANDS-1:0]                       sample_valid = '0;
  logic [BANDS-1:0]                       sample_first = '0;
  logic [BANDS-1:0][         INDEX_W-1:0] sample_index = '0;
  logic [BANDS-1:0][        2*CODE_W-1:0] sample_value = '0;
  logic [PORTS-1:0]                       req_valid = '0;
  logic [PORTS-1:0][          BAND_W-1:0] req_band = '0;
  logic [PORTS-1:0][RING_WORD_ADDR_W-1:0] req_word = '0;

  // Observed signals
  logic [PORTS-1:0]                       req_ready;
  logic [PORTS-1:0]                       rsp_valid;
  logic [PORTS-1:0][          WORD_W-1:0] rsp_data;

  assign timebase.restart     = restart;
  assign timebase.open        = 1'b1;
  assign timebase.first_count = '0;
  assign timebase.count       = '0;

  for (genvar band = 0; band < BANDS; band++) begin : gen_band
    assign band_in[band].valid   = sample_valid[band];
    assign band_in[band].first   = sample_first[band];
    assign band_in[band].index   = sample_index[band];
    assign band_in[band].i       = sample_value[band][CODE_W-1:0];
    assign band_in[band].q       = sample_value[band][2*CODE_W-1:CODE_W];
    assign band_in[band].blanked = 1'b0;
  end

  for (genvar port = 0; port < NUM_ENGINES; port++) begin : gen_engine
    assign engine_port[port].req_valid = req_valid[port];
    assign engine_port[port].req_band  = req_band[port];
    assign engine_port[port].req_word  = req_word[port];
    assign req_ready[port]             = engine_port[port].req_ready;
    assign rsp_valid[port]             = engine_port[port].rsp_valid;
    assign rsp_data[port]              = engine_port[port].rsp_data;
  end

  assign acq_port.req_valid  = req_valid[PORT_ACQ];
  assign acq_port.req_band   = req_band[PORT_ACQ];
  assign acq_port.req_word   = req_word[PORT_ACQ];
  assign req_ready[PORT_ACQ] = acq_port.req_ready;
  assign rsp_valid[PORT_ACQ] = acq_port.rsp_valid;
  assign rsp_data[PORT_ACQ]  = acq_port.rsp_data;

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  longint                         cycle = 0;
  int                             errors = 0;

  // Expected samples of the current timebase, keyed by band and index
  logic            [2*CODE_W-1:0] store                   [logic   [BAND_W+INDEX_W-1:0]];

  // Word completions taken from the stimulus, oldest first
  longint                         event_cycle             [BANDS]                        [$];
  longint unsigned                event_block             [BANDS]                        [$];
  bit                             event_closes            [BANDS]                        [$];

  // Status bounds: upper from every word sent, settled from words that are
  // older than STATUS_DELAY_MAX
  bit                             upper_writing_valid     [BANDS];
  longint unsigned                upper_writing           [BANDS];
  bit                             upper_valid             [BANDS];
  longint unsigned                upper_newest            [BANDS];
  int                             upper_completions       [BANDS];
  bit                             settled_writing_valid   [BANDS];
  longint unsigned                settled_writing         [BANDS];
  bit                             settled_valid           [BANDS];
  longint unsigned                settled_newest          [BANDS];
  int                             settled_completions     [BANDS];
  int                             pulses                  [BANDS];

  // Stimulus
  bit                             band_armed              [BANDS];
  bit                             band_running            [BANDS];
  longint unsigned                first_index             [BANDS];
  longint unsigned                first_whole_block       [BANDS];
  longint unsigned                next_index              [BANDS];
  longint                         next_sample_cycle       [BANDS];
  longint                         last_sample_cycle       [BANDS];
  bit                             lockstep = 1'b0;
  longint                         lockstep_until = 0;
  int                             timebase_serial = 0;

  // Events
  longint                         restart_at              [    $];
  longint                         reset_queue             [    $];
  longint                         reset_at = 0;
  int                             reset_length = 0;
  longint                         reset_release = -1;
  bit                             draining = 1'b0;
  longint                         drain_start = 0;

  // Readers
  bit                             read_active             [PORTS];
  read_mode_e                     read_mode               [PORTS];
  int                             read_band_of            [PORTS];
  longint unsigned                read_block              [PORTS];
  int                             read_offsets            [PORTS]                        [$];
  int                             read_issued             [PORTS];
  int                             read_returned           [PORTS];
  int                             read_wait               [PORTS];
  int                             read_serial             [PORTS];
  bit                             read_clean_start        [PORTS];
  logic            [  WORD_W-1:0] read_data               [PORTS]                        [$];
  int                             returned_offsets        [PORTS]                        [$];
  longint                         response_due            [PORTS]                        [$];
  int                             idle_wait               [PORTS];
  bit                             probe_known             [PORTS];
  int                             probe_band              [PORTS];
  longint unsigned                probe_block             [PORTS];
  int                             probe_offset            [PORTS];
  logic            [  WORD_W-1:0] probe_expected          [PORTS];

  // Counters
  longint                         words_sent = 0;
  longint                         write_cycles = 0;
  int                             drops_possible = 0;
  int                             triple_completions = 0;
  int                             first_mid_word = 0;
  int                             first_on_restart = 0;
  int                             old_word_on_restart = 0;
  int                             restarts_done = 0;
  int                             resets_done = 0;
  int                             reads_done              [PORTS];
  int                             reads_intact = 0;
  int                             reads_flagged = 0;
  int                             reads_void = 0;
  int                             slot_tag_hits = 0;
  int                             flagged_mismatches = 0;
  int                             probes_checked = 0;
  int                             acq_over_engine = 0;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int pick(input int low, input int high);
    return (high <= low) ? low : low + int'($urandom % (high - low + 1));
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic logic [BAND_W+INDEX_W-1:0] key(input int band, input longint unsigned index);
    return {BAND_W'(band), INDEX_W'(index)};
  endfunction

  // Word of a block from the expected store. known is clear if a sample is missing.
  function automatic logic [WORD_W-1:0] expected_word(input int band, input longint unsigned block,
                                                      input int offset, output bit known);
    logic [WORD_W-1:0] word = '0;
    known = 1'b1;
    for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
      longint unsigned index = (block << BLOCK_SHIFT) + longint'(offset * LANES_PER_WORD + lane);
      if (store.exists(key(band, index))) begin
        word[lane*2*CODE_W+:2*CODE_W] = store[key(band, index)];
      end else begin
        known = 1'b0;
      end
    end
    return word;
  endfunction

  function automatic logic [RING_WORD_ADDR_W-1:0] ring_word(input longint unsigned block,
                                                            input int offset);
    return RING_WORD_ADDR_W'((block << BLOCK_WORD_W) + longint'(offset));
  endfunction

  function automatic void clear_timebase();
    store.delete();
    for (int band = 0; band < BANDS; band++) begin
      event_cycle[band].delete();
      event_block[band].delete();
      event_closes[band].delete();
      upper_writing_valid[band] = 1'b0;
      upper_valid[band] = 1'b0;
      upper_completions[band] = 0;
      settled_writing_valid[band] = 1'b0;
      settled_valid[band] = 1'b0;
      settled_completions[band] = 0;
      pulses[band] = 0;
      band_armed[band] = 1'b0;
    end
    timebase_serial++;
  endfunction

  // Schedules the first sample of every band of a new timebase. Aligned
  // bands share their lane and start together in lockstep for a while.
  function automatic void schedule_first(input longint earliest, input bit aligned);
    int lane = (($urandom % 5) == 0) ? 0 : pick(0, LANES_PER_WORD - 1);
    longint start = earliest + pick(0, 300);
    for (int band = 0; band < BANDS; band++) begin
      longint unsigned base = {4'h0, 28'($urandom), 32'($urandom)};
      if (!aligned) begin
        lane = (($urandom % 5) == 0) ? 0 : pick(0, LANES_PER_WORD - 1);
      end
      if (lane == 0 && ($urandom % 2) == 0) begin
        base = (base >> BLOCK_SHIFT) << BLOCK_SHIFT;
      end else begin
        base = ((base >> LANE_W) << LANE_W) + longint'(lane);
      end
      next_index[band] = base;
      band_running[band] = 1'b1;
      next_sample_cycle[band] = aligned ? start : earliest + pick(0, 300);
    end
    lockstep = aligned;
    if (aligned) begin
      lockstep_until = start + pick(5000, 40000);
    end
  endfunction

  // ==========================================================================
  // Status checks
  // ==========================================================================

  function automatic void settle_events();
    for (int band = 0; band < BANDS; band++) begin
      while (event_cycle[band].size() > 0 && event_cycle[band][0] + STATUS_DELAY_MAX < cycle) begin
        settled_writing_valid[band] = 1'b1;
        settled_writing[band] = event_block[band][0];
        if (event_closes[band][0]) begin
          settled_valid[band]  = 1'b1;
          settled_newest[band] = event_block[band][0];
          settled_completions[band]++;
        end
        void'(event_cycle[band].pop_front());
        void'(event_block[band].pop_front());
        void'(event_closes[band].pop_front());
      end
    end
  endfunction

  function automatic void check_status();
    for (int band = 0; band < BANDS; band++) begin
      bit writing_valid = status.writing_valid[band];
      bit valid = status.valid[band];
      longint unsigned writing = longint'(status.writing[band]);
      longint unsigned newest = longint'(status.newest[band]);

      if ($isunknown({status.writing_valid[band], status.valid[band], status.complete[band]})) begin
        fail($sformatf("band %0d status flags unknown", band));
        continue;
      end
      if (settled_writing_valid[band] && (!writing_valid || writing < settled_writing[band])) begin
        fail($sformatf(
             "band %0d writing %0d/%0d behind block %0d",
             band,
             writing_valid,
             writing,
             settled_writing[band]
             ));
      end
      if (writing_valid && (!upper_writing_valid[band] || writing > upper_writing[band])) begin
        fail($sformatf("band %0d writing %0d ahead of the samples sent", band, writing));
      end
      if (settled_valid[band] && (!valid || newest < settled_newest[band])) begin
        fail($sformatf(
             "band %0d newest %0d/%0d behind block %0d", band, valid, newest, settled_newest[band]
             ));
      end
      if (valid && (!upper_valid[band] || newest > upper_newest[band])) begin
        fail($sformatf("band %0d newest %0d is not a complete block", band, newest));
      end
      if (status.complete[band]) begin
        pulses[band]++;
      end
      if (pulses[band] < settled_completions[band] || pulses[band] > upper_completions[band]) begin
        fail($sformatf(
             "band %0d saw %0d completions, expected %0d to %0d",
             band,
             pulses[band],
             settled_completions[band],
             upper_completions[band]
             ));
      end
    end
  endfunction

  // Every copy is written in the same cycle, and acq goes ahead of engine 0
  function automatic void check_ready();
    if (!rst_n) begin
      if (req_ready != '0) begin
        fail("req_ready high during reset");
      end
      return;
    end
    if ($isunknown(req_ready)) begin
      fail("req_ready unknown");
      return;
    end
    for (int port = 1; port < NUM_ENGINES; port++) begin
      if (req_ready[port] != req_ready[PORT_ACQ]) begin
        fail($sformatf("engine %0d ready differs from acq ready", port));
      end
    end
    if (req_valid[PORT_ACQ]) begin
      if (req_ready[0]) begin
        fail("engine 0 ready while acq requests");
      end
      if (req_valid[0] && req_ready[PORT_ACQ]) begin
        acq_over_engine++;
      end
    end else if (req_ready[0] != req_ready[PORT_ACQ]) begin
      fail("engine 0 ready differs from acq ready");
    end
    if (!req_ready[PORT_ACQ]) begin
      write_cycles++;
    end
  endfunction

  // ==========================================================================
  // Reads
  // ==========================================================================

  function automatic void finish_read(input int port);
    int band = read_band_of[port];
    longint unsigned block = read_block[port];
    bit writing_valid = status.writing_valid[band];
    longint unsigned writing = longint'(status.writing[band]);
    bit intact = writing_valid && writing < block + RING_SLOTS;
    int mismatches = 0;
    bit all_known = 1'b1;

    read_active[port] = 1'b0;
    reads_done[port]++;
    idle_wait[port] = pick(0, 40);

    if (read_mode[port] == READ_PROBE) begin
      if (probe_known[port]) begin
        probes_checked++;
        if (read_data[port][0] !== probe_expected[port]) begin
          fail($sformatf(
               "port %0d first read after reset returned %h, expected %h",
               port,
               read_data[port][0],
               probe_expected[port]
               ));
        end
      end
      return;
    end

    if (read_serial[port] != timebase_serial) begin
      reads_void++;
      return;
    end

    for (int n = 0; n < read_data[port].size(); n++) begin
      bit known;
      logic [WORD_W-1:0] expected = expected_word(band, block, returned_offsets[port][n], known);
      all_known &= known;
      if (known && read_data[port][n] !== expected) begin
        mismatches++;
        if (intact) begin
          fail($sformatf(
               "port %0d band %0d block %0d word %0d: read %h, expected %h",
               port,
               band,
               block,
               returned_offsets[port][n],
               read_data[port][n],
               expected
               ));
        end
      end
    end

    if (intact) begin
      reads_intact++;
      if (!all_known) begin
        fail($sformatf("port %0d band %0d block %0d has samples missing", port, band, block));
      end
    end else begin
      reads_flagged++;
      flagged_mismatches += mismatches;
      if (read_clean_start[port]) begin
        slot_tag_hits++;
      end
    end
  endfunction

  // Starts a read of a block that the stimulus has completed
  function automatic void start_read(input int port);
    int bands[$];
    int band;
    longint unsigned newest;
    longint unsigned oldest;
    int choice;

    for (int candidate = 0; candidate < BANDS; candidate++) begin
      if (settled_valid[candidate]) begin
        bands.push_back(candidate);
      end
    end
    if (bands.size() == 0) begin
      idle_wait[port] = pick(10, 200);
      return;
    end
    band = bands[pick(0, bands.size()-1)];
    newest = settled_newest[band];
    oldest = (newest >= first_whole_block[band] + INTACT_BLOCKS - 1) ?
        newest - (INTACT_BLOCKS - 1) : first_whole_block[band];

    read_offsets[port].delete();
    choice = pick(0, 99);
    if (choice < 12 && newest >= first_whole_block[band] + INTACT_BLOCKS - 1) begin
      read_mode[port]  = READ_SLOW;
      read_block[port] = oldest;
    end else if (choice < 30) begin
      read_mode[port] = READ_SPARSE;
      read_block[port] = newest - longint'(pick(0, int'(newest - first_whole_block[band] < 10 ?
                                                        newest - first_whole_block[band] : 10)));
    end else if (choice < 60) begin
      read_mode[port]  = READ_BURST;
      read_block[port] = oldest + longint'(pick(0, int'(newest - oldest)));
    end else begin
      read_mode[port]  = READ_FULL;
      read_block[port] = oldest + longint'(pick(0, int'(newest - oldest)));
    end

    if (read_mode[port] == READ_SPARSE) begin
      int count = pick(1, 16);
      for (int n = 0; n < count; n++) begin
        read_offsets[port].push_back(pick(0, BLOCK_WORDS - 1));
      end
    end else begin
      for (int offset = 0; offset < BLOCK_WORDS; offset++) begin
        read_offsets[port].push_back(offset);
      end
    end

    read_band_of[port] = band;
    read_active[port] = 1'b1;
    read_issued[port] = 0;
    read_returned[port] = 0;
    read_wait[port] = 0;
    read_serial[port] = timebase_serial;
    read_clean_start[port] = !upper_writing_valid[band] ||
        upper_writing[band] < read_block[port] + RING_SLOTS;
    read_data[port].delete();
    returned_offsets[port].delete();
  endfunction

  // The RAM keeps its contents through reset, so the first read after reset
  // can expect a word of the newest block completed before it.
  function automatic void prepare_probe(input int port);
    int bands[$];
    for (int candidate = 0; candidate < BANDS; candidate++) begin
      if (settled_valid[candidate]) begin
        bands.push_back(candidate);
      end
    end
    probe_offset[port] = pick(0, BLOCK_WORDS - 1);
    probe_known[port]  = 1'b0;
    if (bands.size() > 0) begin
      probe_band[port] = bands[pick(0, bands.size()-1)];
      probe_block[port] = settled_newest[probe_band[port]];
      probe_expected[port] =
          expected_word(probe_band[port], probe_block[port], probe_offset[port], probe_known[port]);
    end else begin
      probe_band[port]  = pick(0, BANDS - 1);
      probe_block[port] = 0;
    end
  endfunction

  function automatic void start_probe(input int port);
    read_offsets[port].delete();
    read_offsets[port].push_back(probe_offset[port]);
    read_mode[port] = READ_PROBE;
    read_band_of[port] = probe_band[port];
    read_block[port] = probe_block[port];
    read_active[port] = 1'b1;
    read_issued[port] = 0;
    read_returned[port] = 0;
    read_wait[port] = 0;
    read_data[port].delete();
    returned_offsets[port].delete();
  endfunction

  function automatic int gap_after(input int port);
    case (read_mode[port])
      READ_BURST:  return 0;
      READ_FULL:   return (pick(0, 3) == 0) ? pick(1, 6) : 0;
      READ_SLOW:   return pick(100, 400);
      READ_SPARSE: return pick(0, 8);
      default:     return 0;
    endcase
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  initial begin
    longint spacing;

    for (int band = 0; band < BANDS; band++) begin
      last_sample_cycle[band] = -SAMPLE_SPACING;
      band_running[band] = 1'b0;
    end
    for (int port = 0; port < PORTS; port++) begin
      read_active[port] = 1'b0;
      idle_wait[port]   = pick(0, 50);
      reads_done[port]  = 0;
    end
    clear_timebase();

    spacing = longint'(RUN_CYCLES) / 5;
    restart_at.push_back(spacing + pick(0, int'(spacing / 2)));
    restart_at.push_back(restart_at[0] + pick(200, 3000));
    restart_at.push_back(longint'(RUN_CYCLES) - spacing / 4 + pick(0, 1000));
    reset_queue.push_back(3 * spacing + pick(0, int'(spacing / 2)));
    reset_queue.push_back(pick(1, 20));
    reset_queue.push_back(4 * spacing + spacing / 2 + pick(0, 1000));
    reset_queue.push_back(1);
    reset_at = reset_queue.pop_front();
    reset_length = int'(reset_queue.pop_front());
    schedule_first(RESET_CYCLES + 20, 1'b1);
  end

  always @(posedge clk) begin
    step();
  end

  task automatic step();
    bit restart_now;
    bit reset_now;
    int completions_now;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_ring: watchdog, %0d cycles without finishing", cycle);
    end

    restart_now = restart;
    reset_now   = !rst_n;
    if (cycle <= RESET_CYCLES) begin
      rst_n <= (cycle == RESET_CYCLES);
      if (reset_now) begin
        clear_timebase();
      end
      return;
    end

    // ------------------------------------------------------------------------
    // Observe the outputs this edge samples
    // ------------------------------------------------------------------------

    settle_events();
    check_status();
    check_ready();
    if (cycle == reset_release && req_ready[PORT_ACQ] !== 1'b1) begin
      fail("acq port not ready in the first cycle after reset");
    end

    for (int port = 0; port < PORTS; port++) begin
      if (rst_n && req_valid[port] && req_ready[port]) begin
        response_due[port].push_back(cycle + READ_LATENCY);
        read_issued[port]++;
        read_wait[port] = gap_after(port);
      end

      if (rsp_valid[port] === 1'b1) begin
        if (response_due[port].size() == 0 || response_due[port][0] != cycle) begin
          fail($sformatf("port %0d response without a request", port));
        end else begin
          void'(response_due[port].pop_front());
          read_data[port].push_back(rsp_data[port]);
          returned_offsets[port].push_back(read_offsets[port][read_returned[port]]);
          read_returned[port]++;
          if (read_returned[port] == read_offsets[port].size()) begin
            finish_read(port);
          end
        end
      end else if (rsp_valid[port] !== 1'b0) begin
        fail($sformatf("port %0d rsp_valid unknown", port));
      end else if (response_due[port].size() > 0 && response_due[port][0] == cycle) begin
        fail($sformatf("port %0d response missing", port));
        void'(response_due[port].pop_front());
      end
    end

    // ------------------------------------------------------------------------
    // Record what this edge gave the DUT
    // ------------------------------------------------------------------------

    if (reset_now) begin
      clear_timebase();
      for (int port = 0; port < PORTS; port++) begin
        read_active[port] = 1'b0;
        response_due[port].delete();
      end
    end else begin
      if (restart_now) begin
        clear_timebase();
        restarts_done++;
      end
      completions_now = 0;
      for (int band = 0; band < BANDS; band++) begin
        longint unsigned index = longint'(sample_index[band]);
        bit closes;
        if (!sample_valid[band]) begin
          continue;
        end
        last_sample_cycle[band] = cycle;
        if (!(sample_first[band] || (band_armed[band] && !restart_now))) begin
          continue;
        end
        if (sample_first[band]) begin
          band_armed[band] = 1'b1;
          first_index[band] = index;
          first_whole_block[band] = (index + BLOCK_SAMPLES - 1) >> BLOCK_SHIFT;
          if (index[LANE_W-1:0] != 0) begin
            first_mid_word++;
          end
          if (restart_now) begin
            first_on_restart++;
          end
        end
        store[key(band, index)] = sample_value[band];
        if (index[LANE_W-1:0] == LANE_W'(LANES_PER_WORD - 1)) begin
          closes = (index[BLOCK_SHIFT-1:0] == BLOCK_SHIFT'(BLOCK_SAMPLES - 1)) &&
              ((index >> BLOCK_SHIFT) >= first_whole_block[band]);
          event_cycle[band].push_back(cycle);
          event_block[band].push_back(index >> BLOCK_SHIFT);
          event_closes[band].push_back(closes);
          upper_writing_valid[band] = 1'b1;
          upper_writing[band] = index >> BLOCK_SHIFT;
          if (closes) begin
            upper_valid[band]  = 1'b1;
            upper_newest[band] = index >> BLOCK_SHIFT;
            upper_completions[band]++;
          end
          words_sent++;
          completions_now++;
        end
      end
      if (completions_now == BANDS) begin
        triple_completions++;
      end
    end

    // ------------------------------------------------------------------------
    // Drive the next edge
    // ------------------------------------------------------------------------

    begin
      longint next = cycle + 1;
      bit next_reset = (next >= reset_at && next < reset_at + reset_length);
      bit next_restart = 1'b0;
      bit old_sample_on_restart = 1'b0;
      bit word_ends = 1'b0;
      bit send[BANDS];

      if (!draining && next >= RUN_CYCLES) begin
        draining = 1'b1;
        drain_start = cycle;
      end

      // Reset and restart
      if (next == reset_at) begin
        resets_done++;
        drops_possible += BANDS;
        for (int port = 0; port < PORTS; port++) begin
          prepare_probe(port);
        end
        for (int band = 0; band < BANDS; band++) begin
          band_running[band] = 1'b0;
        end
      end
      if (!next_reset && next == reset_at + reset_length) begin
        reset_release = next;
        schedule_first(next + 1, ($urandom % 2) == 0);
        if (reset_queue.size() >= 2) begin
          reset_at = reset_queue.pop_front();
          reset_length = int'(reset_queue.pop_front());
        end
      end
      // Samples due at the next edge
      if (lockstep && next >= lockstep_until) begin
        lockstep = 1'b0;
      end
      for (int band = 0; band < BANDS; band++) begin
        send[band] = band_running[band] && next >= next_sample_cycle[band] &&
            next - last_sample_cycle[band] >= SAMPLE_SPACING && !next_reset;
        if (restart_at.size() > 0 && next + SAMPLE_SPACING >= restart_at[0] &&
            band == restarts_done % BANDS) begin
          send[band] = 1'b0;
        end
        if (send[band] && next_index[band][LANE_W-1:0] == LANE_W'(LANES_PER_WORD - 1)) begin
          word_ends = 1'b1;
        end
      end

      // Every second restart waits, for up to 400 cycles, for an edge on
      // which a sample of the old timebase closes a word. That sample must
      // be dropped.
      if (restart_at.size() > 0 && next >= restart_at[0] && !next_reset) begin
        if (restarts_done % 2 == 0 || word_ends || next >= restart_at[0] + 400) begin
          void'(restart_at.pop_front());
          next_restart = 1'b1;
          old_sample_on_restart = (restarts_done % 2 == 1) || ($urandom % 3) == 0;
          drops_possible += BANDS;
        end
      end
      rst_n   <= !next_reset;
      restart <= next_restart;

      for (int band = 0; band < BANDS; band++) begin
        if (next_restart && !old_sample_on_restart) begin
          send[band] = 1'b0;
        end
        sample_valid[band] <= send[band];
        sample_first[band] <= 1'b0;
        if (send[band]) begin
          sample_first[band] <= !band_armed[band] && !next_restart;
          sample_index[band] <= next_index[band];
          sample_value[band] <= 8'($urandom);
          if (next_restart && next_index[band][LANE_W-1:0] == LANE_W'(LANES_PER_WORD - 1)) begin
            old_word_on_restart++;
          end
          next_index[band]++;
          if (lockstep) begin
            next_sample_cycle[band] = next + SAMPLE_SPACING;
          end else if (pick(0, 499) == 0) begin
            next_sample_cycle[band] = next + pick(SAMPLE_SPACING, 400);
          end else begin
            next_sample_cycle[band] = next + pick(SAMPLE_SPACING, SAMPLE_SPACING + 3);
          end
        end
      end

      // After a restart every band starts again with a first sample. The
      // first restart, and one in four later, also carries a first sample in
      // the restart cycle.
      if (next_restart) begin
        schedule_first(next + 1, ($urandom % 2) == 0);
        if (restarts_done == 0 || ($urandom % 4) == 0) begin
          int band = restarts_done % BANDS;
          if (next - last_sample_cycle[band] >= SAMPLE_SPACING) begin
            sample_valid[band] <= 1'b1;
            sample_first[band] <= 1'b1;
            sample_index[band] <= next_index[band];
            sample_value[band] <= 8'($urandom);
            next_index[band]++;
            next_sample_cycle[band] = next + SAMPLE_SPACING;
          end
        end
      end

      // Readers
      for (int port = 0; port < PORTS; port++) begin
        bit drive = 1'b0;
        if (next_reset) begin
          // Requests during reset must not be taken
          req_valid[port] <= ($urandom % 2) == 0;
          req_band[port]  <= BAND_W'(pick(0, BANDS - 1));
          req_word[port]  <= RING_WORD_ADDR_W'($urandom);
          continue;
        end
        if (next == reset_release) begin
          start_probe(port);
        end
        if (read_active[port]) begin
          if (read_issued[port] < read_offsets[port].size()) begin
            if (read_wait[port] == 0) begin
              drive = 1'b1;
            end else begin
              read_wait[port]--;
            end
          end
        end else if (!draining) begin
          if (idle_wait[port] > 0) begin
            idle_wait[port]--;
          end else begin
            start_read(port);
            drive = read_active[port];
          end
        end
        req_valid[port] <= drive;
        if (drive) begin
          req_band[port] <= BAND_W'(read_band_of[port]);
          req_word[port] <= ring_word(read_block[port], read_offsets[port][read_issued[port]]);
        end
      end
    end

    // ------------------------------------------------------------------------
    // End of run
    // ------------------------------------------------------------------------

    if (draining) begin
      bit idle = 1'b1;
      for (int port = 0; port < PORTS; port++) begin
        idle &= !read_active[port] && response_due[port].size() == 0;
      end
      if (idle || cycle - drain_start > DRAIN_CYCLES) begin
        final_report(idle);
      end
    end
  endtask

  task automatic final_report(input bit idle);
    if (!idle) begin
      fail("readers still busy at the end of the drain");
    end
    if (write_cycles > words_sent || write_cycles + drops_possible + BANDS < words_sent) begin
      fail($sformatf("%0d write cycles for %0d words sent", write_cycles, words_sent));
    end
    for (int port = 0; port < PORTS; port++) begin
      if (reads_done[port] < 20) begin
        fail($sformatf("port %0d finished only %0d reads", port, reads_done[port]));
      end
    end
    if (slot_tag_hits == 0) begin
      fail("no read saw block k + 8 start while it read block k");
    end
    if (flagged_mismatches == 0) begin
      fail("no flagged read returned overwritten data");
    end
    if (triple_completions == 0) begin
      fail("three bands never finished a word in the same cycle");
    end
    if (first_mid_word == 0) begin
      fail("no first sample fell inside a word");
    end
    if (restarts_done < 3 || resets_done < 2) begin
      fail("restart or reset not exercised");
    end
    if (first_on_restart == 0 || old_word_on_restart == 0) begin
      fail("no first sample, or no old word end, on a restart edge");
    end
    if (probes_checked == 0) begin
      fail("no read in the first cycle after reset was checked");
    end
    if (acq_over_engine == 0) begin
      fail("acq never went ahead of engine 0");
    end

    $display("tb_ring: engines %0d, %0d cycles, %0d words, %0d write cycles", NUM_ENGINES, cycle,
             words_sent, write_cycles);
    $display(
        "tb_ring: reads intact %0d, flagged %0d (slot tag %0d, words overwritten %0d), void %0d",
        reads_intact, reads_flagged, slot_tag_hits, flagged_mismatches, reads_void);
    $display("tb_ring: restarts %0d, resets %0d, first mid-word %0d, first on restart %0d",
             restarts_done, resets_done, first_mid_word, first_on_restart);
    $display("tb_ring: old word closed on restart %0d", old_word_on_restart);
    $display("tb_ring: triple completions %0d, acq over engine 0 %0d, probes %0d",
             triple_completions, acq_over_engine, probes_checked);
    if (errors == 0) begin
      $display("tb_ring PASS");
      $finish;
    end else begin
      $fatal(1, "tb_ring FAIL: %0d errors", errors);
    end
  endtask

endmodule
