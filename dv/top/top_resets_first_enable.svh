// ============================================================================
// top_resets_first_enable.svh : ENABLE in the first cycle after a core reset
// ============================================================================

localparam int FIRST_ENABLE_ROUNDS = 2;
localparam int FIRST_ENABLE_PHASE = 8192;
localparam int MIT_RESET_THRESHOLD = 32'h7FFF;
localparam int MIT_RESET_HOLD = 32'h10;
localparam int MIT_RESET_SCALE = 32'h200;
localparam int MIT_RESET_SCALE_LOW = 32'h40;
localparam int MIT_RESET_SCALE_HIGH = 32'h100;

// The sample path as a core reset leaves it, in the settings and the model
function automatic void reset_sample_settings();
  for (int band = 0; band < BANDS; band++) begin
    sample_settings.nco[band] = 0;
    sample_settings.blank_enable[band] = 0;
    sample_settings.threshold[band] = MIT_RESET_THRESHOLD;
    sample_settings.hold[band] = MIT_RESET_HOLD;
    sample_settings.adaptive[band] = 0;
    sample_settings.scale[band] = MIT_RESET_SCALE;
    sample_settings.scale_low[band] = MIT_RESET_SCALE_LOW;
    sample_settings.scale_high[band] = MIT_RESET_SCALE_HIGH;
    kgm_mit_config(band, 0, MIT_RESET_THRESHOLD, MIT_RESET_HOLD, 0, MIT_RESET_SCALE,
                   MIT_RESET_SCALE_LOW, MIT_RESET_SCALE_HIGH);
  end
endfunction

// Core resets under register traffic, each released with SAMPLE_CTRL.ENABLE
// written in the first cycle. The timebase must open within 16 ADC periods
// at a restart count no earlier than the release, and the sub-band samples
// from it must match the model with the reset settings.
task automatic test_resets_first_enable();
  logic [31:0] scratch;
  logic [31:0] data;
  longint unsigned released;
  longint unsigned c0;
  int unsigned hold;

  build_sky();
  choose_sample_settings();
  u_adc.enable = 1'b1;
  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);
  configure_sample_path();
  open_timebase();
  compare_windows(1, 1'b1);
  u_monitor.check_agc = 1'b0;

  for (int round = 0; round < FIRST_ENABLE_ROUNDS; round++) begin
    scratch = $urandom;
    u_axil.write(REG_SCRATCH, scratch);
    u_monitor.stop();
    hold = 1 + $urandom_range(30);

    traffic_stop = 1'b0;
    fork
      register_traffic(scratch);
      begin
        wait_core(40 + $urandom_range(200));
        @(posedge core_clk);
        core_rst_n <= 1'b0;
        repeat (hold) @(posedge core_clk);
        traffic_stop = 1'b1;
      end
    join
    while (u_axil.write_busy || u_axil.read_busy) @(posedge core_clk);

    // Released early in a G1 mitigation window, so that no window of any
    // sub-band closes before the sequence bases are read
    while (u_monitor.count % FIRST_ENABLE_PHASE < 64 || u_monitor.count % FIRST_ENABLE_PHASE > 256) begin
      @(posedge core_clk);
    end

    // ENABLE and a read in the first cycle after the release
    u_axil.valid_delay_max = 0;
    core_rst_n <= 1'b1;
    released = u_monitor.count;
    fork
      u_axil.write(REG_SAMPLE_CTRL, 32'h1);
      u_axil.read_expect(REG_SCRATCH, 32'h0);
    join
    u_axil.valid_delay_max = 2;
    wait_adc(OPEN_BOUND_PERIODS);
    u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0001_0001, 32'hFFFF_0001);
    read_restart_count(released, released + OPEN_BOUND_PERIODS, c0);
    read_sequence_bases(1'b0, 1'b1);
    $display(
        "tb_top: core reset of at least %0d cycles released at ADC count %0d, timebase open at %0d",
        hold, released, c0);

    // The first mitigation window after the restart closes 1,024 G1 samples
    // on, long after the bases were read.
    reset_sample_settings();
    u_monitor.start(c0, 0, 0, 0);
    compare_windows(2, 1'b0);
  end
  check_latest_count();
endtask
