// ============================================================================
// tb_mitig.sv : kg_mitig against the C model
// ============================================================================

module tb_mitig;
  import kg_pkg::*;
  import kg_model_dpi::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int SEGMENTS = 16;
  localparam int SEGMENT_MIN = 8_000;
  localparam int SEGMENT_MAX = 80_000;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int INPUT_GAP = 12;
  localparam int DRAIN_CYCLES = 64;
  localparam int SAMPLE_MAX = (1 << (DFE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (DFE_W - 1));
  localparam int WINDOW_LOG2 = $clog2(WINDOW_SAMPLES);

  typedef enum int {
    ARRIVAL_LOCKSTEP,
    ARRIVAL_STAGGER,
    ARRIVAL_RANDOM
  } arrival_e;

  typedef struct {
    int unsigned power_in;
    int unsigned power_out;
    int          blank_count;
    int          scale;
  } window_record_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic open_drive = 1'b0;

  `include "tb_mitig_common.svh"

  // ==========================================================================
  // Test state
  // ==========================================================================

  longint unsigned        cycle = 0;
  int                     errors = 0;

  window_record_t         expected_windows            [BANDS] [$];
  logic            [15:0] last_sequence               [BANDS];
  int                     last_scale                  [BANDS];

  // Stimulus, written by the controller
  logic                   traffic_on = 1'b0;
  arrival_e               arrival = ARRIVAL_RANDOM;
  int                     lockstep_period = INPUT_GAP;
  int                     stagger_offset              [BANDS];
  int                     send_chance = 1;
  int                     amplitude                   [BANDS];
  int                     burst_rate                  [BANDS];
  int                     burst_max                   [BANDS];
  int                     quiet_rate                  [BANDS];

  // Generator state
  longint                 last_sent                   [BANDS];
  int                     burst_left                  [BANDS];
  int                     quiet_left                  [BANDS];

  // Activity counts
  int                     samples_checked             [BANDS];
  int                     windows_checked             [BANDS];
  int                     blanked_seen;
  int                     saturated_seen;
  int                     scale_increases;
  int                     scale_decreases;
  int                     restarts;
  int                     mid_window_restarts;
  int                     dropped_in_flight;
  int                     restart_collisions;
  int                     resets_in_traffic;
  int                     shared_arrivals;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // ==========================================================================
  // Sample values
  // ==========================================================================

  function automatic int clamp_sample(input int value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_MAX;
    end
    if (value < SAMPLE_MIN) begin
      return SAMPLE_MIN;
    end
    return value;
  endfunction

  function automatic int noise(input int level);
    int sum;
    sum = 0;
    for (int k = 0; k < 4; k++) begin
      sum += $urandom_range(2 * level, 0);
    end
    return clamp_sample((sum >>> 1) - 2 * level);
  endfunction

  function automatic int pulse();
    int magnitude;
    int pick;
    pick = $urandom_range(9, 0);
    case (pick)
      0: return SAMPLE_MIN;
      1: return SAMPLE_MAX;
      default: begin
        magnitude = $urandom_range(SAMPLE_MAX, 3000);
        return $urandom_range(1, 0) ? magnitude : -magnitude;
      end
    endcase
  endfunction

  task automatic make_sample(input int band, output int i, output int q);
    if (burst_left[band] > 0) begin
      i = pulse();
      q = $urandom_range(3, 0) == 0 ? noise(amplitude[band]) : pulse();
      burst_left[band]--;
    end else if (quiet_left[band] > 0) begin
      i = $urandom_range(2, 0) - 1;
      q = $urandom_range(2, 0) - 1;
      quiet_left[band]--;
    end else begin
      i = noise(amplitude[band]);
      q = noise(amplitude[band]);
      if ($urandom_range(burst_rate[band] - 1, 0) == 0) begin
        burst_left[band] = $urandom_range(burst_max[band], 1);
      end else if ($urandom_range(quiet_rate[band] - 1, 0) == 0) begin
        quiet_left[band] = $urandom_range(400, 5);
      end
    end
  endtask

  function automatic index_t random_index();
    index_t index;
    int     pick;
    index = {$urandom(), $urandom()};
    pick  = $urandom_range(3, 0);
    case (pick)
      0: index[WINDOW_LOG2-1:0] = '0;
      1: index[WINDOW_LOG2-1:0] = '1;
      default: ;
    endcase
    return index;
  endfunction

  // ==========================================================================
  // Checks, model calls and generator, once a cycle
  // ==========================================================================

  function automatic string band_label(input int band);
    return $sformatf("band %0d", band);
  endfunction

  task automatic check_output(input int band);
    if (!compare_output(band)) return;
    samples_checked[band]++;
    if (out_blanked[band]) begin
      blanked_seen++;
    end
    if (out_i[band] == 7 || out_i[band] == -7 || out_q[band] == 7 || out_q[band] == -7) begin
      saturated_seen++;
    end
  endtask

  task automatic check_window(input int band);
    window_record_t expected;
    if (expected_windows[band].size() == 0) begin
      fail($sformatf("band %0d: window latched with none expected", band));
      return;
    end
    expected = expected_windows[band].pop_front();
    if (status[band].power_in !== expected.power_in || status[band].power_out !== expected.power_out
        || status[band].blank_count !== QUANT_COUNT_W'(expected.blank_count)
        || status[band].scale !== SCALE_W'(expected.scale)
        || status[band].window_sequence !== last_sequence[band] + 16'd1
        || status[band].notch_frequency !== '0) begin
      fail($sformatf(
           "band %0d window: got power_in %0d power_out %0d blanks %0d scale %0d sequence %0d, expected %0d %0d %0d %0d %0d",
           band,
           status[band].power_in,
           status[band].power_out,
           status[band].blank_count,
           status[band].scale,
           status[band].window_sequence,
           expected.power_in,
           expected.power_out,
           expected.blank_count,
           expected.scale,
           last_sequence[band] + 16'd1
           ));
    end
    if (last_scale[band] >= 0 && expected.scale > last_scale[band]) begin
      scale_increases++;
    end
    if (last_scale[band] >= 0 && expected.scale < last_scale[band]) begin
      scale_decreases++;
    end
    last_scale[band]    = expected.scale;
    last_sequence[band] = status[band].window_sequence;
    windows_checked[band]++;
  endtask

  task automatic accept_input(input int band);
    window_record_t window;
    byte            i4;
    byte            q4;
    byte            blanked;
    int             closed;
    closed = kgm_mit_push(band, drive_index[band], shortint'(drive_i[band]),
                          shortint'(drive_q[band]), i4, q4, blanked);
    expect_sample(band, i4, q4, blanked);
    if (closed != 0) begin
      kgm_mit_window(band, window.power_in, window.power_out, window.blank_count, window.scale);
      expected_windows[band].push_back(window);
    end
  endtask

  function automatic logic may_send(input int band);
    if (!traffic_on || cycle - last_sent[band] < INPUT_GAP) begin
      return 1'b0;
    end
    if (next_first[band]) begin
      return 1'b1;
    end
    case (arrival)
      ARRIVAL_LOCKSTEP: return cycle % lockstep_period == 0;
      ARRIVAL_STAGGER:  return cycle % INPUT_GAP == stagger_offset[band];
      default:          return $urandom_range(send_chance - 1, 0) == 0;
    endcase
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_mitig: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    check_cycle_outputs();

    // Inputs of the cycle that ends here
    if (!rst_n || restart_drive) begin
      for (int band = 0; band < BANDS; band++) begin
        if (rst_n && drive_valid[band]) begin
          restart_collisions++;
        end
        if (expected_samples[band].size() != 0) begin
          dropped_in_flight++;
        end
        if (rst_n && next_index[band][WINDOW_LOG2-1:0] != '0) begin
          mid_window_restarts++;
        end
        expected_samples[band].delete();
        expected_windows[band].delete();
        next_index[band] = random_index();
        next_first[band] = 1'b1;
        if (!rst_n) begin
          last_sent[band]     = -INPUT_GAP;
          last_sequence[band] = '0;
        end
        last_scale[band] = -1;
      end
      if (rst_n) begin
        kgm_mit_restart();
        restarts++;
      end
    end else begin
      for (int band = 0; band < BANDS; band++) begin
        if (drive_valid[band]) begin
          accept_input(band);
        end
      end
      if ($countones(drive_valid) > 1) begin
        shared_arrivals++;
      end
    end

    // Inputs of the next cycle
    for (int band = 0; band < BANDS; band++) begin
      int i;
      int q;
      if (may_send(band)) begin
        make_sample(band, i, q);
        drive_sample(band, i, q);
        last_sent[band] = longint'(cycle);
      end else begin
        drive_idle(band);
      end
    end
  end

  // ==========================================================================
  // Segment settings
  // ==========================================================================

  task automatic choose_settings();
    mitig_cfg_t settings;
    for (int band = 0; band < BANDS; band++) begin
      int   level;
      int   scale;
      logic boundary;
      int   pick;
      int   low;
      int   high;

      pick = $urandom_range(6, 0);
      case (pick)
        0: level = 3;
        6: level = 0;
        1: level = 40;
        2: level = 300;
        3: level = 1200;
        4: level = 3000;
        default: level = 7000;
      endcase
      amplitude[band] = level;
      burst_rate[band] = level == 0 ? 1_000_000 : $urandom_range(1, 0) ? 60 : 800;
      burst_max[band] = $urandom_range(1, 0) ? 4 : 48;
      quiet_rate[band] = $urandom_range(1, 0) ? 150 : 3000;

      settings[band].blank_enable = $urandom_range(6, 0) != 0;
      pick = $urandom_range(4, 0);
      case (pick)
        0: settings[band].blank_threshold = BLANK_THRESHOLD_W'($urandom());
        1: settings[band].blank_threshold = '0;
        2: settings[band].blank_threshold = BLANK_THRESHOLD_W'($urandom_range(12288, 8000));
        default: settings[band].blank_threshold = BLANK_THRESHOLD_W'(level * $urandom_range(5, 2));
      endcase
      pick = $urandom_range(3, 0);
      case (pick)
        0: settings[band].blank_hold = '0;
        1: settings[band].blank_hold = BLANK_HOLD_W'($urandom());
        default: settings[band].blank_hold = BLANK_HOLD_W'($urandom_range(16, 1));
      endcase
      // The C model has no notches yet, so they stay disabled here and the
      // notch rows of this folder test them against their own reference.
      settings[band].notch_enable = '0;
      settings[band].notch_mu_shift = 4'($urandom());

      pick = $urandom_range(5, 0);
      case (pick)
        0: scale = $urandom_range(4095, 0);
        1: scale = $urandom_range(1, 0) ? 0 : 4095;
        default: scale = (8192 * $urandom_range(6, 1)) / (2 * level + 1);
      endcase
      if (scale > 4095) begin
        scale = 4095;
      end
      low  = $urandom_range(600, 0);
      high = low + $urandom_range(900, 0);
      if ($urandom_range(9, 0) == 0) begin
        high = $urandom_range(2047, 0);
      end
      if (high > 2047) begin
        high = 2047;
      end

      // A silent or fully blanked window has no large level, so limits of 0
      // and 1 meet the count exactly at the comparison boundary.
      boundary = (level == 0 || (settings[band].blank_enable && settings[band].blank_threshold == '0))
               && $urandom_range(1, 0);
      if (boundary) begin
        low  = $urandom_range(1, 0);
        high = $urandom_range(1, 0);
      end
      settings[band].scale_adaptive = boundary || $urandom_range(1, 0);
      settings[band].scale          = SCALE_W'(scale);
      settings[band].scale_low      = QUANT_COUNT_W'(low);
      settings[band].scale_high     = QUANT_COUNT_W'(high);

      kgm_mit_config(band, int'(settings[band].blank_enable), int'(settings[band].blank_threshold),
                     int'(settings[band].blank_hold), int'(settings[band].scale_adaptive),
                     int'(settings[band].scale), int'(settings[band].scale_low),
                     int'(settings[band].scale_high));
    end

    cfg <= settings;
    arrival         = arrival_e'($urandom_range(2, 0));
    lockstep_period = $urandom_range(20, INPUT_GAP);
    send_chance     = $urandom_range(6, 1);
    for (int band = 0; band < BANDS; band++) begin
      stagger_offset[band] = $urandom_range(INPUT_GAP - 1, 0);
    end
  endtask

  // ==========================================================================
  // Controller
  // ==========================================================================

  // Settings change on the edge that raises the restart and at least two
  // cycles after the last sample. The model takes settings on its next push,
  // so a sample still on its way to the model must not see the new ones.
  task automatic close_and_restart();
    int closed_cycles;
    closed_cycles = $urandom_range(1, 0) ? $urandom_range(6, 2) : $urandom_range(60, 2);
    traffic_on <= 1'b0;
    open_drive <= 1'b0;
    repeat (closed_cycles) @(posedge clk);
    choose_settings();
    restart_drive <= 1'b1;
    open_drive    <= 1'b1;
    @(posedge clk);
    restart_drive <= 1'b0;
    traffic_on    <= 1'b1;
  endtask

  task automatic restart_in_traffic();
    restart_drive <= 1'b1;
    @(posedge clk);
    restart_drive <= 1'b0;
  endtask

  task automatic reset_in_traffic();
    resets_in_traffic++;
    rst_n      <= 1'b0;
    open_drive <= 1'b0;
    repeat ($urandom_range(20, 1)) @(posedge clk);
    rst_n         <= 1'b1;
    restart_drive <= 1'b1;
    open_drive    <= 1'b1;
    @(posedge clk);
    restart_drive <= 1'b0;
  endtask

  task automatic run_segment(input int segment, input int reset_segment);
    int length;
    int event_at;
    length   = $urandom_range(SEGMENT_MAX, SEGMENT_MIN);
    event_at = $urandom_range(length - 1, 1);
    for (int step = 0; step < length; step++) begin
      @(posedge clk);
      if (step == event_at) begin
        if (segment == reset_segment) begin
          reset_in_traffic();
        end else if ($urandom_range(2, 0) == 0) begin
          restart_in_traffic();
        end
      end
    end
  endtask

  initial begin
    int reset_segment;

    for (int band = 0; band < BANDS; band++) begin
      next_index[band]      = '0;
      next_first[band]      = 1'b1;
      last_sent[band]       = -INPUT_GAP;
      last_sequence[band]   = '0;
      last_scale[band]      = -1;
      burst_left[band]      = 0;
      quiet_left[band]      = 0;
      amplitude[band]       = 100;
      burst_rate[band]      = 100;
      burst_max[band]       = 1;
      quiet_rate[band]      = 100;
      stagger_offset[band]  = 0;
      samples_checked[band] = 0;
      windows_checked[band] = 0;
      drive_index[band]     = '0;
      drive_i[band]         = '0;
      drive_q[band]         = '0;
    end
    cfg                 = '0;
    blanked_seen        = 0;
    saturated_seen      = 0;
    scale_increases     = 0;
    scale_decreases     = 0;
    restarts            = 0;
    mid_window_restarts = 0;
    dropped_in_flight   = 0;
    restart_collisions  = 0;
    resets_in_traffic   = 0;
    shared_arrivals     = 0;
    reset_segment       = $urandom_range(SEGMENTS - 1, 1);

    // Reset, then the restart in the first cycle after release and samples
    // from the cycle after it
    repeat ($urandom_range(8, 2)) @(posedge clk);
    choose_settings();
    rst_n         <= 1'b1;
    restart_drive <= 1'b1;
    open_drive    <= 1'b1;
    arrival       <= ARRIVAL_LOCKSTEP;
    traffic_on    <= 1'b1;
    @(posedge clk);
    restart_drive <= 1'b0;
    run_segment(0, reset_segment);

    for (int segment = 1; segment < SEGMENTS; segment++) begin
      close_and_restart();
      run_segment(segment, reset_segment);
    end

    traffic_on <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    finish_test();
  end

  // ==========================================================================
  // Summary
  // ==========================================================================

  task automatic finish_test();
    int model_errors;
    int samples_total;
    int windows_total;

    model_errors  = kgm_mit_errors();
    samples_total = 0;
    windows_total = 0;
    for (int band = 0; band < BANDS; band++) begin
      samples_total += samples_checked[band];
      windows_total += windows_checked[band];
      if (expected_samples[band].size() != 0 || expected_windows[band].size() != 0) begin
        fail($sformatf(
             "band %0d: %0d samples and %0d windows never came out",
             band,
             expected_samples[band].size(),
             expected_windows[band].size()
             ));
      end
      if (windows_checked[band] == 0) begin
        fail($sformatf("band %0d: no window was checked", band));
      end
    end
    if (model_errors != 0) begin
      fail($sformatf("model reported %0d input errors", model_errors));
    end
    if (blanked_seen == 0) begin
      fail("no blanked sample was seen");
    end
    if (resets_in_traffic == 0) begin
      fail("no reset in traffic was run");
    end
    if (shared_arrivals == 0) begin
      fail("no two bands arrived in the same cycle");
    end

    $display("tb_mitig: %0d cycles, %0d samples (L1 %0d, G1 %0d, L5 %0d), %0d windows", cycle,
             samples_total, samples_checked[BAND_L1], samples_checked[BAND_G1],
             samples_checked[BAND_L5], windows_total);
    $display("tb_mitig: %0d blanked, %0d saturated, scale up %0d down %0d", blanked_seen,
             saturated_seen, scale_increases, scale_decreases);
    $display("tb_mitig: %0d cycles with samples of two or more bands", shared_arrivals);
    $display(
        "tb_mitig: %0d restarts (%0d band starts mid-window), %0d in-flight drops, %0d restart-cycle samples, %0d resets in traffic",
        restarts, mid_window_restarts, dropped_in_flight, restart_collisions, resets_in_traffic);
    if (errors == 0) begin
      $display("PASS tb_mitig");
      $finish;
    end else begin
      $display("FAIL tb_mitig: %0d errors", errors);
      $fatal(1, "tb_mitig failed");
    end
  endtask

endmodule
