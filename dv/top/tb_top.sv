// ============================================================================
// tb_top.sv : top-level testbench of kg_top
// ============================================================================

`timescale 1ps / 1ps

module tb_top;
  import tb_top_pkg::*;
  import kg_model_dpi::*;
  import kg_channel_dpi::*;
  import kg_acq_dpi::*;

  parameter int NUM_CHANNELS = 128;
  parameter int NUM_ENGINES = 2;
  parameter int NUM_LANES = 8;
  parameter int FFT_MAX_POINTS = 16384;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  logic core_clk = 1'b0;
  logic adc_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic adc_rst_n = 1'b0;
  bit   adc_clock_run = 1'b1;

  localparam int CORE_HIGH_PS = CORE_PERIOD_PS / 2 + 1;
  localparam int CORE_LOW_PS = CORE_PERIOD_PS - CORE_HIGH_PS;
  localparam int ADC_HIGH_PS = ADC_PERIOD_PS / 2 + 1;
  localparam int ADC_LOW_PS = ADC_PERIOD_PS - ADC_HIGH_PS;

  initial begin
    forever begin
      #(CORE_LOW_PS) core_clk = 1'b1;
      #(CORE_HIGH_PS) core_clk = 1'b0;
    end
  end

  // The ADC clock starts at a seeded phase against the core clock.
  initial begin
    #($urandom_range(ADC_PERIOD_PS));
    forever begin
      #(ADC_LOW_PS) adc_clk = adc_clock_run;
      #(ADC_HIGH_PS) adc_clk = 1'b0;
    end
  end

  task automatic reset_core(input int unsigned cycles);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (cycles) @(posedge core_clk);
    core_rst_n <= 1'b1;
  endtask

  task automatic reset_adc(input int unsigned cycles);
    @(posedge adc_clk);
    adc_rst_n <= 1'b0;
    repeat (cycles) @(posedge adc_clk);
    adc_rst_n <= 1'b1;
  endtask

  task automatic wait_core(input int unsigned cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic wait_adc(input int unsigned cycles);
    repeat (cycles) @(posedge adc_clk);
  endtask

  // ==========================================================================
  // Design
  // ==========================================================================

  `include "tb_top_signals.svh"

  kg_top #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .NUM_ENGINES   (NUM_ENGINES),
      .NUM_LANES     (NUM_LANES),
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_dut (
      `include "tb_top_connections.svh"
  );

  // ==========================================================================
  // Firmware, memory and ADC
  // ==========================================================================

  tb_axil_driver u_axil (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  tb_axil_checker u_axil_checker (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  tb_axi_memory u_memory (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  tb_axi_checker u_axi_checker (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arqos  (m_axi_arqos),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rlast  (m_axi_rlast)
  );

  tb_adc_driver u_adc (
      .clk        (adc_clk),
      .agc_l1_gain(agc_l1_gain),
      .agc_l5_gain(agc_l5_gain),
      .adc_l1_i   (adc_l1_i),
      .adc_l1_q   (adc_l1_q),
      .adc_l5     (adc_l5)
  );

  tb_sample_monitor u_monitor (
      .clk        (adc_clk),
      .rst_n      (adc_rst_n),
      .adc_l1_i   (adc_l1_i),
      .adc_l1_q   (adc_l1_q),
      .adc_l5     (adc_l5),
      .agc_l1_gain(agc_l1_gain),
      .agc_l5_gain(agc_l5_gain)
  );

  tb_watchdog u_watchdog (.clk(core_clk));

  // ==========================================================================
  // Port checks
  // ==========================================================================

  logic core_reset_seen;
  logic adc_reset_seen;
  logic core_out_of_reset;
  logic adc_out_of_reset;

  always_ff @(posedge core_clk) begin
    core_reset_seen   <= !core_rst_n;
    core_out_of_reset <= core_rst_n && (core_out_of_reset || core_reset_seen);
  end

  always_ff @(posedge adc_clk) begin
    adc_reset_seen   <= !adc_rst_n;
    adc_out_of_reset <= adc_rst_n && (adc_out_of_reset || adc_reset_seen);
  end

  assert property (@(posedge core_clk) !core_rst_n && core_reset_seen |->
    !irq_ring && !irq_acq && !irq_time && !irq_error)
  else $error("interrupt output high during core reset");

  assert property (@(posedge adc_clk) !adc_rst_n && adc_reset_seen |->
    agc_l1_gain == 8'd0 && agc_l5_gain == 8'd0 && !pps_out && !pps_qerr_valid)
  else $error("AGC word or PPS output not cleared during ADC reset");

  logic [13:0] core_controls;
  logic [17:0] adc_controls;

  assign core_controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq_ring,
    irq_acq,
    irq_time,
    irq_error
  };
  assign adc_controls = {agc_l1_gain, agc_l5_gain, pps_out, pps_qerr_valid};

  assert property (@(posedge core_clk) core_out_of_reset |-> !$isunknown(core_controls))
  else $error("unknown core-domain control output after reset");

  assert property (@(posedge adc_clk) adc_out_of_reset |-> !$isunknown(adc_controls))
  else $error("unknown ADC-domain output after reset");

  // ==========================================================================
  // Tests
  // ==========================================================================

  int unsigned test_errors = 0;

  function automatic void fail(input string message);
    test_errors++;
    $error("%s", message);
  endfunction

  `include "tb_top_sample.svh"
  `include "top_sample_stats.svh"
  `include "top_sample_restart.svh"
  `include "top_register_map.svh"
  `include "top_clock_stop.svh"
  `include "top_resets.svh"
  `include "top_resets_first_enable.svh"
  `include "top_load.svh"
  `include "top_interrupts.svh"
  `include "tb_firmware.svh"
  `include "top_channel_bands.svh"
  `include "top_channel_start_lanes.svh"
  `include "top_channel_rate_split.svh"
  `include "top_channel_slew_wrap.svh"
  `include "top_channel_slew_fraction.svh"
  `include "top_channel_near_commands.svh"
  `include "top_channel_deadline.svh"
  `include "top_channel_queue_retire.svh"
  `include "top_channel_prompt_accuracy.svh"
  `include "top_occupancy.svh"
  `include "top_overrun.svh"
  `include "top_channel_g1_min_epoch.svh"
  `include "top_channel_block_end.svh"
  `include "top_channel_window_start.svh"
  `include "top_acq_firmware.svh"
  `include "top_acq_search.svh"
  `include "top_acq_snapshot.svh"
  `include "top_acq_snapshot_loads.svh"
  `include "top_acq_throughput.svh"
  `include "top_acq_errors.svh"
  `include "top_acq_resets.svh"
  `include "top_acq_handover.svh"
  `include "top_acq_occupancy.svh"
  `include "top_occupancy_aligned.svh"
  `include "top_acq_abort_rerun.svh"
  `include "top_acq_ring_hold.svh"
  `include "top_acq_hold_abort.svh"
  `include "top_acq_ring_resize.svh"
  `include "top_ring_error.svh"
  `include "top_ring_full.svh"
  `include "top_ring_full_error.svh"
  `include "top_queue_full.svh"
  `include "top_channel_retire_order.svh"
  `include "top_channel_retire_refused.svh"
  `include "top_channel_epoch_wrap.svh"
  `include "top_channel_restart_start.svh"
  `include "top_queue_ring_held.svh"
  `include "top_queue_held_restart.svh"
  `include "top_channel_restart_mid_block.svh"
  `include "top_epoch_end_restart.svh"
  `include "top_epoch_end_overrun.svh"
  `include "top_queue_status_drain.svh"
  `include "top_stop_order_held.svh"
  `include "top_meet_ring_queue.svh"
  `include "top_start_after_stop.svh"
  `include "top_push_after_stop.svh"
  `include "top_start_first_block.svh"
  `include "top_resets_channels.svh"
  `include "top_loop_common.svh"
  `include "top_loop_code_carry.svh"
  `include "top_aligned_commands.svh"
  `include "top_time_common.svh"
  `include "top_time_tic_common.svh"
  `include "top_time_tic_start_stop.svh"
  `include "top_time_tic_refused_start.svh"
  `include "top_time_tic_periodic.svh"
  `include "top_time_tic_closed.svh"
  `include "top_time_tic_overrun.svh"
  `include "top_time_tic_mid_block.svh"
  `include "top_time_event.svh"
  `include "top_time_pps.svh"
  `include "top_time_resets.svh"
  `include "top_time_restart_held.svh"
  `include "top_time_tic_burst.svh"
  `include "top_time_arm_restart.svh"
  `include "top_notch_common.svh"
  `include "top_notch_cw.svh"
  `include "top_notch_pair.svh"
  `include "top_notch_pulsed.svh"
  `include "top_random_mix.svh"
  `include "top_random_mix_overrun.svh"
  `include "top_random_mix_tic.svh"
  `include "top_random_mix_ring_error.svh"

  function automatic int unsigned total_errors();
    return test_errors + u_axil.errors + u_memory.protocol_errors + u_monitor.errors;
  endfunction

  initial begin
    string test_name;

    test_name = "top_sample_stats";
    void'($value$plusargs("test=%s", test_name));
    $display("tb_top: test %s", test_name);
    case (test_name)
      "top_sample_stats": test_sample_stats();
      "top_sample_restart": test_sample_restart();
      "top_register_map": test_register_map();
      "top_clock_stop": test_clock_stop();
      "top_resets": test_resets();
      "top_resets_first_enable": test_resets_first_enable();
      "top_load": test_load();
      "top_interrupts": test_interrupts();
      "top_channel_bands": test_channel_bands();
      "top_channel_start_lanes": test_channel_start_lanes();
      "top_channel_rate_split": test_channel_rate_split();
      "top_channel_slew_wrap": test_channel_slew_wrap();
      "top_channel_slew_fraction": test_channel_slew_fraction();
      "top_channel_near_commands": test_channel_near_commands();
      "top_channel_deadline": test_channel_deadline();
      "top_channel_queue_retire": test_channel_queue_retire();
      "top_channel_prompt_accuracy": test_channel_prompt_accuracy();
      "top_occupancy": test_occupancy(OCCUPANCY_ADC_SAMPLES);
      "top_overrun": test_overrun();
      "top_channel_g1_min_epoch": test_channel_g1_min_epoch();
      "top_channel_block_end": test_channel_block_end();
      "top_channel_window_start": test_channel_window_start();
      "top_acq_search_l1": test_acq_search_l1();
      "top_acq_search_g1": test_acq_search_g1();
      "top_acq_raw_capture": test_acq_raw_capture();
      "top_acq_snapshot_loads": test_acq_snapshot_loads();
      "top_acq_throughput": test_acq_throughput();
      "top_acq_errors": test_acq_errors();
      "top_acq_resets": test_acq_resets();
      "top_acq_handover": test_acq_handover();
      "top_acq_occupancy": test_acq_occupancy();
      "top_occupancy_aligned": test_occupancy_aligned(1'b0);
      "top_occupancy_aligned_acq": test_occupancy_aligned(1'b1);
      "top_acq_abort_rerun": test_acq_abort_rerun();
      "top_acq_ring_hold": test_acq_ring_hold();
      "top_acq_hold_abort": test_acq_hold_abort();
      "top_acq_ring_resize": test_acq_ring_resize();
      "top_ring_error": test_ring_error();
      "top_ring_full": test_ring_full();
      "top_ring_full_error": test_ring_full_error();
      "top_queue_full": test_queue_full();
      "top_channel_retire_order": test_channel_retire_order();
      "top_channel_retire_refused": test_channel_retire_refused();
      "top_channel_epoch_wrap": test_channel_epoch_wrap();
      "top_channel_restart_start": test_channel_restart_start();
      "top_queue_ring_held": test_queue_ring_held();
      "top_queue_held_restart": test_queue_held_restart();
      "top_channel_restart_mid_block": test_channel_restart_mid_block();
      "top_epoch_end_restart": test_epoch_end_restart();
      "top_epoch_end_overrun": test_epoch_end_overrun();
      "top_queue_status_drain": test_queue_status_drain();
      "top_stop_order_held": test_stop_order_held();
      "top_meet_ring_queue": test_meet_ring_queue();
      "top_start_after_stop": test_start_after_stop();
      "top_push_after_stop": test_push_after_stop();
      "top_start_first_block": test_start_first_block();
      "top_resets_channels": test_resets_channels();
      "top_time_tic_common": test_time_tic_common();
      "top_time_tic_late_start": test_time_tic_start_stop(1'b0);
      "top_time_tic_stop_pending": test_time_tic_start_stop(1'b1);
      "top_time_tic_refused_start": test_time_tic_refused_start();
      "top_loop_code_carry": test_loop_code_carry();
      "top_aligned_commands": test_aligned_commands();
      "top_time_tic_periodic": test_time_tic_periodic();
      "top_time_tic_closed": test_time_tic_closed();
      "top_time_tic_overrun": test_time_tic_overrun();
      "top_time_tic_mid_block": test_time_tic_mid_block();
      "top_time_event": test_time_event();
      "top_time_pps": test_time_pps();
      "top_time_resets": test_time_resets();
      "top_time_restart_held": test_time_restart_held();
      "top_time_tic_burst": test_time_tic_burst();
      "top_time_arm_restart": test_time_arm_restart();
      "top_notch_cw": test_notch_cw();
      "top_notch_sweep": test_notch_sweep();
      "top_notch_pair": test_notch_pair();
      "top_notch_pulsed": test_notch_pulsed();
      "top_random_mix": test_random_mix(1'b0);
      "top_random_mix_reset": test_random_mix(1'b1);
      "top_random_mix_overrun": test_random_mix_overrun();
      "top_random_mix_tic": test_random_mix_tic();
      "top_random_mix_ring_error": test_random_mix_ring_error();
      default: begin
        if (!is_loop_test(test_name)) $fatal(1, "tb_top: no test named %s", test_name);
        run_loop_test(test_name);
      end
    endcase

    $display("tb_top: memory served %0d read and %0d write bursts, %0d error responses",
             u_memory.read_bursts, u_memory.write_bursts, u_memory.error_responses);
    if (total_errors() != 0) begin
      $error("tb_top: %s FAILED with %0d errors", test_name, total_errors());
    end else begin
      $display("tb_top: %s PASSED", test_name);
    end
    $finish;
  end

endmodule
