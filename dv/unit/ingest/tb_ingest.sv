// ============================================================================
// tb_ingest.sv : sample ingest testbench
// ============================================================================

module tb_ingest;
  timeunit 1ps; timeprecision 1ps;

  import kg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CORE_HIGH_PS = 870;
  localparam int CORE_LOW_PS = 869;
  localparam int ADC_NOMINAL_PS = 12219;

  // Timing bounds at the ports
  localparam int OPEN_BOUND_EDGES = 16;
  localparam int GAIN_BOUND_EDGES = 16;
  localparam int HISTOGRAM_BOUND = 8;
  localparam int AGC_STATUS_BOUND = 16;
  localparam int LOST_SLACK = 4;

  // No figure is stated for clearing CLOCK_LOST or for sample delivery. The
  // clearing gets the same slack as setting, and delivery 16 ADC periods.
  localparam int LOST_CLEAR_CYCLES = 4;
  localparam int STREAM_SLACK = 16;

  // Configuration writes that change a window are placed this far from any
  // window boundary, because no latency is stated for them.
  localparam int WINDOW_UNIT = 1024;
  localparam int WINDOW_MIDDLE = 512;
  localparam int WINDOW_GUARD = 64;

  localparam longint CYCLE_BUDGET = 4_000_000;
  localparam int ERROR_PRINTS = 30;
  localparam time DISTURB_WINDOW_PS = 200_000;

  typedef logic [CONVERTERS*ADC_W-1:0] codes_t;
  typedef logic [ADC_PATHS-1:0][GAIN_W-1:0] gains_t;
  typedef logic [CONVERTERS-1:0][HIST_BINS-1:0][HIST_COUNT_W-1:0] histogram_t;

  typedef enum int {
    CAUSE_CORE,
    CAUSE_ADC
  } cause_e;

  typedef struct {
    longint      last_cycle;
    logic [63:0] last_count;
    histogram_t  counts;
    bit          sequenced;
    bit          signalled;
  } publication_t;

  typedef struct {
    gains_t value;
    longint superseded_edge;
  } gain_change_t;

  typedef struct {
    gains_t value;
    longint expiry_cycle;
  } word_change_t;

  // ==========================================================================
  // Clocks, resets and DUT
  // ==========================================================================

  logic                  core_clk = 1'b0;
  logic                  adc_clk = 1'b0;
  logic                  core_rst_n = 1'b0;
  logic                  adc_rst_n = 1'b0;
  logic           [ 3:0] adc_l1_i = '0;
  logic           [ 3:0] adc_l1_q = '0;
  logic           [ 3:0] adc_l5 = '0;
  logic           [ 7:0] agc_l1_gain;
  logic           [ 7:0] agc_l5_gain;
  logic           [63:0] adc_count;
  logic                  adc_count_valid;
  ingest_cfg_t           cfg;
  ingest_status_t        status;
  ingest_event_t         event_pulse;

  kg_if_raw_sample raw ();
  kg_if_timebase timebase ();

  kg_ingest dut (
      .adc_clk        (adc_clk),
      .adc_rst_n      (adc_rst_n),
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .adc_l1_i       (adc_l1_i),
      .adc_l1_q       (adc_l1_q),
      .adc_l5         (adc_l5),
      .agc_l1_gain    (agc_l1_gain),
      .agc_l5_gain    (agc_l5_gain),
      .adc_count      (adc_count),
      .adc_count_valid(adc_count_valid),
      .cfg            (cfg),
      .status         (status),
      .event_pulse    (event_pulse),
      .raw            (raw),
      .timebase       (timebase)
  );

  // Core clock
  always begin
    #CORE_HIGH_PS core_clk = 1'b1;
    #CORE_LOW_PS core_clk = 1'b0;
  end

  // ADC clock, each period drawn from the current range. A stop takes
  // effect after the current period, with the clock low.
  int adc_period_min_ps = ADC_NOMINAL_PS;
  int adc_period_max_ps = ADC_NOMINAL_PS;
  bit adc_clock_stopped = 1'b0;

  initial begin
    forever begin
      int period;
      wait (!adc_clock_stopped);
      period = $urandom_range(adc_period_max_ps, adc_period_min_ps);
      #(period - period / 2) adc_clk = 1'b1;
      #(period / 2) adc_clk = 1'b0;
    end
  end

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  int errors = 0;
  string scenario;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $error("[%0t] %s", $time, message);
    end
  endfunction

  // ==========================================================================
  // ADC driver
  // ==========================================================================

  // Codes spread around mid-scale: spread 7 is uniform, spread 3 has no
  // outer code. The alternating pattern gives exactly half outer codes.
  int spread = 7;
  bit alternate = 1'b0;
  bit alternate_phase = 1'b0;

  function automatic logic [3:0] draw_code();
    int offset;
    offset = $urandom_range(spread, 0);
    return $urandom_range(1, 0) ? 4'(8 + offset) : 4'(7 - offset);
  endfunction

  always @(negedge adc_clk) begin
    if (alternate) begin
      alternate_phase <= !alternate_phase;
      adc_l1_i <= alternate_phase ? 4'd1 : 4'd7;
      adc_l1_q <= alternate_phase ? 4'd14 : 4'd9;
      adc_l5 <= alternate_phase ? 4'd0 : 4'd8;
    end else begin
      adc_l1_i <= draw_code();
      adc_l1_q <= draw_code();
      adc_l5   <= draw_code();
    end
  end

  // ==========================================================================
  // Shared model state
  // ==========================================================================

  // Each ADC reset starts a new epoch, and edge n of epoch e has the
  // receiver count epoch_base[e] + n.
  codes_t history[int][longint];
  longint epoch_edges[int];
  logic [63:0] epoch_base[int];
  int adc_epoch = -1;
  longint adc_edge = 0;
  longint core_cycle = 0;
  bit core_in_reset = 1'b1;

  // Timebase
  bit model_open = 1'b0;
  bit awaiting_first = 1'b0;
  bit restart_since_close = 1'b0;
  longint opening_samples = 0;
  time disturb_time = 0;
  time open_time = 0;
  int stream_epoch = 0;
  logic [63:0] next_count = '0;
  logic [63:0] restart_first_count = '0;
  logic [63:0] model_first_count = '0;
  logic [63:0] newest_count = '0;
  logic [63:0] previous_count = '0;
  logic [15:0] model_restarts = '0;
  longint timebase_restarts = 0;
  longint event_restarts = 0;
  longint samples_checked = 0;
  longint restarts_seen = 0;
  longint last_sample_cycle = 0;

  // Restart causes: core reset release, ENABLE set and ADC reset release
  bit cause_owed = 1'b0;
  bit restart_since_cause = 1'b0;
  bit latency_recorded = 1'b0;
  cause_e cause_kind = CAUSE_CORE;
  longint cause_edge = 0;
  int cause_epoch = 0;
  int causes_since_restart = 0;
  int restart_causes = 0;
  cause_e restart_cause_kind = CAUSE_CORE;
  int restart_cause_epoch = 0;
  int floor_epoch = -1;
  longint floor_epoch_edge = 0;
  longint snapshot_edge = 0;
  int snapshot_epoch = -1;
  longint snapshot_epoch_edge = 0;
  longint latency_max = 0;

  // Watchdog
  bit watch_enable = 1'b0;
  longint watch_reference = 0;
  longint watch_timeout_low = 0;
  longint watch_timeout_high = 0;
  bit watch_signalled = 1'b0;
  bit watch_late_reported = 1'b0;
  longint clear_deadline = -1;
  bit residual_rise = 1'b0;
  bit residual_signal = 1'b0;
  bit lost_previous = 1'b0;
  longint clock_lost_seen = 0;
  longint lost_latency_min = 0;
  longint lost_latency_max = 0;

  // Histograms
  int log2_current = 10;
  bit window_full = 1'b0;
  histogram_t model_bins;
  longint outer_l1 = 0;
  longint outer_l5 = 0;
  logic [15:0] sequence_seen = '0;
  histogram_t histogram_previous;
  publication_t publications[$];
  longint windows_checked = 0;
  longint histogram_latency_max = 0;

  // Gain words
  logic [7:0] model_gain[ADC_PATHS];
  gains_t expected_gain_word;
  gains_t status_expected;
  word_change_t status_changes[$];
  longint status_change_cycle = 0;
  bit status_pending = 1'b0;
  longint agc_status_latency_max = 0;
  ingest_cfg_t cfg_previous;
  bit enable_previous = 1'b0;

  // ==========================================================================
  // Restart causes
  // ==========================================================================

  function automatic longint edge_of(input int epoch, input logic [63:0] count);
    return longint'(count - epoch_base[epoch]);
  endfunction

  function automatic longint captured_in(input int epoch);
    if (epoch < 0 || !epoch_edges.exists(epoch)) return 0;
    return epoch_edges[epoch];
  endfunction

  // The edge is the last ADC edge before the cause
  function automatic void new_cause(input cause_e kind, input longint last_edge, input int epoch);
    cause_owed = 1'b1;
    restart_since_cause = 1'b0;
    latency_recorded = 1'b0;
    cause_kind = kind;
    cause_edge = last_edge;
    cause_epoch = epoch;
    causes_since_restart++;
  endfunction

  // Core reset release and ENABLE set also bound the restart count from below
  function automatic void core_cause();
    floor_epoch = snapshot_epoch;
    floor_epoch_edge = snapshot_epoch_edge;
    new_cause(CAUSE_CORE, snapshot_edge, snapshot_epoch);
  endfunction

  // Stimulus tasks change the configuration and the core reset on this edge,
  // so causes are timed from here
  always @(negedge core_clk) begin
    snapshot_edge = adc_edge;
    snapshot_epoch = adc_epoch;
    snapshot_epoch_edge = captured_in(adc_epoch);
  end

  // ==========================================================================
  // ADC-side model and checks
  // ==========================================================================

  bit adc_was_reset = 1'b0;
  bit adc_prev_known = 1'b0;
  bit adc_prev_reset = 1'b1;
  logic [63:0] adc_prev_count = '0;
  longint adc_release_edge = 0;
  longint core_release_edge = 0;

  gains_t gain_tracked;
  gain_change_t gain_changes[$];
  gains_t gain_port_previous = '0;
  longint gain_change_edge = 0;
  longint gain_latency_max = 0;

  function automatic bit recent(input longint edge_index);
    return edge_index + GAIN_BOUND_EDGES >= adc_edge;
  endfunction

  function automatic bit gain_allowed(input gains_t value);
    if (value == gain_tracked) begin
      return 1'b1;
    end
    foreach (gain_changes[index]) begin
      if (gain_changes[index].value == value && recent(gain_changes[index].superseded_edge)) begin
        return 1'b1;
      end
    end
    return value == '0 && recent(adc_release_edge);
  endfunction

  always @(posedge adc_clk) begin
    gains_t port;
    bit settled;
    adc_edge++;

    // Outputs of the previous edge
    port = {agc_l5_gain, agc_l1_gain};
    if (adc_prev_known) begin
      if (adc_prev_reset) begin
        if (adc_count_valid || port != '0) begin
          fail($sformatf(
               "ADC outputs not quiet after reset: valid %0b gains %h", adc_count_valid, port));
        end
      end else begin
        if (!adc_count_valid || adc_count != adc_prev_count) begin
          fail($sformatf(
               "adc_count %0d valid %0b, expected %0d", adc_count, adc_count_valid, adc_prev_count
               ));
        end
        settled = !core_in_reset && !recent(core_release_edge);
        if (settled && !gain_allowed(port)) begin
          fail($sformatf("gain port %h, expected %h", port, gain_tracked));
        end
        if (port == gain_tracked && port != gain_port_previous && gain_change_edge > core_release_edge &&
            gain_change_edge > adc_release_edge) begin
          if (adc_edge - gain_change_edge > gain_latency_max)
            gain_latency_max = adc_edge - gain_change_edge;
        end
      end
    end

    // Track the expected gain word
    gain_port_previous = port;
    if (expected_gain_word != gain_tracked) begin
      gain_changes.push_back('{value: gain_tracked, superseded_edge: adc_edge});
      gain_tracked = expected_gain_word;
      gain_change_edge = adc_edge;
    end
    while (gain_changes.size() > 0 && !recent(
        gain_changes[0].superseded_edge
    )) begin
      void'(gain_changes.pop_front());
    end

    // Sample taken at this edge
    adc_prev_known = 1'b1;
    if (!adc_rst_n) begin
      if (!adc_was_reset) begin
        adc_epoch++;
        epoch_edges[adc_epoch] = 0;
        epoch_base[adc_epoch]  = '0;
      end
      adc_was_reset  = 1'b1;
      adc_prev_reset = 1'b1;
      cause_owed     = 1'b0;
    end else begin
      if (adc_was_reset) begin
        adc_was_reset = 1'b0;
        adc_release_edge = adc_edge;
        disturb_time = $time;
        new_cause(CAUSE_ADC, adc_edge - 1, adc_epoch);
      end
      history[adc_epoch][epoch_edges[adc_epoch]] = {adc_l5, adc_l1_q, adc_l1_i};
      adc_prev_count = epoch_base[adc_epoch] + 64'(epoch_edges[adc_epoch]);
      epoch_edges[adc_epoch]++;
      adc_prev_reset = 1'b0;
    end

    // Timebase opening bound. The check runs on the 17th edge after the
    // cause, which is at least 16 periods after it.
    if (cause_owed && core_rst_n && cfg.sample_enable &&
        adc_edge - cause_edge > OPEN_BOUND_EDGES) begin
      if (!(restart_since_cause && model_open)) begin
        fail($sformatf(
             "timebase not open %0d ADC periods after its %s",
             OPEN_BOUND_EDGES,
             cause_kind == CAUSE_ADC ? "ADC reset release" : "core reset release or ENABLE set"
             ));
      end
      cause_owed = 1'b0;
    end
  end

  // ==========================================================================
  // Core-side model
  // ==========================================================================

  bit core_prev_reset = 1'b0;

  function automatic int clamp_log2(input logic [4:0] value);
    if (value < 10) return 10;
    if (value > 24) return 24;
    return int'(value);
  endfunction

  function automatic bit outer(input logic [3:0] code);
    return code <= 3 || code >= 12;
  endfunction

  // Loop update from o * 2^16 against threshold * n. Manual mode holds the
  // loop value.
  function automatic void update_gain(input int path, input longint count_outer,
                                      input longint samples);
    longint measured;
    longint above;
    longint below;
    int word;
    measured = count_outer * 65536;
    above = longint'(cfg.agc_high) * samples;
    below = longint'(cfg.agc_low) * samples;
    if (!cfg.agc_loop[path]) begin
      return;
    end
    word = int'(model_gain[path]);
    if (measured > above) begin
      word = word - int'(cfg.agc_step);
      if (word < 0) word = 0;
    end else if (measured < below) begin
      word = word + int'(cfg.agc_step);
      if (word > 255) word = 255;
    end
    model_gain[path] = 8'(word);
  endfunction

  function automatic gains_t gain_word();
    gains_t word;
    for (int path = 0; path < ADC_PATHS; path++) begin
      word[path] = cfg.agc_loop[path] ? model_gain[path] : cfg.agc_manual[path];
    end
    return word;
  endfunction

  function automatic void reset_model();
    model_open = 1'b0;
    awaiting_first = 1'b0;
    restart_since_close = 1'b0;
    opening_samples = 0;
    model_first_count = '0;
    newest_count = '0;
    previous_count = '0;
    model_restarts = '0;
    timebase_restarts = 0;
    event_restarts = 0;
    cause_owed = 1'b0;
    causes_since_restart = 0;
    window_full = 1'b0;
    sequence_seen = '0;
    histogram_previous = '0;
    publications.delete();
    model_gain[0]   = 8'd128;
    model_gain[1]   = 8'd128;
    status_expected = {8'd128, 8'd128};
    status_changes.delete();
    status_pending = 1'b0;
    watch_enable = 1'b0;
    watch_reference = core_cycle;
    watch_timeout_low = cfg.stop_timeout;
    watch_timeout_high = cfg.stop_timeout;
    watch_signalled = 1'b0;
    watch_late_reported = 1'b0;
    clear_deadline = -1;
    residual_rise = 1'b0;
    residual_signal = 1'b0;
    lost_previous = 1'b0;
  endfunction

  // The epoch of a new timebase is the newest one that has reached its
  // restart count
  function automatic int find_epoch(input logic [63:0] count);
    for (int epoch = adc_epoch; epoch >= 0; epoch--) begin
      longint edge_index;
      if (!epoch_edges.exists(epoch)) continue;
      edge_index = edge_of(epoch, count);
      if (edge_index >= 0 && edge_index < epoch_edges[epoch]) begin
        return epoch;
      end
    end
    return -1;
  endfunction

  // A restart count is a sample taken after the latest core reset release
  // and ENABLE set, and after the ADC reset that alone caused the restart
  function automatic void check_restart_count(input logic [63:0] count);
    longint edge_index;
    if (stream_epoch < 0) return;
    edge_index = edge_of(stream_epoch, count);
    if (stream_epoch < floor_epoch || (stream_epoch == floor_epoch && edge_index < floor_epoch_edge))
    begin
      fail($sformatf("restart count %0d taken before the core reset release or ENABLE set", count));
    end
    if (restart_causes == 1 && restart_cause_kind == CAUSE_ADC &&
        stream_epoch != restart_cause_epoch) begin
      fail($sformatf("restart count %0d taken before the ADC reset", count));
    end
  endfunction

  // Histogram window of one sample
  function automatic void histogram_sample(input longint count, input codes_t codes,
                                           input bit first);
    longint mask;
    longint offset;
    bit starts;
    bit ends;
    bit publish;
    mask = (longint'(1) << log2_current) - 1;
    offset = count & mask;
    starts = (offset == 0);
    ends = (offset == mask);
    publish = ends && window_full && !first;
    if (first) begin
      window_full = starts;
    end else if (starts) begin
      window_full = 1'b1;
    end
    if (starts) begin
      model_bins = '0;
      outer_l1   = 0;
      outer_l5   = 0;
    end
    for (int converter = 0; converter < CONVERTERS; converter++) begin
      logic [3:0] code;
      code = codes[converter*ADC_W+:ADC_W];
      model_bins[converter][code] = model_bins[converter][code] + 1'b1;
    end
    outer_l1 += outer(codes[3:0]) + outer(codes[7:4]);
    outer_l5 += outer(codes[11:8]);
    if (publish) begin
      publications.push_back('{last_cycle: core_cycle, last_count: count, counts: model_bins,
                             sequenced: 1'b0, signalled: 1'b0});
      update_gain(0, outer_l1, longint'(2) << log2_current);
      update_gain(1, outer_l5, longint'(1) << log2_current);
    end
  endfunction

  // A write that can change a window's outcome must fall well inside a window
  function automatic void check_placement(input string field);
    longint offset;
    if (!model_open || awaiting_first) return;
    offset = longint'(next_count) % WINDOW_UNIT;
    if (offset < WINDOW_GUARD || offset > WINDOW_UNIT - WINDOW_GUARD) begin
      $fatal(1, "FAIL tb_ingest %s: %s written %0d samples from a window boundary", scenario,
             field, offset);
    end
  endfunction

  function automatic int first_unsequenced();
    foreach (publications[index]) begin
      if (!publications[index].sequenced) return index;
    end
    return -1;
  endfunction

  function automatic int first_unsignalled();
    foreach (publications[index]) begin
      if (!publications[index].signalled) return index;
    end
    return -1;
  endfunction

  function automatic bit status_word_allowed(input gains_t value);
    if (value == status_expected) return 1'b1;
    foreach (status_changes[index]) begin
      if (status_changes[index].value == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit latest_allowed(input logic [63:0] value, input bit sample,
                                        input logic [63:0] count);
    if (sample) return value == newest_count || value == count;
    return value == newest_count || value == previous_count;
  endfunction

  // ==========================================================================
  // Core-side checks
  // ==========================================================================

  always @(posedge core_clk) begin
    int log2_now;
    longint elapsed;
    bit running;
    core_cycle++;
    if (core_cycle > CYCLE_BUDGET) begin
      $fatal(1, "FAIL tb_ingest %s: cycle watchdog after %0d core cycles", scenario, CYCLE_BUDGET);
    end

    // Outputs after a reset edge
    if (core_prev_reset) begin
      if (raw.valid || timebase.restart || timebase.open || status.restarts != '0 ||
          status.clock_lost || event_pulse != '0 || status.histogram_sequence != '0 ||
          status.histogram != '0) begin
        fail("core outputs not quiet after reset");
      end
    end

    if (!core_rst_n) begin
      core_prev_reset = 1'b1;
      core_in_reset   = 1'b1;
      reset_model();
      expected_gain_word = gain_word();
      enable_previous = cfg.sample_enable;
    end else begin
      if (core_prev_reset) begin
        core_in_reset = 1'b0;
        core_release_edge = adc_edge;
        core_cause();
      end else if (cfg.sample_enable && !enable_previous) begin
        core_cause();
      end
      if (!cfg.sample_enable) begin
        cause_owed   = 1'b0;
        disturb_time = $time;
      end
      enable_previous = cfg.sample_enable;
      core_prev_reset = 1'b0;

      // Close, allowed only after an ADC reset or an ENABLE clear shortly
      // before or after the opening
      if (!adc_rst_n) disturb_time = $time;
      if (model_open && !timebase.open) begin
        if (disturb_time + DISTURB_WINDOW_PS < open_time) begin
          fail("timebase closed without a cause");
        end
        if (!restart_since_close) fail("timebase opened and closed without a restart pulse");
        model_open = 1'b0;
        restart_since_close = 1'b0;
        opening_samples = 0;
      end

      // Restart pulses. A pulse may lead or come with the opening, never
      // after a sample of it.
      if (event_pulse.restart) event_restarts++;
      if (timebase.restart) begin
        if (model_open && opening_samples > 0) begin
          fail("restart pulse inside an open timebase");
        end
        timebase_restarts++;
        model_restarts++;
        restarts_seen++;
        restart_since_close = 1'b1;
        awaiting_first = 1'b1;
        restart_first_count = timebase.first_count;
        restart_causes = causes_since_restart;
        restart_cause_kind = cause_kind;
        restart_cause_epoch = cause_epoch;
        causes_since_restart = 0;
        if (cause_owed) restart_since_cause = 1'b1;
      end
      if (event_restarts > timebase_restarts + 1 || timebase_restarts > event_restarts + 1) begin
        fail($sformatf(
             "%0d TIMEBASE events against %0d restart pulses", event_restarts, timebase_restarts));
      end
      if (status.restarts != model_restarts && status.restarts != model_restarts + 1'b1 &&
          status.restarts != model_restarts - 1'b1) begin
        fail($sformatf("restarts %0d, expected %0d", status.restarts, model_restarts));
      end

      // Open
      if (!model_open && timebase.open) begin
        model_open = 1'b1;
        open_time = $time;
        opening_samples = 0;
      end
      if (cause_owed && restart_since_cause && model_open && !latency_recorded) begin
        latency_recorded = 1'b1;
        if (adc_edge - cause_edge > latency_max) latency_max = adc_edge - cause_edge;
      end

      // Samples
      if (raw.valid) begin
        codes_t codes;
        codes = {raw.l5, raw.l1_q, raw.l1_i};
        if (!model_open) fail("sample while closed");
        if (!restart_since_close) fail("sample before the restart pulse of its timebase");
        if (awaiting_first) begin
          if (!raw.first) fail("first sample of a timebase without first");
          if (raw.count != restart_first_count) begin
            fail($sformatf(
                 "first sample count %0d, restart count %0d", raw.count, restart_first_count));
          end
          stream_epoch = find_epoch(raw.count);
          if (stream_epoch < 0) fail($sformatf("first sample count %0d never captured", raw.count));
          check_restart_count(raw.count);
          model_first_count = raw.count;
        end else begin
          if (raw.first) fail("first set inside a timebase");
          if (raw.count != next_count) begin
            fail($sformatf("sample count %0d, expected %0d", raw.count, next_count));
          end
        end
        if (stream_epoch >= 0) begin
          longint edge_index;
          bit captured;
          edge_index = edge_of(stream_epoch, raw.count);
          captured = history[stream_epoch].exists(edge_index) &&
              edge_index < epoch_edges[stream_epoch];
          if (!captured) begin
            fail($sformatf("sample count %0d not captured yet", raw.count));
          end else if (history[stream_epoch][edge_index] != codes) begin
            fail($sformatf(
                 "sample %0d codes %h, driven %h",
                 raw.count,
                 codes,
                 history[stream_epoch][edge_index]
                 ));
          end
        end

        // Restart bookkeeping is settled once samples flow
        if (status.restarts != model_restarts) begin
          fail($sformatf("restarts %0d at a sample, expected %0d", status.restarts, model_restarts
               ));
        end
        if (event_restarts != timebase_restarts) begin
          fail($sformatf(
               "%0d TIMEBASE events at a sample, expected %0d", event_restarts, timebase_restarts));
        end
        if (!status.open) fail("OPEN clear while samples are delivered");
        if (status.first_count != model_first_count || timebase.first_count != model_first_count) begin
          fail($sformatf(
               "first count %0d and %0d, expected %0d",
               status.first_count,
               timebase.first_count,
               model_first_count
               ));
        end
        if (!latest_allowed(
                status.latest_count, 1'b1, raw.count
            ) || !latest_allowed(
                timebase.count, 1'b1, raw.count
            )) begin
          fail($sformatf(
               "latest count %0d and %0d at sample %0d",
               status.latest_count,
               timebase.count,
               raw.count
               ));
        end

        next_count = raw.count + 1'b1;
        previous_count = newest_count;
        newest_count = raw.count;
        awaiting_first = 1'b0;
        opening_samples++;
        samples_checked++;
        last_sample_cycle = core_cycle;
      end else if (!latest_allowed(
              status.latest_count, 1'b0, '0
          ) || !latest_allowed(
              timebase.count, 1'b0, '0
          )) begin
        fail($sformatf(
             "latest count %0d and %0d, newest sample %0d",
             status.latest_count,
             timebase.count,
             newest_count
             ));
      end

      // Histogram windows. A length change drops the window in progress.
      log2_now = clamp_log2(cfg.histogram_log2);
      if (log2_now != log2_current) begin
        check_placement("HIST_LOG2");
        window_full  = 1'b0;
        log2_current = log2_now;
      end
      if (cfg.agc_loop != cfg_previous.agc_loop || cfg.agc_low != cfg_previous.agc_low ||
          cfg.agc_high != cfg_previous.agc_high || cfg.agc_step != cfg_previous.agc_step) begin
        check_placement("AGC control");
      end
      if (raw.valid) begin
        histogram_sample(longint'(raw.count), {raw.l5, raw.l1_q, raw.l1_i}, raw.first);
      end

      // Publication of completed windows
      if (status.histogram_sequence != sequence_seen) begin
        int index;
        index = first_unsequenced();
        if (status.histogram_sequence != sequence_seen + 1'b1) begin
          fail($sformatf(
               "HIST_SEQUENCE stepped from %0d to %0d", sequence_seen, status.histogram_sequence));
        end
        if (index < 0) begin
          fail("HIST_SEQUENCE incremented without a completed window");
        end else begin
          if (status.histogram != publications[index].counts) begin
            fail($sformatf(
                 "histogram bins differ for the window ending at count %0d",
                 publications[index].last_count
                 ));
          end
          publications[index].sequenced = 1'b1;
          windows_checked++;
          if (core_cycle - publications[index].last_cycle > histogram_latency_max)
            histogram_latency_max = core_cycle - publications[index].last_cycle;
        end
        sequence_seen = status.histogram_sequence;
      end else if (status.histogram != histogram_previous) begin
        fail("histogram bins changed without a HIST_SEQUENCE increment");
      end
      histogram_previous = status.histogram;

      if (event_pulse.histogram_done) begin
        int index;
        index = first_unsignalled();
        if (index < 0) begin
          fail("histogram event without a completed window");
        end else begin
          publications[index].signalled = 1'b1;
          if (core_cycle - publications[index].last_cycle > histogram_latency_max)
            histogram_latency_max = core_cycle - publications[index].last_cycle;
        end
      end

      while (publications.size() > 0 && publications[0].sequenced && publications[0].signalled) begin
        void'(publications.pop_front());
      end
      if (publications.size() > 0 && core_cycle >= publications[0].last_cycle + HISTOGRAM_BOUND)
      begin
        fail($sformatf(
             "window ending at count %0d not published within %0d core cycles (sequence %0b, event %0b)",
             publications[0].last_count,
             HISTOGRAM_BOUND,
             publications[0].sequenced,
             publications[0].signalled
             ));
        void'(publications.pop_front());
      end

      // Clock-stop watchdog, counted from the last sample or ENABLE set
      running = watch_enable;
      elapsed = core_cycle - watch_reference;
      if (cfg.stop_timeout < watch_timeout_low) watch_timeout_low = cfg.stop_timeout;
      if (cfg.stop_timeout > watch_timeout_high) watch_timeout_high = cfg.stop_timeout;
      if (core_cycle > clear_deadline) begin
        residual_rise   = 1'b0;
        residual_signal = 1'b0;
      end
      if (status.clock_lost && !lost_previous) begin
        if (running && elapsed >= watch_timeout_low && elapsed <= watch_timeout_high + LOST_SLACK)
        begin
          if (elapsed < lost_latency_min || lost_latency_min == 0) lost_latency_min = elapsed;
          if (elapsed > lost_latency_max) lost_latency_max = elapsed;
        end else if (!residual_rise) begin
          fail($sformatf(
               "CLOCK_LOST set %0d core cycles after the last sample, timeout %0d",
               elapsed,
               watch_timeout_low
               ));
        end
      end
      if (status.clock_lost && !(running && elapsed >= watch_timeout_low) &&
          core_cycle > clear_deadline) begin
        fail($sformatf("CLOCK_LOST still set %0d core cycles after its clearing", LOST_CLEAR_CYCLES
             ));
      end
      if (!status.clock_lost && running && elapsed >= watch_timeout_high + LOST_SLACK &&
          !watch_late_reported) begin
        fail($sformatf(
             "CLOCK_LOST not set %0d core cycles after the last sample, timeout %0d",
             elapsed,
             watch_timeout_high
             ));
        watch_late_reported = 1'b1;
      end
      if (event_pulse.clock_lost) begin
        if (running && elapsed >= watch_timeout_low && elapsed <= watch_timeout_high + LOST_SLACK &&
            !watch_signalled) begin
          watch_signalled = 1'b1;
          clock_lost_seen++;
        end else if (residual_signal) begin
          residual_signal = 1'b0;
          clock_lost_seen++;
        end else begin
          fail($sformatf("CLOCK_LOST event %0d core cycles after the last sample", elapsed));
        end
      end
      if (!watch_signalled && running && elapsed > watch_timeout_high + LOST_SLACK &&
          !watch_late_reported) begin
        fail("no CLOCK_LOST event for a stopped clock");
        watch_late_reported = 1'b1;
      end
      lost_previous = status.clock_lost;

      // A sample or an ENABLE clear restarts the count, and a loss already
      // due may still show for the clearing slack
      if (raw.valid || (watch_enable && !cfg.sample_enable)) begin
        if (status.clock_lost || (running && elapsed >= watch_timeout_low)) begin
          clear_deadline  = core_cycle + LOST_CLEAR_CYCLES;
          residual_rise   = running && elapsed >= watch_timeout_low;
          residual_signal = residual_rise && !watch_signalled;
        end
      end
      if (raw.valid || !watch_enable) begin
        watch_reference = core_cycle;
        watch_timeout_low = cfg.stop_timeout;
        watch_timeout_high = cfg.stop_timeout;
        watch_signalled = 1'b0;
        watch_late_reported = 1'b0;
      end
      watch_enable = cfg.sample_enable;

      // AGC_GAIN follows the word within its bound
      expected_gain_word = gain_word();
      if (expected_gain_word != status_expected) begin
        status_changes.push_back('{value: status_expected,
                                 expiry_cycle: core_cycle + AGC_STATUS_BOUND - 1});
        status_expected = expected_gain_word;
        status_change_cycle = core_cycle;
        status_pending = 1'b1;
      end
      while (status_changes.size() > 0 && status_changes[0].expiry_cycle < core_cycle) begin
        void'(status_changes.pop_front());
      end
      if (!status_word_allowed(status.agc_gain)) begin
        fail($sformatf("gain word %h, expected %h", status.agc_gain, status_expected));
      end
      if (status_pending && status.agc_gain == status_expected) begin
        status_pending = 1'b0;
        if (core_cycle - status_change_cycle > agc_status_latency_max)
          agc_status_latency_max = core_cycle - status_change_cycle;
      end
    end
    cfg_previous = cfg;
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic adc_edges(input int count);
    repeat (count) @(posedge adc_clk);
  endtask

  task automatic core_cycles(input int count);
    repeat (count) @(posedge core_clk);
  endtask

  task automatic adc_range(input int min_ps, input int max_ps);
    adc_period_min_ps = min_ps;
    adc_period_max_ps = max_ps;
  endtask

  task automatic core_reset(input int cycles);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    repeat (cycles) @(negedge core_clk);
    core_rst_n = 1'b1;
  endtask

  task automatic adc_reset(input int edges);
    @(negedge adc_clk);
    disturb_time = $time;
    adc_rst_n = 1'b0;
    repeat (edges) @(negedge adc_clk);
    adc_rst_n = 1'b1;
  endtask

  // Driven from the clock edge, as a reset synchronized to the ADC clock
  // would be, so a one-edge reset is released at the edge that takes it
  task automatic adc_reset_on_edge(input int edges);
    @(posedge adc_clk);
    disturb_time = $time;
    adc_rst_n <= 1'b0;
    repeat (edges) @(posedge adc_clk);
    adc_rst_n <= 1'b1;
  endtask

  task automatic set_enable(input bit value);
    @(negedge core_clk);
    cfg.sample_enable = value;
  endtask

  // Moves the receiver count of the next edge, right after an ADC reset and
  // before the restart opens, so that the runs below cross the 32-bit and
  // 64-bit carries without simulating 2^32 edges.
  logic [63:0] jump_value;

  task automatic jump_count(input logic [63:0] value);
    jump_value = value;
    force dut.adc_inst.next_count_q = jump_value;
    release dut.adc_inst.next_count_q;
    epoch_base[adc_epoch] = value - 64'(epoch_edges[adc_epoch]);
  endtask

  task automatic stop_adc_clock();
    adc_clock_stopped = 1'b1;
    @(negedge adc_clk);
  endtask

  // The opening bound holds with both clocks running, so a restart still
  // owed is timed again from here
  task automatic start_adc_clock();
    if (cause_owed) cause_edge = adc_edge;
    adc_clock_stopped = 1'b0;
  endtask

  // The timebase must be open and every captured sample delivered
  task automatic expect_streaming(input string label, input int max_edges);
    int waited;
    waited = 0;
    adc_edges(2);
    while (!(model_open && adc_epoch == stream_epoch && last_sample_cycle + 64 > core_cycle) &&
           waited < max_edges) begin
      @(posedge adc_clk);
      waited++;
    end
    adc_edges(4);
    @(posedge core_clk);
    if (!model_open || adc_epoch != stream_epoch || epoch_edges[adc_epoch] - edge_of(
            adc_epoch, next_count
        ) > STREAM_SLACK) begin
      fail($sformatf(
           "%s: not streaming (open %0b, epoch %0d of %0d, delivered %0d of %0d)",
           label,
           model_open,
           stream_epoch,
           adc_epoch,
           edge_of(
               adc_epoch, next_count
           ),
           epoch_edges[adc_epoch]
           ));
    end
  endtask

  // Waits for the middle of a 1,024-sample unit, so that a write lands well
  // away from the boundaries of every window length
  task automatic window_middle();
    longint waited;
    waited = 0;
    do begin
      @(posedge core_clk);
      waited++;
    end while (!(raw.valid && raw.count % WINDOW_UNIT == WINDOW_MIDDLE) &&
               waited < 64 * WINDOW_UNIT);
    if (waited >= 64 * WINDOW_UNIT) fail("no sample reached the middle of a window");
    @(negedge core_clk);
  endtask

  // One restart after a core reset, with its count taken after the release
  task automatic expect_restart(input string label, input longint restarts_before);
    expect_streaming(label, 40);
    if (restarts_seen != restarts_before + 1) begin
      fail($sformatf("%s: %0d restarts, expected one", label, restarts_seen - restarts_before));
    end
    if (status.restarts != 16'd1) begin
      fail($sformatf("%s: restart counter %0d, expected 1", label, status.restarts));
    end
    if (stream_epoch != floor_epoch || edge_of(
            stream_epoch, model_first_count
        ) < floor_epoch_edge) begin
      fail($sformatf("%s: restart count %0d before the release", label, model_first_count));
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic configure();
    cfg = '0;
    cfg.sample_enable = 1'b1;
    cfg.stop_timeout = 24'd1000;
    cfg.histogram_log2 = 5'd10;
    cfg.agc_loop = 2'b11;
    cfg.agc_manual[0] = 8'd40;
    cfg.agc_manual[1] = 8'd200;
    cfg.agc_low = 16'd16384;
    cfg.agc_high = 16'd26214;
    cfg.agc_step = 4'd7;
  endtask

  task automatic power_up();
    core_rst_n = 1'b0;
    adc_rst_n  = 1'b0;
    adc_edges(4);
    core_cycles(8);
    fork
      begin
        @(negedge adc_clk);
        adc_rst_n = 1'b1;
      end
      begin
        @(negedge core_clk);
        core_rst_n = 1'b1;
      end
    join
    expect_streaming("power-up", 40);
  endtask

  task automatic run_stream();
    spread = 7;
    adc_range(ADC_NOMINAL_PS - 1200, ADC_NOMINAL_PS + 1200);
    adc_edges(4000);
    spread = 5;
    adc_edges(3000);
    expect_streaming("stream", 8);
  endtask

  task automatic run_carry();
    logic [63:0] starts[3] = '{
        64'h0000_0000_FFFF_F800,
        64'h0000_FFFF_FFFF_FA00,
        64'hFFFF_FFFF_FFFF_F900
    };
    adc_range(ADC_NOMINAL_PS - 1200, ADC_NOMINAL_PS + 1200);
    foreach (starts[index]) begin
      adc_reset(1);
      jump_count(starts[index]);
      expect_streaming("count jump", 40);
      adc_edges(3000);
      expect_streaming("count carry", 8);
    end

    // Restart counts on and around window boundaries, after full windows
    for (int lead = 2; lead <= 14; lead++) begin
      adc_edges(1100);
      adc_reset(1);
      jump_count(64'(1024 * lead) - 64'(lead) - 64'd1);
      expect_streaming("window edge", 40);
    end
    adc_edges(2100);
  endtask

  task automatic run_ratios();
    int ranges[4][2] = '{
        '{ADC_NOMINAL_PS, ADC_NOMINAL_PS},
        '{10600, 11000},
        '{25000, 35000},
        '{10600, 30000}
    };
    foreach (ranges[index]) begin
      adc_range(ranges[index][0], ranges[index][1]);
      spread = $urandom_range(7, 3);
      adc_edges(2500);
      expect_streaming($sformatf("ratio %0d", index), 8);
      core_reset($urandom_range(20, 1));
      expect_streaming($sformatf("ratio %0d core reset", index), 40);
      adc_reset($urandom_range(3, 1));
      expect_streaming($sformatf("ratio %0d ADC reset", index), 40);
      adc_reset(1);
      @(posedge dut.adc_ack);
      adc_reset(1);
      expect_streaming($sformatf("ratio %0d ADC reset at start", index), 40);
    end
  endtask

  task automatic run_resets();
    adc_range(ADC_NOMINAL_PS - 1200, ADC_NOMINAL_PS + 1200);
    adc_edges(300);

    // Core reset alone, of random length, in mid-traffic
    repeat (6) begin
      adc_edges($urandom_range(200, 20));
      core_reset($urandom_range(40, 1));
      expect_streaming("core reset", 40);
    end

    // Four-cycle core reset between two ADC edges
    adc_range(ADC_NOMINAL_PS, ADC_NOMINAL_PS);
    repeat (4) begin
      @(posedge adc_clk);
      core_reset(4);
      expect_streaming("short core reset", 40);
    end
    adc_range(ADC_NOMINAL_PS - 1200, ADC_NOMINAL_PS + 1200);

    // ADC reset alone, one edge and longer
    repeat (6) begin
      adc_edges($urandom_range(200, 20));
      adc_reset($urandom_range(4, 1));
      expect_streaming("ADC reset", 40);
    end

    // Core reset while the ADC clock is stopped
    repeat (2) begin
      adc_edges(50);
      stop_adc_clock();
      core_cycles(100);
      core_reset($urandom_range(8, 1));
      core_cycles(2000);
      if (timebase.open) fail("timebase open with the ADC clock stopped after a core reset");
      start_adc_clock();
      expect_streaming("core reset, stopped ADC clock", 40);
    end

    // Resets during the restart handshake
    repeat (6) begin
      adc_edges(30);
      core_reset(2);
      adc_edges($urandom_range(8, 1));
      if ($urandom_range(1, 0)) begin
        adc_reset(1);
      end else begin
        core_reset($urandom_range(6, 1));
      end
      expect_streaming("reset during restart", 60);
    end

    // Both resets together
    repeat (3) begin
      adc_edges(100);
      fork
        core_reset($urandom_range(30, 1));
        adc_reset($urandom_range(3, 1));
      join
      expect_streaming("both resets", 40);
    end

    // ADC reset as the ADC side starts a timebase
    repeat (4) begin
      adc_edges(40);
      adc_reset(1);
      @(posedge dut.adc_ack);
      adc_reset(1);
      expect_streaming("ADC reset at start", 60);
    end

    // ADC reset right after a restart opens
    repeat (4) begin
      adc_edges(40);
      adc_reset(1);
      wait (timebase.restart);
      adc_reset(1);
      expect_streaming("ADC reset after opening", 60);
    end
  endtask

  task automatic run_short_reset();
    adc_range(ADC_NOMINAL_PS, ADC_NOMINAL_PS);
    adc_edges(300);

    // Four-cycle core resets between two ADC edges, early to late in the
    // period
    for (int phase = 0; phase <= 2; phase++) begin
      repeat (3) begin
        longint restarts_before;
        longint edge_before;
        adc_edges($urandom_range(80, 20));
        @(posedge adc_clk);
        core_cycles(phase);
        restarts_before = restarts_seen;
        @(negedge core_clk);
        edge_before = adc_edge;
        core_rst_n  = 1'b0;
        repeat (4) @(negedge core_clk);
        core_rst_n = 1'b1;
        if (adc_edge != edge_before) begin
          $fatal(1, "FAIL tb_ingest %s: ADC edge inside the four-cycle reset", scenario);
        end
        expect_restart($sformatf("short core reset, phase %0d", phase), restarts_before);
      end
    end

    // Four-cycle core resets while the ADC clock is stopped
    repeat (3) begin
      longint restarts_before;
      adc_edges($urandom_range(80, 20));
      stop_adc_clock();
      core_cycles($urandom_range(200, 20));
      restarts_before = restarts_seen;
      core_reset(4);
      core_cycles($urandom_range(400, 50));
      if (timebase.open || status.open) begin
        fail("timebase open with the ADC clock stopped after a core reset");
      end
      start_adc_clock();
      expect_restart("short core reset, stopped ADC clock", restarts_before);
    end
    adc_edges(200);
  endtask

  task automatic run_edge_reset();
    adc_range(ADC_NOMINAL_PS, ADC_NOMINAL_PS);
    adc_edges(300);

    // One-edge ADC reset shortly after a restart that a longer one caused
    repeat (8) begin
      adc_reset_on_edge($urandom_range(12, 4));
      wait (timebase.restart);
      adc_edges($urandom_range(40, 0));
      adc_reset_on_edge(1);
      expect_streaming("one-edge ADC reset after a restart", 60);
    end

    // The same about 30 us after the restart
    repeat (2) begin
      adc_reset_on_edge(8);
      wait (timebase.restart);
      adc_edges($urandom_range(2600, 2400));
      adc_reset_on_edge(1);
      expect_streaming("one-edge ADC reset 30 us after a restart", 60);
    end
  endtask

  task automatic run_clock_stop();
    adc_range(ADC_NOMINAL_PS - 1200, ADC_NOMINAL_PS + 1200);
    @(negedge core_clk);
    cfg.stop_timeout = 24'd300;
    adc_edges(200);

    // Stops longer than the timeout
    repeat (4) begin
      adc_edges($urandom_range(100, 10));
      stop_adc_clock();
      core_cycles($urandom_range(1500, 400));
      start_adc_clock();
      expect_streaming("clock stop", 8);
    end

    // Stops shorter than the timeout
    repeat (4) begin
      adc_edges($urandom_range(100, 10));
      stop_adc_clock();
      core_cycles($urandom_range(200, 20));
      start_adc_clock();
      expect_streaming("short clock stop", 8);
    end

    // Stop during the restart handshake
    repeat (2) begin
      adc_edges(50);
      adc_reset(1);
      adc_edges($urandom_range(6, 1));
      stop_adc_clock();
      core_cycles(800);
      start_adc_clock();
      expect_streaming("clock stop during restart", 40);
    end

    // Watchdog counted from ENABLE set with the timebase closed, and cleared
    // by an ENABLE clear
    repeat (2) begin
      longint losses_before;
      adc_edges($urandom_range(100, 10));
      stop_adc_clock();
      set_enable(1'b0);
      core_cycles($urandom_range(400, 20));
      losses_before = clock_lost_seen;
      set_enable(1'b1);
      core_cycles($urandom_range(500, 320));
      if (clock_lost_seen != losses_before + 1) fail("no clock loss counted from ENABLE set");
      set_enable(1'b0);
      core_cycles($urandom_range(60, 10));
      if (status.clock_lost) fail("CLOCK_LOST set with ENABLE clear");
      set_enable(1'b1);
      start_adc_clock();
      expect_streaming("clock stop with ENABLE set", 40);
    end
    if (clock_lost_seen < 6) fail($sformatf("clock loss reported %0d times", clock_lost_seen));
  endtask

  task automatic run_enable();
    adc_range(ADC_NOMINAL_PS - 1200, ADC_NOMINAL_PS + 1200);
    adc_edges(200);

    // One-cycle and longer clears while open
    repeat (4) begin
      adc_edges($urandom_range(100, 10));
      set_enable(1'b0);
      core_cycles($urandom_range(300, 1));
      if ($urandom_range(1, 0)) adc_edges($urandom_range(40, 1));
      set_enable(1'b1);
      expect_streaming("enable", 40);
    end

    // Random toggling, then steady
    repeat (3) begin
      repeat (40) begin
        set_enable(1'(($urandom_range(3, 0)) != 0));
        core_cycles($urandom_range(40, 1));
      end
      set_enable(1'b1);
      expect_streaming("enable toggling", 40);
    end

    // Enabled in the first cycle after a core reset
    @(negedge core_clk);
    cfg.sample_enable = 1'b0;
    core_reset(5);
    cfg.sample_enable = 1'b1;
    expect_streaming("enable after core reset", 40);

    // Disabled with the ADC clock stopped
    stop_adc_clock();
    set_enable(1'b0);
    core_cycles(500);
    set_enable(1'b1);
    core_cycles(500);
    start_adc_clock();
    expect_streaming("enable with clock stopped", 40);
  endtask

  task automatic run_agc();
    adc_range(10600, 11000);
    window_middle();
    cfg.agc_step = 4'd15;

    // Down to zero with wide codes, up to full scale with narrow codes
    spread = 7;
    adc_edges(1024 * 11);
    if (model_gain[0] != 8'd0 || model_gain[1] != 8'd0) fail("gain loop did not reach zero");
    spread = 3;
    adc_edges(1024 * 19);
    if (model_gain[0] != 8'd255 || model_gain[1] != 8'd255)
      fail("gain loop did not reach full scale");

    // Exactly on both thresholds, then one above
    window_middle();
    alternate = 1'b1;
    cfg.agc_high = 16'd32768;
    cfg.agc_low = 16'd32768;
    adc_edges(1024 * 3);
    window_middle();
    cfg.agc_high = 16'd32767;
    adc_edges(1024 * 3);
    alternate = 1'b0;

    // Manual words and a switch back to the loop
    window_middle();
    cfg.agc_loop = 2'b00;
    cfg.agc_high = 16'd26214;
    cfg.agc_low  = 16'd16384;
    adc_edges(1024 * 2);
    window_middle();
    cfg.agc_manual[0] = 8'd17;
    cfg.agc_manual[1] = 8'd99;
    adc_edges(1024 * 2);
    window_middle();
    cfg.agc_loop = 2'b01;
    spread = 5;
    adc_edges(1024 * 3);

    // Longer windows, a length change while open, and clamping
    window_middle();
    cfg.agc_loop = 2'b11;
    cfg.histogram_log2 = 5'd11;
    adc_edges(1024 * 5);
    window_middle();
    cfg.histogram_log2 = 5'd3;
    adc_edges(1024 * 3);
    window_middle();
    cfg.histogram_log2 = 5'd31;
    adc_edges(1024 * 2);
    window_middle();
    cfg.histogram_log2 = 5'd10;
    adc_edges(1024 * 2);

    // Gain port through an ADC reset and a core reset
    adc_reset(2);
    expect_streaming("gain after ADC reset", 40);
    adc_edges(1024 * 2);
    core_reset(10);
    expect_streaming("gain after core reset", 40);
    adc_edges(1024 * 3);
    if (windows_checked < 40) fail($sformatf("only %0d windows checked", windows_checked));
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "stream";
    configure();
    cfg_previous = cfg;
    reset_model();
    gain_tracked = '0;
    expected_gain_word = '0;

    power_up();
    case (scenario)
      "stream": run_stream();
      "ratios": run_ratios();
      "resets": run_resets();
      "short_reset": run_short_reset();
      "edge_reset": run_edge_reset();
      "clock_stop": run_clock_stop();
      "enable": run_enable();
      "agc": run_agc();
      "carry": run_carry();
      "all": begin
        run_carry();
        run_stream();
        run_resets();
        run_short_reset();
        run_edge_reset();
        run_clock_stop();
        run_enable();
        run_agc();
        run_ratios();
      end
      default: $fatal(1, "FAIL tb_ingest: unknown scenario %s", scenario);
    endcase
    expect_streaming("end", 8);
    core_cycles(16);
    if (publications.size() != 0) fail("completed windows left unpublished");

    if (errors != 0) begin
      $fatal(1, "FAIL tb_ingest %s: %0d errors, %0d samples, %0d restarts, %0d windows", scenario,
             errors, samples_checked, restarts_seen, windows_checked);
    end
    $display(
        "PASS tb_ingest %s: %0d samples, %0d restarts, %0d windows, %0d clock losses, open within %0d ADC periods, histogram within %0d cycles, gain word within %0d cycles, gain port within %0d edges, clock loss after %0d to %0d cycles",
        scenario, samples_checked, restarts_seen, windows_checked, clock_lost_seen, latency_max,
        histogram_latency_max, agc_status_latency_max, gain_latency_max, lost_latency_min,
        lost_latency_max);
    $finish;
  end

endmodule
