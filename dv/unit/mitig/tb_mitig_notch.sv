// ============================================================================
// tb_mitig_notch.sv : adaptive notches of kg_mitig against a C reference
// ============================================================================

module tb_mitig_notch;
  import kg_pkg::*;

  // ==========================================================================
  // Reference
  // ==========================================================================

  import "DPI-C" function void nref_seed(input int seed);
  import "DPI-C" function void nref_config(
    input int band,
    input int blank_enable,
    input int blank_threshold,
    input int blank_hold,
    input int notch_enable,
    input int shift,
    input int scale
  );
  import "DPI-C" function void nref_restart();
  import "DPI-C" function void nref_jammer(
    input int  band,
    input int  jammer,
    input real amplitude,
    input real frequency,
    input real sweep
  );
  import "DPI-C" function void nref_noise(
    input int  band,
    input real sigma
  );
  import "DPI-C" function void nref_next(
    input  int      band,
    input  int      pulse,
    output shortint i,
    output shortint q
  );
  import "DPI-C" function int nref_push(
    input  int      band,
    input  shortint i,
    input  shortint q,
    output byte     i4,
    output byte     q4,
    output byte     blanked,
    input  longint  index
  );
  import "DPI-C" function void nref_window(
    input  int band,
    output int frequency0,
    output int frequency1
  );
  import "DPI-C" function real nref_window_jammer(
    input int band,
    input int jammer
  );
  import "DPI-C" function void nref_bound(
    input int band,
    input int bound
  );
  import "DPI-C" function void nref_measure_start(input int band);
  import "DPI-C" function void nref_output(
    input int band,
    input int i4,
    input int q4
  );
  import "DPI-C" function real nref_output_depth(
    input int band,
    input int jammer
  );
  import "DPI-C" function real nref_model_depth(
    input int band,
    input int jammer
  );
  import "DPI-C" function longint nref_lock(
    input int band,
    input int jammer
  );
  import "DPI-C" function int nref_errors();

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int INPUT_GAP = 12;
  localparam int DRAIN_CYCLES = 64;
  localparam int MEASURE_SAMPLES = 8192;
  localparam int WINDOW_LOG2 = $clog2(WINDOW_SAMPLES);
  localparam int JAMMERS = 2;
  localparam real JAMMER_AMPLITUDE[JAMMERS] = '{1024.0, 724.0};
  localparam real NOISE_SIGMA = 32.0;
  localparam int MEASURE_SCALE = 512;
  localparam real CW_DEPTH_MIN = 40.0;
  localparam real SWEEP_DEPTH_MIN = 30.0;

  // Nominal core cycles per sample: L1/E1, G1, L5/E5a
  localparam int SPACING[BANDS] = '{28, 56, 14};
  localparam string BAND_NAME[BANDS] = '{"L1", "G1", "L5"};

  typedef enum int {
    SCENARIO_CW,
    SCENARIO_SWEEP,
    SCENARIO_PAIR,
    SCENARIO_ENABLE,
    SCENARIO_RESTART,
    SCENARIO_RANDOM
  } scenario_e;

  typedef struct {
    int     frequency[NOTCHES];
    real    jammer[JAMMERS];
    longint count;
  } window_record_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic open_drive = 1'b1;

  `include "tb_mitig_common.svh"

  // ==========================================================================
  // Test state
  // ==========================================================================

  scenario_e              scenario;
  longint unsigned        cycle = 0;
  longint unsigned        watchdog_cycles;
  int                     errors = 0;

  window_record_t         expected_windows      [BANDS] [      $];
  window_record_t         read_windows          [BANDS] [      $];
  logic            [15:0] last_sequence         [BANDS];

  // Stimulus, written by the controller
  logic                   traffic_on = 1'b0;
  logic                   random_spacing = 1'b0;
  int                     pulse_rate            [BANDS];
  int                     samples_wanted        [BANDS];

  // Per-band scenario
  int                     notch_enable          [BANDS];
  int                     active_enable         [BANDS];
  int                     notch_shift           [BANDS];
  int                     jammer_count          [BANDS];
  real                    jammer_frequency      [BANDS] [JAMMERS];
  real                    jammer_sweep          [BANDS] [JAMMERS];
  real                    lock_limit            [BANDS];
  int                     readback_bound        [BANDS];
  real                    depth_minimum         [BANDS];

  // Generator state
  longint                 next_send             [BANDS];
  int                     samples_sent          [BANDS];
  int                     outputs_seen          [BANDS];

  // Activity counts
  int                     samples_checked       [BANDS];
  int                     windows_checked       [BANDS];
  int                     blanked_seen;
  int                     restarts;
  int                     resets_in_traffic;
  int                     first_cycle_samples;
  logic                   restart_last = 1'b0;
  int                     enable_windows        [    4];
  int                     settings_changes;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // ==========================================================================
  // Checks, reference calls and generator, once a cycle
  // ==========================================================================

  function automatic string band_label(input int band);
    return BAND_NAME[band];
  endfunction

  task automatic check_output(input int band);
    if (!compare_output(band)) return;
    samples_checked[band]++;
    outputs_seen[band]++;
    if (out_blanked[band]) begin
      blanked_seen++;
    end
    if (samples_wanted[band] > 0 && outputs_seen[band] == samples_wanted[band] - MEASURE_SAMPLES) begin
      nref_measure_start(band);
    end
    nref_output(band, int'(out_i[band]), int'(out_q[band]));
  endtask

  task automatic check_window(input int band);
    window_record_t expected;
    if (expected_windows[band].size() == 0) begin
      fail($sformatf("%s: window latched with none expected", BAND_NAME[band]));
      return;
    end
    expected = expected_windows[band].pop_front();
    for (int notch = 0; notch < NOTCHES; notch++) begin
      if (status[band].notch_frequency[notch] !== 16'(expected.frequency[notch])) begin
        fail($sformatf(
             "%s window: notch %0d frequency %h, expected %h",
             BAND_NAME[band],
             notch,
             status[band].notch_frequency[notch],
             16'(expected.frequency[notch])
             ));
      end
      expected.frequency[notch] = int'($signed(status[band].notch_frequency[notch]));
    end
    if (status[band].window_sequence !== last_sequence[band] + 16'd1) begin
      fail($sformatf(
           "%s window: sequence %0d after %0d",
           BAND_NAME[band],
           status[band].window_sequence,
           last_sequence[band]
           ));
    end
    last_sequence[band] = status[band].window_sequence;
    read_windows[band].push_back(expected);
    windows_checked[band]++;
  endtask

  task automatic accept_input(input int band);
    window_record_t window;
    byte            i4;
    byte            q4;
    byte            blanked;
    int             closed;
    closed = nref_push(
        band,
        shortint'(drive_i[band]),
        shortint'(drive_q[band]),
        i4,
        q4,
        blanked,
        longint'(drive_index[band])
    );
    expect_sample(band, i4, q4, blanked);
    samples_sent[band]++;
    if (closed != 0) begin
      nref_window(band, window.frequency[0], window.frequency[1]);
      for (int jammer = 0; jammer < JAMMERS; jammer++) begin
        window.jammer[jammer] = nref_window_jammer(band, jammer);
      end
      window.count = longint'(samples_sent[band]);
      expected_windows[band].push_back(window);
      enable_windows[active_enable[band]]++;
      active_enable[band] = notch_enable[band];
    end
  endtask

  function automatic logic may_send(input int band);
    if (!traffic_on || longint'(cycle) < next_send[band]) begin
      return 1'b0;
    end
    if (samples_wanted[band] > 0 && samples_sent[band] + int'(drive_valid[band])
        >= samples_wanted[band]) begin
      return 1'b0;
    end
    // Random arrivals send at once after a restart when the gap allows, so
    // that samples meet the first cycle after it
    if (random_spacing && (restart_drive || !rst_n)) begin
      return 1'b1;
    end
    return random_spacing ? $urandom_range(3, 0) == 0 : 1'b1;
  endfunction

  function automatic void forget_in_flight(input int band, input logic core_reset);
    expected_samples[band].delete();
    expected_windows[band].delete();
    next_index[band] = {$urandom(), $urandom()};
    if ($urandom_range(1, 0) == 0) begin
      next_index[band][WINDOW_LOG2-1:0] = '0;
    end
    next_first[band] = 1'b1;
    active_enable[band] = notch_enable[band];
    samples_sent[band] = 0;
    outputs_seen[band] = 0;
    read_windows[band].delete();
    if (core_reset) begin
      last_sequence[band] = '0;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("FAIL tb_mitig_notch: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    check_cycle_outputs();

    // Inputs of the cycle that ends here
    if (rst_n && !restart_drive && restart_last && drive_valid != '0) begin
      first_cycle_samples++;
    end
    restart_last <= !rst_n || restart_drive;
    if (!rst_n || restart_drive) begin
      for (int band = 0; band < BANDS; band++) begin
        forget_in_flight(band, !rst_n);
      end
      nref_restart();
    end else begin
      for (int band = 0; band < BANDS; band++) begin
        if (drive_valid[band]) begin
          accept_input(band);
        end
      end
    end

    // Inputs of the next cycle
    for (int band = 0; band < BANDS; band++) begin
      shortint i;
      shortint q;
      int      pulse;
      if (may_send(band)) begin
        pulse = 0;
        if (pulse_rate[band] > 0 && $urandom_range(pulse_rate[band] - 1, 0) == 0) begin
          pulse = $urandom_range(7000, 3000);
        end
        nref_next(band, pulse, i, q);
        drive_sample(band, i, q);
        next_send[band]   = longint'(cycle) + (random_spacing ? INPUT_GAP
                                                              : SPACING[band] + $urandom_range(1,
                                                                                               0));
      end else begin
        drive_idle(band);
      end
    end
  end

  // ==========================================================================
  // Settings
  // ==========================================================================

  int blank_enable   [BANDS];
  int blank_threshold[BANDS];
  int blank_hold     [BANDS];
  int scale_setting  [BANDS];

  // Writes the settings of every band to the design and the reference
  function automatic void apply_settings();
    mitig_cfg_t settings;
    settings = '0;
    for (int band = 0; band < BANDS; band++) begin
      settings[band].blank_enable    = blank_enable[band] != 0;
      settings[band].blank_threshold = BLANK_THRESHOLD_W'(blank_threshold[band]);
      settings[band].blank_hold      = BLANK_HOLD_W'(blank_hold[band]);
      settings[band].notch_enable    = NOTCHES'(notch_enable[band]);
      settings[band].notch_mu_shift  = 4'(notch_shift[band]);
      settings[band].scale_adaptive  = 1'b0;
      settings[band].scale           = SCALE_W'(scale_setting[band]);
      settings[band].scale_low       = '0;
      settings[band].scale_high      = '1;
      nref_config(band, blank_enable[band], blank_threshold[band], blank_hold[band],
                  notch_enable[band], notch_shift[band], scale_setting[band]);
    end
    cfg = settings;
  endfunction

  // A change is safe for every band when each has sent at least two samples
  // of its window and not its last one, so that every stage of the chain
  // takes it at the same window boundary as the reference.
  function automatic logic mid_window();
    for (int band = 0; band < BANDS; band++) begin
      int position;
      position = int'(next_index[band][WINDOW_LOG2-1:0]);
      if (traffic_on && (position < 3 || position > WINDOW_SAMPLES - 2)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic change_settings_mid_window();
    do begin
      @(posedge clk);
    end while (!mid_window());
    apply_settings();
    settings_changes++;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  function automatic real wrap(input real frequency);
    return frequency - $floor(frequency + 0.5);
  endfunction

  function automatic real start_frequency(input int notch);
    return notch == 0 ? 0.25 : -0.25;
  endfunction

  function automatic real circle_distance(input real a, input real b);
    real d;
    d = wrap(a - b);
    return d < 0.0 ? -d : d;
  endfunction

  function automatic real random_frequency();
    return real'($urandom_range(1_000_000, 0)) / 1_000_000.0 - 0.5;
  endfunction

  // Sets up one band for a lock and depth measurement and returns its length
  function automatic int plan_band(input int band, input scenario_e kind);
    int  shift;
    int  notch;
    real distance;
    real sweep_rate;

    shift = $urandom_range(12, 9);
    notch = $urandom_range(1, 0);
    notch_shift[band] = shift;
    readback_bound[band] = (1 << shift) / 16 + 16;
    jammer_sweep[band][0] = 0.0;
    jammer_sweep[band][1] = 0.0;
    jammer_frequency[band][0] = random_frequency();
    jammer_frequency[band][1] = 0.0;
    depth_minimum[band] = CW_DEPTH_MIN;

    case (kind)
      SCENARIO_SWEEP: begin
        notch_enable[band] = 1 << notch;
        jammer_count[band] = 1;
        sweep_rate = real'(1 << shift) / real'(64'd1 << 26);
        jammer_sweep[band][0] = $urandom_range(1, 0) ? sweep_rate : -sweep_rate;
        distance = circle_distance(jammer_frequency[band][0], start_frequency(notch));
        lock_limit[band] = 4.0 / 3.0 * distance * real'(64'd1 << (24 - shift)) + 1024.0;
        depth_minimum[band] = SWEEP_DEPTH_MIN;
      end
      SCENARIO_PAIR: begin
        notch_enable[band] = 3;
        jammer_count[band] = 2;
        jammer_frequency[band][1] = wrap(
            jammer_frequency[band][0] + 0.1 + 0.8 * real'($urandom_range(
                1_000_000, 0)) / 1_000_000.0
        );
        lock_limit[band] = real'(64'd1 << (23 - shift)) + 1024.0;
      end
      default: begin
        notch_enable[band] = 1 << notch;
        jammer_count[band] = 1;
        distance = circle_distance(jammer_frequency[band][0], start_frequency(notch));
        lock_limit[band] = distance * real'(64'd1 << (24 - shift)) + 1024.0;
      end
    endcase

    for (int jammer = 0; jammer < JAMMERS; jammer++) begin
      nref_jammer(band, jammer, jammer < jammer_count[band] ? JAMMER_AMPLITUDE[jammer] : 0.0,
                  jammer_frequency[band][jammer], jammer_sweep[band][jammer]);
    end
    nref_noise(band, NOISE_SIGMA);
    nref_bound(band, readback_bound[band]);
    blank_enable[band]    = 0;
    blank_threshold[band] = 32767;
    blank_hold[band]      = 0;
    scale_setting[band]   = MEASURE_SCALE;
    pulse_rate[band]      = 0;
    return int'($ceil(lock_limit[band])) + MEASURE_SAMPLES + WINDOW_SAMPLES;
  endfunction

  // Lock time, readback and depth of one band after its run
  task automatic judge_band(input int band);
    longint lock_sample;
    longint window_lock;
    real    output_depth;
    real    model_depth;
    int     worst_error;
    int     error;
    int     best;

    for (int jammer = 0; jammer < jammer_count[band]; jammer++) begin
      lock_sample  = nref_lock(band, jammer);
      output_depth = nref_output_depth(band, jammer);
      model_depth  = nref_model_depth(band, jammer);
      worst_error  = 0;
      window_lock  = 0;
      for (int w = 0; w < read_windows[band].size(); w++) begin
        best = 1 << 30;
        for (int notch = 0; notch < NOTCHES; notch++) begin
          if ((notch_enable[band] >> notch) & 1) begin
            error = int'($ceil(
                circle_distance(
                    real'(read_windows[band][w].frequency[notch]) / 65536.0,
                    read_windows[band][w].jammer[jammer] / 65536.0
                ) * 65536.0
            ));
            best = error < best ? error : best;
          end
        end
        if (best > readback_bound[band]) begin
          window_lock = read_windows[band][w].count;
        end
        if (read_windows[band][w].count >= lock_sample) begin
          worst_error = best > worst_error ? best : worst_error;
        end
      end
      $display(
          "tb_mitig_notch: %s jammer %0d at %.5f sweep %.3g, notches %0d shift %0d: lock %0d (limit %.0f, readback window %0d), readback error %0d (bound %0d), depth %.1f dB (reference %.1f dB, minimum %.0f dB)",
          BAND_NAME[band], jammer, jammer_frequency[band][jammer], jammer_sweep[band][jammer],
          notch_enable[band], notch_shift[band], lock_sample, lock_limit[band], window_lock,
          worst_error, readback_bound[band], output_depth, model_depth, depth_minimum[band]);
      if (real'(lock_sample) > lock_limit[band]) begin
        fail($sformatf(
             "%s jammer %0d: lock at sample %0d, limit %.0f",
             BAND_NAME[band],
             jammer,
             lock_sample,
             lock_limit[band]
             ));
      end
      if (real'(window_lock) > lock_limit[band] + real'(WINDOW_SAMPLES)) begin
        fail($sformatf(
             "%s jammer %0d: readback out of bound at the window ending at sample %0d",
             BAND_NAME[band],
             jammer,
             window_lock
             ));
      end
      if (worst_error > readback_bound[band]) begin
        fail($sformatf(
             "%s jammer %0d: readback error %0d after lock, bound %0d",
             BAND_NAME[band],
             jammer,
             worst_error,
             readback_bound[band]
             ));
      end
      if (output_depth < depth_minimum[band]) begin
        fail($sformatf(
             "%s jammer %0d: depth %.1f dB, minimum %.0f dB",
             BAND_NAME[band],
             jammer,
             output_depth,
             depth_minimum[band]
             ));
      end
    end
  endtask

  task automatic wait_for_samples();
    logic done;
    do begin
      @(posedge clk);
      done = 1'b1;
      for (int band = 0; band < BANDS; band++) begin
        if (samples_wanted[band] > 0 && outputs_seen[band] < samples_wanted[band]) begin
          done = 1'b0;
        end
      end
    end while (!done);
  endtask

  task automatic restart_in_traffic();
    restarts++;
    restart_drive <= 1'b1;
    @(posedge clk);
    restart_drive <= 1'b0;
  endtask

  task automatic reset_in_traffic();
    resets_in_traffic++;
    rst_n <= 1'b0;
    repeat ($urandom_range(20, 1)) @(posedge clk);
    rst_n         <= 1'b1;
    restart_drive <= 1'b1;
    @(posedge clk);
    restart_drive <= 1'b0;
  endtask

  // One lock measurement on every band from a restart
  task automatic run_measurement(input scenario_e kind);
    longint longest;
    longest = 0;
    for (int band = 0; band < BANDS; band++) begin
      samples_wanted[band] = plan_band(band, kind);
      if (longint'(samples_wanted[band]) * SPACING[band] > longest) begin
        longest = longint'(samples_wanted[band]) * SPACING[band];
      end
    end
    watchdog_cycles = cycle + 2 * longest + 100_000;
    apply_settings();
    restart_in_traffic();
    traffic_on <= 1'b1;
    wait_for_samples();
    for (int band = 0; band < BANDS; band++) begin
      judge_band(band);
    end
  endtask

  // Enables and the blanker changed at window boundaries under a jammer
  task automatic run_enable();
    for (int band = 0; band < BANDS; band++) begin
      void'(plan_band(band, SCENARIO_CW));
      samples_wanted[band]  = 0;
      notch_shift[band]     = 11;
      blank_enable[band]    = 1;
      blank_threshold[band] = 4000;
      blank_hold[band]      = 3;
      pulse_rate[band]      = 300;
      scale_setting[band]   = 2000;
    end
    watchdog_cycles = cycle + 4_000_000;
    apply_settings();
    restart_in_traffic();
    traffic_on <= 1'b1;
    for (int change = 0; change < 24; change++) begin
      repeat ($urandom_range(60_000, 10_000)) @(posedge clk);
      for (int band = 0; band < BANDS; band++) begin
        notch_enable[band] = $urandom_range(3, 0);
        if ($urandom_range(3, 0) == 0) begin
          notch_shift[band] = $urandom_range(15, 4);
        end
        blank_enable[band] = $urandom_range(3, 0) != 0;
      end
      change_settings_mid_window();
    end
    traffic_on <= 1'b0;
  endtask

  // Restarts and a core reset while the notches are locked, then a measured lock
  task automatic run_restart();
    int reset_at;
    for (int band = 0; band < BANDS; band++) begin
      void'(plan_band(band, SCENARIO_CW));
      samples_wanted[band] = 0;
      notch_enable[band]   = 3;
      notch_shift[band]    = 12;
    end
    watchdog_cycles = cycle + 6_000_000;
    apply_settings();
    restart_in_traffic();
    traffic_on <= 1'b1;
    reset_at = $urandom_range(4, 1);
    for (int event_number = 0; event_number < 6; event_number++) begin
      repeat ($urandom_range(200_000, 20_000)) @(posedge clk);
      if (event_number == reset_at) begin
        reset_in_traffic();
      end else begin
        restart_in_traffic();
      end
    end
    traffic_on <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    run_measurement(SCENARIO_CW);
  endtask

  // Random settings, jammers, pulses, arrivals, restarts and a reset
  task automatic run_random();
    int reset_segment;
    random_spacing  = 1'b1;
    watchdog_cycles = cycle + 8_000_000;
    reset_segment   = $urandom_range(11, 1);
    for (int segment = 0; segment < 12; segment++) begin
      for (int band = 0; band < BANDS; band++) begin
        int  level;
        real amplitude;
        samples_wanted[band]  = 0;
        notch_enable[band]    = $urandom_range(3, 0);
        notch_shift[band]     = $urandom_range(15, 0);
        blank_enable[band]    = $urandom_range(2, 0) != 0;
        blank_threshold[band] = $urandom_range(8191, 2000);
        blank_hold[band]      = $urandom_range(20, 0);
        pulse_rate[band]      = $urandom_range(1, 0) ? 0 : $urandom_range(2000, 50);
        scale_setting[band]   = $urandom_range(4095, 1);
        level                 = $urandom_range(3, 0);
        for (int jammer = 0; jammer < JAMMERS; jammer++) begin
          amplitude = jammer < level ? real'($urandom_range(8000, 0)) : 0.0;
          nref_jammer(band, jammer, amplitude, random_frequency(), $urandom_range(1, 0
                      ) ? 0.0 : random_frequency() / 4096.0);
        end
        nref_noise(band, real'($urandom_range(2000, 0)));
        nref_bound(band, 16);
      end
      if (segment == 0) begin
        apply_settings();
        restart_in_traffic();
      end else begin
        change_settings_mid_window();
      end
      traffic_on <= 1'b1;
      repeat ($urandom_range(250_000, 50_000)) @(posedge clk);
      if (segment == reset_segment) begin
        reset_in_traffic();
      end else if ($urandom_range(1, 0) == 0) begin
        restart_in_traffic();
      end
    end
    traffic_on <= 1'b0;
  endtask

  // ==========================================================================
  // Controller
  // ==========================================================================

  initial begin
    string name;
    int    seed;

    if (!$value$plusargs("scenario=%s", name)) begin
      name = "random";
    end
    case (name)
      "cw":      scenario = SCENARIO_CW;
      "sweep":   scenario = SCENARIO_SWEEP;
      "pair":    scenario = SCENARIO_PAIR;
      "enable":  scenario = SCENARIO_ENABLE;
      "restart": scenario = SCENARIO_RESTART;
      default:   scenario = SCENARIO_RANDOM;
    endcase
    seed = $urandom();
    nref_seed(seed);

    for (int band = 0; band < BANDS; band++) begin
      next_index[band]      = '0;
      next_first[band]      = 1'b1;
      next_send[band]       = 0;
      samples_sent[band]    = 0;
      samples_wanted[band]  = 0;
      outputs_seen[band]    = 0;
      samples_checked[band] = 0;
      windows_checked[band] = 0;
      last_sequence[band]   = '0;
      pulse_rate[band]      = 0;
      notch_enable[band]    = 0;
      active_enable[band]   = 0;
      notch_shift[band]     = 4;
      jammer_count[band]    = 0;
      blank_enable[band]    = 0;
      blank_threshold[band] = 32767;
      blank_hold[band]      = 0;
      scale_setting[band]   = MEASURE_SCALE;
      drive_index[band]     = '0;
      drive_i[band]         = '0;
      drive_q[band]         = '0;
    end
    for (int pattern = 0; pattern < 4; pattern++) begin
      enable_windows[pattern] = 0;
    end
    blanked_seen        = 0;
    first_cycle_samples = 0;
    restarts            = 0;
    resets_in_traffic   = 0;
    settings_changes    = 0;
    watchdog_cycles     = 1_000_000;
    apply_settings();

    repeat ($urandom_range(8, 2)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (scenario)
      SCENARIO_ENABLE:  run_enable();
      SCENARIO_RESTART: run_restart();
      SCENARIO_RANDOM:  run_random();
      default:          run_measurement(scenario);
    endcase

    traffic_on <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    finish_test(name);
  end

  // ==========================================================================
  // Summary
  // ==========================================================================

  task automatic finish_test(input string name);
    int samples_total;
    int windows_total;

    samples_total = 0;
    windows_total = 0;
    for (int band = 0; band < BANDS; band++) begin
      samples_total += samples_checked[band];
      windows_total += windows_checked[band];
      if (expected_samples[band].size() != 0 || expected_windows[band].size() != 0) begin
        fail($sformatf(
             "%s: %0d samples and %0d windows never came out",
             BAND_NAME[band],
             expected_samples[band].size(),
             expected_windows[band].size()
             ));
      end
      if (windows_checked[band] == 0) begin
        fail($sformatf("%s: no window was checked", BAND_NAME[band]));
      end
    end
    if (nref_errors() != 0) begin
      fail($sformatf("reference reported %0d errors", nref_errors()));
    end
    if (scenario == SCENARIO_ENABLE) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        if (enable_windows[pattern] == 0) begin
          fail($sformatf("no window ran with notch enables %0d", pattern));
        end
      end
      if (blanked_seen == 0) begin
        fail("no blanked sample was seen");
      end
    end
    if ((scenario == SCENARIO_RESTART || scenario == SCENARIO_RANDOM) && resets_in_traffic == 0) begin
      fail("no reset in traffic was run");
    end
    if (scenario == SCENARIO_RANDOM && first_cycle_samples == 0) begin
      fail("no sample came in the first cycle after a restart or reset");
    end

    $display("tb_mitig_notch %s: %0d cycles, %0d samples (L1 %0d, G1 %0d, L5 %0d), %0d windows",
             name, cycle, samples_total, samples_checked[BAND_L1], samples_checked[BAND_G1],
             samples_checked[BAND_L5], windows_total);
    $display(
        "tb_mitig_notch %s: windows by enables %0d %0d %0d %0d, %0d blanked, %0d setting changes, %0d restarts, %0d resets in traffic, %0d first-cycle samples",
        name, enable_windows[0], enable_windows[1], enable_windows[2], enable_windows[3],
        blanked_seen, settings_changes, restarts, resets_in_traffic, first_cycle_samples);
    if (errors == 0) begin
      $display("PASS tb_mitig_notch");
      $finish;
    end else begin
      $display("FAIL tb_mitig_notch: %0d errors", errors);
      $fatal(1, "tb_mitig_notch failed");
    end
  endtask

endmodule
